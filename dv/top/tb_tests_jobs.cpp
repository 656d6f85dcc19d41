#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::LoadResult;
using cel::ParamSet;
using cel::Status;

// FIRMWARE HELPERS

Bytes head(const Bytes& bytes, size_t len) {
  if (bytes.size() < len) throw Fatal("test input shorter than " + std::to_string(len) + " bytes");
  return Bytes(bytes.begin(), bytes.begin() + len);
}

// TEST_SEED and TEST_SALT contents, 64 bytes each
struct TestSeeds {
  Bytes seed, salt;
  Bytes seed_sk(const Derived& d) const { return head(seed, 2 * d.lb); }
  Bytes round_seed(const Derived& d) const { return head(seed, d.lb); }
  Bytes round_salt(const Derived& d) const { return head(salt, 2 * d.lb); }
};

TestSeeds test_seeds(const std::string& name) {
  return {cel::test_input("jobs.seed_" + name), cel::test_input("jobs.salt_" + name)};
}

// Writes both register files. Only called with the ring idle, because a queued job may read them.
void write_test_seeds(Env& env, const TestSeeds& seeds) {
  unsigned refused = 0;
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t seed_word = 0, salt_word = 0;
    for (unsigned b = 0; b < 4; ++b) {
      seed_word |= static_cast<uint32_t>(seeds.seed.at(4 * j + b)) << (8 * b);
      salt_word |= static_cast<uint32_t>(seeds.salt.at(4 * j + b)) << (8 * b);
    }
    refused += env.write(CEL_REG_TEST_SEED(j), seed_word);
    refused += env.write(CEL_REG_TEST_SALT(j), salt_word);
  }
  env.check(refused == 0, std::to_string(refused) + " TEST_SEED or TEST_SALT writes answered with PSLVERR in TEST");
}

void test_seeds_on(Env& env, bool on) {
  uint32_t ctrl = env.read(CEL_REG_CTRL);
  env.write(CEL_REG_CTRL, on ? ctrl | CEL_CTRL_TEST_SEEDS : ctrl & ~CEL_CTRL_TEST_SEEDS);
}

uint32_t slot_info_of(Env& env, unsigned slot) {
  env.write(CEL_REG_SLOT_SEL, slot);
  return env.read(CEL_REG_SLOT_INFO);
}

uint32_t slot_info_value(unsigned policy, unsigned set, unsigned generation) {
  return CEL_SLOT_INFO_VALID | policy << CEL_SLOT_INFO_POLICY_SHIFT | set << CEL_SLOT_INFO_SET_SHIFT |
         generation << CEL_SLOT_INFO_GEN_SHIFT;
}

void check_slot(Env& env, unsigned slot, uint32_t want, const std::string& what) {
  uint32_t info = slot_info_of(env, slot);
  env.check(info == want, what + ": SLOT_INFO of slot " + std::to_string(slot) + " reads " + hex32(info) + ", expected " +
                              hex32(want));
}

// PRESIGN register: nothing parked, or parked for (slot, set)
void check_presign_reg(Env& env, bool parked, unsigned slot, unsigned set, const std::string& what) {
  uint32_t value = env.read(CEL_REG_PRESIGN);
  uint32_t want = parked ? CEL_PRESIGN_PARKED | slot << CEL_PRESIGN_SLOT_SHIFT | set << CEL_PRESIGN_SET_SHIFT : 0;
  if (parked)
    env.check(value == want, what + ": PRESIGN reads " + hex32(value) + ", expected " + hex32(want));
  else
    env.check(!(value & CEL_PRESIGN_PARKED), what + ": PRESIGN reads " + hex32(value) + " with nothing parked");
}

// first byte of [addr, addr + len) that an ID 1 write burst since log_from strobed, or none
bool first_written(Env& env, size_t log_from, uint64_t addr, size_t len, uint64_t* at) {
  for (size_t j = log_from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    if (wb.id != 1 || wb.addr >= addr + len || wb.addr + wb.data.size() <= addr) continue;
    for (size_t b = 0; b < wb.data.size(); ++b) {
      uint64_t byte = wb.addr + b;
      if (wb.strobe[b] && byte >= addr && byte < addr + len) {
        *at = byte;
        return true;
      }
    }
  }
  return false;
}

// JOBS

unsigned post_keygen(Env& env, unsigned set, unsigned slot, const ParamSet& ps, std::function<Bytes()> seed_sk,
                     const std::string& what, Status status = Status::kOk) {
  Derived d = cel::derive(ps);
  Job job = plain_job(env, CEL_OP_KEYGEN, set, slot);
  job.pk_addr = env.alloc(d.pk_bytes);
  job.pk_len = d.pk_bytes;
  Expect e = expect_status(status, what, status == Status::kOk ? d.pk_bytes : 0);
  uint64_t addr = job.pk_addr;
  if (status == Status::kOk)
    e.check = [&env, ps, addr, seed_sk, what] {
      Key key = cel::keygen(ps, seed_sk());
      env.check(env.mem.read(addr, key.pk.size()) == key.pk, what + ": public key differs from the model");
    };
  return env.post(job, e);
}

unsigned post_presign(Env& env, unsigned set, unsigned slot, Status status, const std::string& what) {
  return env.post(plain_job(env, CEL_OP_PRESIGN, set, slot), expect_status(status, what));
}

struct SignPost {
  unsigned index;
  uint64_t msg_addr, sig_addr;
  uint32_t sig_len;
};

// A SIGN whose signature must equal `expected()` when it ends OK. A job refused at its start writes
// nothing, and FAULT or ABORTED leaves every byte it wrote zero.
SignPost post_sign(Env& env, unsigned set, unsigned slot, uint8_t flags, const ParamSet& ps, const Bytes& msg,
                   std::function<Bytes()> expected, Status status, const std::string& what) {
  Derived d = cel::derive(ps);
  Job job = plain_job(env, CEL_OP_SIGN, set, slot);
  job.flags = flags;
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_len = d.sig_bytes + 5;
  job.sig_addr = env.alloc(job.sig_len);
  Expect e = expect_status(status, what, status == Status::kOk ? d.sig_bytes : 0);
  uint64_t addr = job.sig_addr;
  size_t log_from = env.mem.write_log.size();
  uint32_t len = job.sig_len;
  e.check = [&env, addr, len, expected, status, what, log_from] {
    if (status == Status::kOk) {
      Bytes want = expected();
      Bytes got = env.mem.read(addr, want.size());
      if (got != want) {
        size_t j = 0;
        while (j < want.size() && got[j] == want[j]) ++j;
        env.error(what + ": signature differs from the model at byte " + std::to_string(j) + " of " +
                  std::to_string(want.size()));
      }
      uint64_t at = 0;
      if (first_written(env, log_from, addr + want.size(), len - want.size(), &at))
        env.error(what + ": byte " + std::to_string(at - addr) + " written, past sig_bytes " + std::to_string(want.size()));
    } else if (status == Status::kFault || status == Status::kAborted) {
      for (size_t j = log_from; j < env.mem.write_log.size(); ++j) {
        const WriteBurst& wb = env.mem.write_log[j];
        for (size_t b = 0; b < wb.data.size(); ++b) {
          uint64_t at = wb.addr + b;
          if (wb.id == 1 && wb.strobe[b] && at >= addr && at < addr + len && env.mem.byte(at) != 0) {
            env.error(what + ": signature byte at offset " + std::to_string(at - addr) + " written and not zeroed");
            return;
          }
        }
      }
    } else if (status != Status::kBusError) {
      uint64_t at = 0;
      if (first_written(env, log_from, addr, len, &at))
        env.error(what + ": signature byte " + std::to_string(at - addr) + " written by a job that ended " +
                  cel::status_name(status));
    }
  };
  return {env.post(job, e), job.msg_addr, job.sig_addr, job.sig_len};
}

std::function<Bytes()> model_sign(const ParamSet& ps, const Key& key, const TestSeeds& seeds, const Bytes& msg) {
  Derived d = cel::derive(ps);
  Bytes seed = seeds.round_seed(d), salt = seeds.round_salt(d);
  return [=] { return cel::sign(ps, key, seed, salt, msg); };
}

void boot_sets(Env& env, const std::vector<const ParamSet*>& sets, unsigned ring_size = 16) {
  env.boot();
  for (unsigned j = 0; j < sets.size(); ++j)
    env.check(env.load_set(j, *sets[j]) == LoadResult::kOk, "load of " + sets[j]->name + " into set " + std::to_string(j));
  env.ring_setup(ring_size);
}

// PRESIGN AGAINST THE MODEL

// A parked presign signs byte for byte like a plain SIGN with the seed and salt of the PRESIGN, even
// when the test registers change before the SIGN, and survives jobs on other slots and other sets.
void top_presign(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  const ParamSet& other_ps = cel::test_set("tiny-g-f128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps, &other_ps, &ps});
  TestSeeds a = test_seeds("a"), b = test_seeds("b"), c = test_seeds("c");
  Bytes msg_a = cel::test_input("jobs.msg_a"), msg_b = cel::test_input("jobs.msg_b");
  Bytes msg_empty = cel::test_input("jobs.msg_empty");
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key = cel::keygen(ps, a.seed_sk(d));
  Key key2 = cel::keygen(ps, b.seed_sk(d));
  post_keygen(env, 0, 3, ps, [=] { return key.seed_sk; }, "KEYGEN slot 3");
  ring_and_drain(env);
  write_test_seeds(env, b);
  post_keygen(env, 2, 6, ps, [=] { return key2.seed_sk; }, "KEYGEN slot 6 under set 2");
  ring_and_drain(env);
  check_presign_reg(env, false, 0, 0, "after KEYGEN");

  // parked with seeds b, signed after the registers hold c
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3");
  ring_and_drain(env);
  check_presign_reg(env, true, 3, 0, "after PRESIGN of slot 3, set 0");
  write_test_seeds(env, c);
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg_a, model_sign(ps, key, b, msg_a), Status::kOk,
            "SIGN with use presign after the test registers changed");
  ring_and_drain(env);
  check_presign_reg(env, false, 0, 0, "after the SIGN that used it");
  post_sign(env, 0, 3, 0, ps, msg_a, model_sign(ps, key, c, msg_a), Status::kOk, "plain SIGN with the new registers");
  ring_and_drain(env);

  // parked on set 2, with verify after sign and an empty message
  post_presign(env, 2, 6, Status::kOk, "PRESIGN slot 6 on set 2");
  ring_and_drain(env);
  check_presign_reg(env, true, 6, 2, "after PRESIGN of slot 6, set 2");
  write_test_seeds(env, a);
  post_sign(env, 2, 6, CEL_FLAG_USE_PRESIGN | CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg_empty, model_sign(ps, key2, c, msg_empty),
            Status::kOk, "SIGN with use presign and verify after sign, empty message");
  ring_and_drain(env);

  // jobs on other slots and another set leave it parked (R10)
  Key imported = key_for(other_ps, 9001);
  SignedMsg other_signed = sign_for(other_ps, imported, 9002, 77);
  SignedMsg own_signed = sign_for(ps, key, 9003, 40);
  env.import_pk(0, 5, key.pk, Status::kOk, "IMPORT_PK slot 5");
  ring_and_drain(env);
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 again");
  ring_and_drain(env);
  env.import_pk(1, 7, imported.pk, Status::kOk, "IMPORT_PK of another slot and set");
  env.verify_job(1, 7, other_signed.msg, other_signed.sig, Status::kOk, "VERIFY of another slot and set");
  env.verify_job(0, 5, own_signed.msg, own_signed.sig, Status::kOk, "VERIFY of another slot with the same key");
  env.verify_job(0, 5, other_signed.msg, own_signed.sig, cel::verify(ps, key.pk, other_signed.msg, own_signed.sig),
                 "VERIFY of another slot, other message");
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 5), expect_status(Status::kOk, "ZEROIZE_SLOT of another slot"));
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 1, 7), expect_status(Status::kOk, "ZEROIZE_SLOT of another slot and set"));
  ring_and_drain(env);
  env.check(env.load_set(1, other_ps) == LoadResult::kOk, "reload of set 1, which the presign does not use");
  check_presign_reg(env, true, 3, 0, "after jobs of other slots and a reload of another set");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg_b, model_sign(ps, key, a, msg_b), Status::kOk,
            "SIGN with the presign parked across other jobs");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg_b, nullptr, Status::kNoPresign, "second SIGN with use presign");
  ring_and_drain(env);

  // RSDP(G), alone and across a VERIFY under another key of the same set
  Derived dg = cel::derive(other_ps);
  Key key_g = cel::keygen(other_ps, a.seed_sk(dg));
  post_keygen(env, 1, 8, other_ps, [=] { return key_g.seed_sk; }, "KEYGEN slot 8 under set 1");
  env.import_pk(1, 7, imported.pk, Status::kOk, "IMPORT_PK slot 7 under set 1");
  ring_and_drain(env);
  post_presign(env, 1, 8, Status::kOk, "PRESIGN slot 8 on set 1");
  ring_and_drain(env);
  post_sign(env, 1, 8, CEL_FLAG_USE_PRESIGN, other_ps, msg_a, model_sign(other_ps, key_g, a, msg_a), Status::kOk,
            "SIGN with use presign on set 1");
  ring_and_drain(env);
  post_presign(env, 1, 8, Status::kOk, "PRESIGN slot 8 on set 1 before a VERIFY");
  ring_and_drain(env);
  env.verify_job(1, 7, other_signed.msg, other_signed.sig, Status::kOk, "VERIFY under another key of set 1");
  ring_and_drain(env);
  check_presign_reg(env, true, 8, 1, "after a VERIFY under another key of the same set");
  post_sign(env, 1, 8, CEL_FLAG_USE_PRESIGN, other_ps, msg_b, model_sign(other_ps, key_g, a, msg_b), Status::kOk,
            "SIGN with use presign on set 1 after the VERIFY");
  ring_and_drain(env);

  // from the TRNG: the first TRNG job since reset takes the first words accepted
  test_seeds_on(env, false);
  size_t from = env.trng.first_since_reset;
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 from the TRNG");
  ring_and_drain(env);
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg_a,
            [&env, ps, key, msg_a, from, d] {
              Bytes rnd = env.trng.bytes_from(from, 3 * d.lb);
              return cel::sign(ps, key, head(rnd, d.lb), Bytes(rnd.begin() + d.lb, rnd.end()), msg_a);
            },
            Status::kOk, "SIGN with a presign from the TRNG");
  ring_and_drain(env);
}
Register r_presign("top_presign", top_presign);

// A SIGN with use presign and no matching binding ends NO_PRESIGN and writes nothing.
void top_presign_binding(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps, &ps});
  TestSeeds a = test_seeds("a"), b = test_seeds("b");
  Bytes msg = cel::test_input("jobs.msg_a");
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key = cel::keygen(ps, a.seed_sk(d));
  post_keygen(env, 0, 0, ps, [=] { return key.seed_sk; }, "KEYGEN slot 0, set 0");
  post_keygen(env, 0, 1, ps, [=] { return key.seed_sk; }, "KEYGEN slot 1, set 0");
  post_keygen(env, 1, 2, ps, [=] { return key.seed_sk; }, "KEYGEN slot 2, set 1");
  ring_and_drain(env);

  post_sign(env, 0, 0, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign with nothing parked");
  post_sign(env, 0, 0, CEL_FLAG_USE_PRESIGN | CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, nullptr, Status::kNoPresign,
            "use presign and verify after sign with nothing parked");
  ring_and_drain(env);

  // parked for slot 0 on set 0: other slot, other slot and set
  write_test_seeds(env, b);
  post_presign(env, 0, 0, Status::kOk, "PRESIGN slot 0");
  ring_and_drain(env);
  post_sign(env, 0, 1, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign on another slot");
  ring_and_drain(env);
  post_presign(env, 0, 0, Status::kOk, "PRESIGN slot 0 again");
  ring_and_drain(env);
  post_sign(env, 1, 2, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign on another slot and set");
  ring_and_drain(env);

  // parked again, then the matching SIGN
  post_presign(env, 0, 0, Status::kOk, "PRESIGN slot 0 a third time");
  ring_and_drain(env);
  post_sign(env, 0, 0, CEL_FLAG_USE_PRESIGN, ps, msg, model_sign(ps, key, b, msg), Status::kOk, "use presign on its slot");
  ring_and_drain(env);

  // a reload of the bound set discards the binding
  post_presign(env, 1, 2, Status::kOk, "PRESIGN slot 2, set 1");
  ring_and_drain(env);
  check_presign_reg(env, true, 2, 1, "after PRESIGN of slot 2, set 1");
  env.check(env.load_set(1, ps) == LoadResult::kOk, "reload of set 1");
  check_presign_reg(env, false, 0, 0, "after a reload of the bound set");
  // slot 2 now carries an old generation, so the slot check refuses first
  post_sign(env, 1, 2, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kKeyPolicy, "use presign after the reload");
  ring_and_drain(env);
}
Register r_presign_binding("top_presign_binding", top_presign_binding);

// R9: a SIGN with use presign consumes the presign whatever its outcome.
void top_r9_presign_consumed(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps});
  TestSeeds a = test_seeds("a"), b = test_seeds("b");
  Bytes msg = cel::test_input("jobs.msg_a");
  Bytes long_msg = cel::test_bytes(9100, 16384);
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key = cel::keygen(ps, a.seed_sk(d));
  post_keygen(env, 0, 4, ps, [=] { return key.seed_sk; }, "KEYGEN slot 4");
  ring_and_drain(env);
  write_test_seeds(env, b);
  // a BUS_ERROR is not an abort, so the slot stays; rebuilt when it did not, to run the next case
  auto slot_kept = [&](const std::string& when) {
    if (env.read(CEL_REG_SLOT_VALID) & (1u << 4)) return;
    env.error("slot 4 erased " + when);
    write_test_seeds(env, a);
    post_keygen(env, 0, 4, ps, [=] { return key.seed_sk; }, "KEYGEN slot 4 rebuilt " + when);
    ring_and_drain(env);
    write_test_seeds(env, b);
  };

  // SLVERR in the middle of the message read
  post_presign(env, 0, 4, Status::kOk, "PRESIGN before a message SLVERR");
  ring_and_drain(env);
  SignPost failed = post_sign(env, 0, 4, CEL_FLAG_USE_PRESIGN, ps, long_msg, nullptr, Status::kBusError,
                              "use presign with SLVERR in the message");
  uint64_t middle = (failed.msg_addr + 8192) & ~7ull;
  env.mem.errors.push_back({true, middle, middle + 8, 2, 1});
  ring_and_drain(env);
  check_presign_reg(env, false, 0, 0, "after a SIGN with use presign that ended BUS_ERROR");
  slot_kept("by a SIGN that ended BUS_ERROR in its message read");
  post_sign(env, 0, 4, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "retry after BUS_ERROR");
  ring_and_drain(env);

  // DECERR on the signature write
  post_presign(env, 0, 4, Status::kOk, "PRESIGN before a signature DECERR");
  ring_and_drain(env);
  SignPost write_failed = post_sign(env, 0, 4, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kBusError,
                                    "use presign with DECERR on the signature write");
  env.mem.errors.push_back({false, write_failed.sig_addr, write_failed.sig_addr + write_failed.sig_len, 3, -1});
  ring_and_drain(env);
  env.mem.errors.back().remaining = 0;
  check_presign_reg(env, false, 0, 0, "after a SIGN with use presign whose signature write failed");
  slot_kept("by a SIGN that ended BUS_ERROR in its signature write");
  post_sign(env, 0, 4, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "retry after the write error");
  ring_and_drain(env);

  // aborted while it reads the message
  post_presign(env, 0, 4, Status::kOk, "PRESIGN before an abort");
  ring_and_drain(env);
  env.mem.cfg.read_latency = 60;
  SignPost aborted = post_sign(env, 0, 4, CEL_FLAG_USE_PRESIGN, ps, long_msg, nullptr, Status::kAborted,
                               "use presign aborted in the message read");
  env.doorbell();
  env.wait_until(
      [&] { return env.pending() == 0 || (job_running(env, aborted.index) && env.mem.reads_outstanding(1) >= 2); }, 200000,
      "the message read of the SIGN");
  if (env.pending() == 0)
    env.error("the SIGN ended before its message read could be aborted");
  else
    env.write(CEL_REG_ABORT, aborted.index & CEL_RING_IDX_MASK);
  env.drain();
  env.mem.cfg.read_latency = 20;
  check_presign_reg(env, false, 0, 0, "after an aborted SIGN with use presign");
  // an abort of a signing job zeroizes its slot
  env.check(!(env.read(CEL_REG_SLOT_VALID) & (1u << 4)), "slot 4 zeroized by the abort of its SIGN");
  post_sign(env, 0, 4, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kKeyPolicy, "retry after the abort, slot erased");
  ring_and_drain(env);

  // the slot is rebuilt and signs again
  write_test_seeds(env, a);
  post_keygen(env, 0, 4, ps, [=] { return key.seed_sk; }, "KEYGEN slot 4 again");
  post_sign(env, 0, 4, 0, ps, msg, model_sign(ps, key, a, msg), Status::kOk, "plain SIGN after the consumed presigns");
  ring_and_drain(env);
}
Register r_r9("top_r9_presign_consumed", top_r9_presign_consumed);

// R16 and the discard rules: a FAULT or ABORTED job of another slot, KEYGEN, PRESIGN and a plain SIGN
// discard the presign; the slot it was bound to still signs.
void top_r16_presign_discard(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  // set 1 is set 0 with a chall1 budget of one byte, so its VERIFY faults
  ParamSet starved = ps;
  starved.name = "tiny-r-t128, C1 budget 1";
  starved.budget.c1 = 1;
  boot_sets(env, {&ps, &starved});
  TestSeeds a = test_seeds("a"), b = test_seeds("b");
  Bytes msg = cel::test_input("jobs.msg_b");
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key = cel::keygen(ps, a.seed_sk(d));
  Key verifier = key_for(ps, 9200);
  SignedMsg big = sign_for(ps, verifier, 9201, 16384);
  SignedMsg small = sign_for(ps, verifier, 9202, 60);
  env.check(cel::verify(starved, verifier.pk, small.msg, small.sig) == Status::kFault, "model: VERIFY on set 1 faults");
  post_keygen(env, 0, 3, ps, [=] { return key.seed_sk; }, "KEYGEN slot 3");
  post_keygen(env, 0, 2, ps, [=] { return key.seed_sk; }, "KEYGEN slot 2");
  env.import_pk(0, 5, verifier.pk, Status::kOk, "IMPORT_PK slot 5");
  env.import_pk(1, 6, verifier.pk, Status::kOk, "IMPORT_PK slot 6 under set 1");
  ring_and_drain(env);
  write_test_seeds(env, b);

  // R16: VERIFY on slot 5 aborted
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3");
  ring_and_drain(env);
  env.mem.cfg.read_latency = 60;
  unsigned victim = env.verify_job(0, 5, big.msg, big.sig, Status::kAborted, "VERIFY slot 5 aborted");
  env.doorbell();
  env.wait_until([&] { return job_running(env, victim) && env.mem.reads_outstanding(1) >= 2; }, 200000,
                 "the VERIFY's message read");
  env.write(CEL_REG_ABORT, victim & CEL_RING_IDX_MASK);
  env.drain();
  env.mem.cfg.read_latency = 20;
  check_presign_reg(env, false, 0, 0, "after an aborted VERIFY of another slot");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign after the aborted VERIFY");
  post_sign(env, 0, 3, 0, ps, msg, model_sign(ps, key, b, msg), Status::kOk, "slot 3 still signs after the abort");
  env.verify_job(0, 5, small.msg, small.sig, Status::kOk, "slot 5 kept after the abort of its VERIFY");
  ring_and_drain(env);

  // a VERIFY that ends FAULT
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 before a FAULT");
  ring_and_drain(env);
  env.verify_job(1, 6, small.msg, small.sig, Status::kFault, "VERIFY slot 6 with an exhausted chall1 budget");
  ring_and_drain(env);
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(cause == CEL_ALARM_BUDGET, "ALARM_CAUSE after the budget fault reads " + hex32(cause));
  env.write(CEL_REG_ALARM_CAUSE, cause);
  check_presign_reg(env, false, 0, 0, "after a VERIFY of another slot that ended FAULT");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign after the FAULT");
  ring_and_drain(env);

  // KEYGEN of another slot
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 before a KEYGEN");
  ring_and_drain(env);
  post_keygen(env, 0, 8, ps, [=] { return b.seed_sk(d); }, "KEYGEN slot 8");
  ring_and_drain(env);
  check_presign_reg(env, false, 0, 0, "after a KEYGEN");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign after a KEYGEN");
  ring_and_drain(env);

  // a plain SIGN, of the same slot and of another
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 before a plain SIGN of slot 2");
  ring_and_drain(env);
  post_sign(env, 0, 2, 0, ps, msg, model_sign(ps, key, b, msg), Status::kOk, "plain SIGN slot 2");
  ring_and_drain(env);
  check_presign_reg(env, false, 0, 0, "after a plain SIGN of another slot");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign after a plain SIGN");
  ring_and_drain(env);
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 before its own plain SIGN");
  post_sign(env, 0, 3, 0, ps, msg, model_sign(ps, key, b, msg), Status::kOk, "plain SIGN slot 3");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign after its plain SIGN");
  ring_and_drain(env);

  // a second PRESIGN replaces the first: the SIGN takes the seeds of the second
  post_presign(env, 0, 3, Status::kOk, "first PRESIGN slot 3");
  ring_and_drain(env);
  post_presign(env, 0, 2, Status::kOk, "second PRESIGN, slot 2");
  ring_and_drain(env);
  check_presign_reg(env, true, 2, 0, "after the second PRESIGN");
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kNoPresign, "use presign on the first one's slot");
  ring_and_drain(env);
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 with seeds b");
  ring_and_drain(env);
  write_test_seeds(env, a);
  post_presign(env, 0, 3, Status::kOk, "PRESIGN slot 3 with seeds a");
  ring_and_drain(env);
  post_sign(env, 0, 3, CEL_FLAG_USE_PRESIGN, ps, msg, model_sign(ps, key, a, msg), Status::kOk,
            "use presign takes the second PRESIGN's seeds");
  ring_and_drain(env);
}
Register r_r16("top_r16_presign_discard", top_r16_presign_discard);


// KEY POLICY

enum class SlotState { kEmpty, kSign, kVerify, kOtherSet, kOldGeneration };

const char* state_name(SlotState state) {
  switch (state) {
    case SlotState::kEmpty: return "an empty slot";
    case SlotState::kSign: return "a sign-capable slot";
    case SlotState::kVerify: return "a verify-only slot";
    case SlotState::kOtherSet: return "a slot of another set";
    case SlotState::kOldGeneration: return "a slot of an old set generation";
  }
  return "?";
}

const char* op_name(uint8_t op) {
  switch (op) {
    case CEL_OP_KEYGEN: return "KEYGEN";
    case CEL_OP_SIGN: return "SIGN";
    case CEL_OP_PRESIGN: return "PRESIGN";
    case CEL_OP_VERIFY: return "VERIFY";
    case CEL_OP_IMPORT_PK: return "IMPORT_PK";
    case CEL_OP_ZEROIZE_SLOT: return "ZEROIZE_SLOT";
  }
  return "?";
}

// Every job kind against every slot state. Sets 0, 1 and 2 hold the same parameters, so a set or
// generation mismatch is the only reason a job can be refused. Slot s holds state s in each round.
void top_key_policy(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps, &ps, &ps}, 32);
  TestSeeds a = test_seeds("a"), b = test_seeds("b");
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key = cel::keygen(ps, a.seed_sk(d));
  Key imported = key_for(ps, 9300);
  Bytes msg = cel::test_input("jobs.msg_a");
  SignedMsg by_key = {msg, cel::sign(ps, key, b.round_seed(d), b.round_salt(d), msg)};
  SignedMsg by_imported = sign_for(ps, imported, 9301, 90);
  const SlotState states[] = {SlotState::kEmpty, SlotState::kSign, SlotState::kVerify, SlotState::kOtherSet,
                              SlotState::kOldGeneration};
  const uint8_t ops[] = {CEL_OP_KEYGEN, CEL_OP_SIGN, CEL_OP_PRESIGN, CEL_OP_VERIFY, CEL_OP_IMPORT_PK, CEL_OP_ZEROIZE_SLOT};

  for (uint8_t op : ops) {
    // set up the five slots
    write_test_seeds(env, a);
    for (unsigned slot = 0; slot < 5; ++slot)
      env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, slot), expect_status(Status::kOk, "ZEROIZE_SLOT before a round"));
    post_keygen(env, 0, 1, ps, [=] { return key.seed_sk; }, "KEYGEN, sign-capable slot");
    env.import_pk(0, 2, imported.pk, Status::kOk, "IMPORT_PK, verify-only slot");
    post_keygen(env, 1, 3, ps, [=] { return key.seed_sk; }, "KEYGEN under set 1");
    post_keygen(env, 2, 4, ps, [=] { return key.seed_sk; }, "KEYGEN under set 2, reloaded below");
    ring_and_drain(env);
    env.check(env.load_set(2, ps) == LoadResult::kOk, "reload of set 2");
    write_test_seeds(env, b);
    unsigned gen[3];
    for (unsigned set = 0; set < 3; ++set) gen[set] = set_generation(env, set);
    uint32_t before[5];
    for (unsigned slot = 0; slot < 5; ++slot) before[slot] = slot_info_of(env, slot);
    env.check(before[0] == 0, "round setup: slot 0 empty, SLOT_INFO " + hex32(before[0]));
    env.check(before[1] == slot_info_value(CEL_POLICY_SIGN_VERIFY, 0, gen[0]), "round setup: slot 1 " + hex32(before[1]));
    env.check(before[2] == slot_info_value(CEL_POLICY_VERIFY, 0, gen[0]), "round setup: slot 2 " + hex32(before[2]));
    env.check(before[3] == slot_info_value(CEL_POLICY_SIGN_VERIFY, 1, gen[1]), "round setup: slot 3 " + hex32(before[3]));
    env.check(before[4] == slot_info_value(CEL_POLICY_SIGN_VERIFY, 2, (gen[2] - 1) & CEL_PS_GEN_MASK),
              "round setup: slot 4 carries the generation before the reload, " + hex32(before[4]));

    // the job on each state; the one that succeeds and parks a presign runs last
    std::vector<unsigned> order = {0, 2, 3, 4, 1};
    uint32_t after[5];
    for (unsigned slot : order) {
      SlotState state = states[slot];
      unsigned set = state == SlotState::kOldGeneration ? 2 : 0;
      std::string what = std::string(op_name(op)) + " on " + state_name(state);
      bool empty = state == SlotState::kEmpty;
      bool usable_for_sign = state == SlotState::kSign;
      bool usable_for_verify = state == SlotState::kSign || state == SlotState::kVerify;
      after[slot] = before[slot];
      switch (op) {
        case CEL_OP_KEYGEN:
          post_keygen(env, set, slot, ps, [=] { return b.seed_sk(d); }, what, empty ? Status::kOk : Status::kKeyPolicy);
          if (empty) after[slot] = slot_info_value(CEL_POLICY_SIGN_VERIFY, set, gen[set]);
          break;
        case CEL_OP_SIGN:
          post_sign(env, set, slot, 0, ps, msg, model_sign(ps, key, b, msg), usable_for_sign ? Status::kOk : Status::kKeyPolicy,
                    what);
          break;
        case CEL_OP_PRESIGN:
          post_presign(env, set, slot, usable_for_sign ? Status::kOk : Status::kKeyPolicy, what);
          break;
        case CEL_OP_VERIFY: {
          const SignedMsg& sm = state == SlotState::kVerify ? by_imported : by_key;
          env.verify_job(set, slot, sm.msg, sm.sig, usable_for_verify ? Status::kOk : Status::kKeyPolicy, what);
          break;
        }
        case CEL_OP_IMPORT_PK:
          env.import_pk(set, slot, imported.pk, empty ? Status::kOk : Status::kKeyPolicy, what);
          if (empty) after[slot] = slot_info_value(CEL_POLICY_VERIFY, set, gen[set]);
          break;
        case CEL_OP_ZEROIZE_SLOT:
          env.post(plain_job(env, op, set, slot), expect_status(Status::kOk, what));
          after[slot] = 0;
          break;
      }
    }
    ring_and_drain(env);
    for (unsigned slot = 0; slot < 5; ++slot)
      check_slot(env, slot, after[slot], std::string("after ") + op_name(op) + " on " + state_name(states[slot]));
    if (op == CEL_OP_PRESIGN) {
      check_presign_reg(env, true, 1, 0, "after the PRESIGN round");
      post_sign(env, 0, 1, CEL_FLAG_USE_PRESIGN, ps, msg, model_sign(ps, key, b, msg), Status::kOk,
                "SIGN with the presign of the policy round");
      ring_and_drain(env);
    }
  }
}
Register r_key_policy("top_key_policy", top_key_policy);

// Jobs that break several start checks at once end with the first in the order BAD_JOB, KEY_POLICY,
// NO_PRESIGN. Nothing is parked while these run. Slot 3 stays empty and exists in every build.
void top_check_order(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps, &ps}, 32);
  unsigned slots = (env.read(CEL_REG_HWCFG) >> CEL_HWCFG_KEY_SLOTS_SHIFT) & CEL_HWCFG_KEY_SLOTS_MASK;
  TestSeeds a = test_seeds("a");
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key = cel::keygen(ps, a.seed_sk(d));
  Key imported = key_for(ps, 9400);
  Bytes msg = cel::test_input("jobs.msg_b");
  SignedMsg sm = sign_for(ps, imported, 9401, 33);
  post_keygen(env, 0, 0, ps, [=] { return key.seed_sk; }, "KEYGEN slot 0");
  post_keygen(env, 1, 1, ps, [=] { return key.seed_sk; }, "KEYGEN slot 1 under set 1");
  env.import_pk(0, 2, imported.pk, Status::kOk, "IMPORT_PK slot 2");
  ring_and_drain(env);
  env.check(env.load_set(1, ps) == LoadResult::kOk, "reload of set 1, leaving slot 1 on an old generation");
  check_presign_reg(env, false, 0, 0, "before the checks");

  auto sign = [&](unsigned set, unsigned slot, uint32_t sig_len, uint64_t high, Status want, const std::string& what) {
    Job job = plain_job(env, CEL_OP_SIGN, set, slot);
    job.flags = CEL_FLAG_USE_PRESIGN;
    job.msg_addr = env.place(msg) | high;
    job.msg_len = static_cast<uint32_t>(msg.size());
    job.sig_len = sig_len;
    job.sig_addr = env.alloc(d.sig_bytes + 8);
    env.post(job, expect_status(want, what));
  };
  // BAD_JOB first
  sign(3, 3, d.sig_bytes, 0, Status::kBadJob, "SIGN use presign, unloaded set, empty slot");
  sign(0, slots, d.sig_bytes, 0, Status::kBadJob, "SIGN use presign, slot KEY_SLOTS");
  sign(0, 2, d.sig_bytes - 1, 0, Status::kBadJob, "SIGN use presign, verify-only slot, short buffer");
  sign(1, 1, 0, 0, Status::kBadJob, "SIGN use presign, old generation, zero-length buffer");
  sign(0, 3, d.sig_bytes, 1ull << 40, Status::kBadJob, "SIGN use presign, empty slot, message address bit 40");
  env.post(plain_job(env, CEL_OP_PRESIGN, 4, slots + 1), expect_status(Status::kBadJob, "PRESIGN, set 4, slot out of range"));
  env.post(plain_job(env, CEL_OP_PRESIGN, 3, 2), expect_status(Status::kBadJob, "PRESIGN, unloaded set, verify-only slot"));
  Job keygen_short = plain_job(env, CEL_OP_KEYGEN, 0, 0);
  keygen_short.pk_addr = env.alloc(d.pk_bytes);
  keygen_short.pk_len = d.pk_bytes - 1;
  env.post(keygen_short, expect_status(Status::kBadJob, "KEYGEN into a full slot with a short buffer"));
  Job import_unloaded = plain_job(env, CEL_OP_IMPORT_PK, 3, 0);
  import_unloaded.pk_addr = env.place(imported.pk);
  import_unloaded.pk_len = d.pk_bytes;
  env.post(import_unloaded, expect_status(Status::kBadJob, "IMPORT_PK into a full slot naming an unloaded set"));
  Job verify_high = plain_job(env, CEL_OP_VERIFY, 0, 3);
  verify_high.sig_addr = env.place(sm.sig) | 1ull << 40;
  verify_high.sig_len = d.sig_bytes;
  env.post(verify_high, expect_status(Status::kBadJob, "VERIFY on an empty slot, signature address bit 40"));
  env.post(plain_job(env, 0x3F, 0, slots), expect_status(Status::kBadJob, "unknown opcode naming slot KEY_SLOTS"));
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 3, slots), expect_status(Status::kBadJob, "ZEROIZE_SLOT, unloaded set, slot KEY_SLOTS"));
  // then KEY_POLICY
  sign(0, 2, d.sig_bytes, 0, Status::kKeyPolicy, "SIGN use presign, verify-only slot");
  sign(0, 3, d.sig_bytes, 0, Status::kKeyPolicy, "SIGN use presign, empty slot");
  sign(1, 1, d.sig_bytes, 0, Status::kKeyPolicy, "SIGN use presign, old generation");
  sign(1, 0, d.sig_bytes, 0, Status::kKeyPolicy, "SIGN use presign, slot of another set");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 2), expect_status(Status::kKeyPolicy, "PRESIGN, verify-only slot"));
  env.verify_job(0, 3, sm.msg, sm.sig, Status::kKeyPolicy, "VERIFY on an empty slot with sig_len one short", d.sig_bytes - 1);
  env.verify_job(1, 2, sm.msg, sm.sig, Status::kKeyPolicy, "VERIFY on a slot of another set with sig_len zero", 0);
  // then NO_PRESIGN
  sign(0, 0, d.sig_bytes, 0, Status::kNoPresign, "SIGN use presign, sign-capable slot, nothing parked");
  // ZEROIZE_SLOT ignores the set entirely
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 255, 2), expect_status(Status::kOk, "ZEROIZE_SLOT naming set 255"));
  ring_and_drain(env);
  check_slot(env, 0, slot_info_value(CEL_POLICY_SIGN_VERIFY, 0, set_generation(env, 0)), "slot 0 after the refused jobs");
  check_slot(env, 2, 0, "slot 2 after ZEROIZE_SLOT naming set 255");
}
Register r_check_order("top_check_order", top_check_order);

// PARAMETER BUILDS

unsigned plusarg(Env& env, const char* name, unsigned fallback, bool* given) {
  std::string match = env.dut()->contextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  if (match.empty()) return fallback;
  if (match.compare(0, prefix.size(), prefix) != 0) throw Fatal("malformed plusarg " + match);
  *given = true;
  return static_cast<unsigned>(std::strtoul(match.c_str() + prefix.size(), nullptr, 0));
}

// KEYGEN, SIGN with verify after sign and VERIFY against the model, a ring of every job kind, and the
// last slot, in whichever build runs it. The build's parameters come as plusargs; without any, the
// shipped build is expected.
void top_build_smoke(Env& env) {
  bool given = false;
  unsigned slots = plusarg(env, "key_slots", 16, &given);
  unsigned lanes = plusarg(env, "lanes", 8, &given);
  bool rounds_given = false, prefetch_given = false;
  unsigned rounds = plusarg(env, "keccak_rounds", 2, &rounds_given);
  unsigned prefetch = plusarg(env, "desc_prefetch", 4, &prefetch_given);
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  const ParamSet& ps_r = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  env.trng.valid_pct = 30;
  boot_sets(env, {&ps, &ps_r}, 16);
  uint32_t hwcfg = env.read(CEL_REG_HWCFG);
  auto field = [&](unsigned shift, unsigned mask) { return (hwcfg >> shift) & mask; };
  env.check(field(CEL_HWCFG_KEY_SLOTS_SHIFT, CEL_HWCFG_KEY_SLOTS_MASK) == slots,
            "HWCFG.KEY_SLOTS " + std::to_string(field(CEL_HWCFG_KEY_SLOTS_SHIFT, CEL_HWCFG_KEY_SLOTS_MASK)) + ", build " +
                std::to_string(slots));
  env.check(field(CEL_HWCFG_LANES_SHIFT, CEL_HWCFG_LANES_MASK) == lanes,
            "HWCFG.LANES " + std::to_string(field(CEL_HWCFG_LANES_SHIFT, CEL_HWCFG_LANES_MASK)) + ", build " + std::to_string(lanes));
  if (rounds_given || !given)
    env.check(field(CEL_HWCFG_KECCAK_ROUNDS_SHIFT, CEL_HWCFG_KECCAK_ROUNDS_MASK) == rounds, "HWCFG.KECCAK_ROUNDS " + hex32(hwcfg));
  if (prefetch_given || !given)
    env.check(field(CEL_HWCFG_DESC_PREFETCH_SHIFT, CEL_HWCFG_DESC_PREFETCH_MASK) == prefetch, "HWCFG.DESC_PREFETCH " + hex32(hwcfg));
  env.check(field(CEL_HWCFG_PARAM_SETS_SHIFT, CEL_HWCFG_PARAM_SETS_MASK) == CEL_PARAM_SETS, "HWCFG.PARAM_SETS " + hex32(hwcfg));
  env.check(field(CEL_HWCFG_PATHS_SHIFT, CEL_HWCFG_PATHS_MASK) == env.paths(),
            "HWCFG.PATHS " + std::to_string(field(CEL_HWCFG_PATHS_SHIFT, CEL_HWCFG_PATHS_MASK)) + ", build " +
                std::to_string(env.paths()));
  env.check(hwcfg >> (CEL_HWCFG_PATHS_SHIFT + 2) == 0, "HWCFG reserved bits " + hex32(hwcfg));
  std::printf("build: KEY_SLOTS %u LANES %u KECCAK_ROUNDS %u DESC_PREFETCH %u PATHS %u\n", slots, lanes,
              field(CEL_HWCFG_KECCAK_ROUNDS_SHIFT, CEL_HWCFG_KECCAK_ROUNDS_MASK),
              field(CEL_HWCFG_DESC_PREFETCH_SHIFT, CEL_HWCFG_DESC_PREFETCH_MASK),
              field(CEL_HWCFG_PATHS_SHIFT, CEL_HWCFG_PATHS_MASK));
  unsigned last = slots - 1;

  // KEYGEN, SIGN with verify after sign, VERIFY, on slot 0 and the last slot
  TestSeeds a = test_seeds("a"), b = test_seeds("b"), c = test_seeds("c");
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key_a = cel::keygen(ps, a.seed_sk(d));
  Bytes msg = cel::test_input("jobs.msg_a");
  post_keygen(env, 0, 0, ps, [=] { return key_a.seed_sk; }, "KEYGEN slot 0");
  ring_and_drain(env);
  write_test_seeds(env, b);
  Key key_b = cel::keygen(ps, b.seed_sk(d));
  post_keygen(env, 0, last, ps, [=] { return key_b.seed_sk; }, "KEYGEN on the last slot");
  post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, model_sign(ps, key_a, b, msg), Status::kOk,
            "SIGN with verify after sign, slot 0");
  post_sign(env, 0, last, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, model_sign(ps, key_b, b, msg), Status::kOk,
            "SIGN with verify after sign, last slot");
  Bytes sig_a = model_sign(ps, key_a, b, msg)(), sig_b = model_sign(ps, key_b, b, msg)();
  env.verify_job(0, 0, msg, sig_a, Status::kOk, "VERIFY slot 0");
  env.verify_job(0, last, msg, sig_b, Status::kOk, "VERIFY on the last slot");
  env.verify_job(0, last, msg, sig_a, cel::verify(ps, key_b.pk, msg, sig_a), "VERIFY on the last slot, other key");
  ring_and_drain(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u | 1u << last), "SLOT_VALID shows slot 0 and the last slot");
  check_slot(env, last, slot_info_value(CEL_POLICY_SIGN_VERIFY, 0, set_generation(env, 0)), "last slot after KEYGEN");

  // slot KEY_SLOTS and above
  env.verify_job(0, slots, msg, sig_b, Status::kBadJob, "VERIFY naming slot KEY_SLOTS");
  post_keygen(env, 0, slots, ps, [=] { return key_b.seed_sk; }, "KEYGEN naming slot KEY_SLOTS", Status::kBadJob);
  env.import_pk(0, slots, key_b.pk, Status::kBadJob, "IMPORT_PK naming slot KEY_SLOTS");
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, slots), expect_status(Status::kBadJob, "ZEROIZE_SLOT naming slot KEY_SLOTS"));
  post_sign(env, 0, slots, 0, ps, msg, nullptr, Status::kBadJob, "SIGN naming slot KEY_SLOTS");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, slots), expect_status(Status::kBadJob, "PRESIGN naming slot KEY_SLOTS"));
  env.verify_job(0, 255, msg, sig_b, Status::kBadJob, "VERIFY naming slot 255");
  ring_and_drain(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u | 1u << last), "SLOT_VALID unchanged by jobs naming slot KEY_SLOTS");

  // a ring of every kind with bus stalls, posted at once so the prefetch runs ahead, twice around
  env.mem.cfg.ar_ready_pct = env.mem.cfg.aw_ready_pct = env.mem.cfg.w_ready_pct = 75;
  env.mem.cfg.r_valid_pct = env.mem.cfg.b_valid_pct = 75;
  env.mem.cfg.interleave = true;
  write_test_seeds(env, c);
  Key key_c = cel::keygen(ps, c.seed_sk(d));
  Key key_r = key_for(ps_r, 9500);
  SignedMsg signed_r = sign_for(ps_r, key_r, 9501, 120);
  std::vector<cel::Mutant> bad_sigs = cel::mutants(ps, sig_a, 3);
  Bytes bad_pk = cel::bad_public_keys(ps, key_a.pk).at(0).sig;
  Bytes msg_b = cel::test_input("jobs.msg_b");
  for (unsigned lap = 0; lap < 2; ++lap) {
    std::string l = " (lap " + std::to_string(lap) + ")";
    post_keygen(env, 0, 1, ps, [=] { return key_c.seed_sk; }, "KEYGEN slot 1" + l);
    env.import_pk(1, 2, key_r.pk, Status::kOk, "IMPORT_PK slot 2, set 1" + l);
    env.verify_job(1, 2, signed_r.msg, signed_r.sig, Status::kOk, "VERIFY slot 2, set 1" + l);
    env.verify_job(0, 0, msg, bad_sigs.at(lap * 5).sig, Status::kInvalid, "VERIFY of a mutant: " + bad_sigs.at(lap * 5).name + l);
    post_sign(env, 0, 1, 0, ps, msg_b, model_sign(ps, key_c, c, msg_b), Status::kOk, "SIGN slot 1" + l);
    post_presign(env, 0, last, Status::kOk, "PRESIGN last slot" + l);
    env.verify_job(0, 0, msg, sig_a, Status::kOk, "VERIFY slot 0 with a presign parked" + l);
    post_sign(env, 0, last, CEL_FLAG_USE_PRESIGN, ps, msg_b, model_sign(ps, key_b, c, msg_b), Status::kOk,
              "SIGN with use presign, last slot" + l);
    post_sign(env, 0, last, CEL_FLAG_USE_PRESIGN, ps, msg_b, nullptr, Status::kNoPresign, "SIGN with use presign again" + l);
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 1, 2), expect_status(Status::kOk, "ZEROIZE_SLOT slot 2" + l));
    env.verify_job(1, 2, signed_r.msg, signed_r.sig, Status::kKeyPolicy, "VERIFY on the erased slot 2" + l);
    env.import_pk(0, 2, bad_pk, Status::kInvalid, "IMPORT_PK of a malformed key" + l);
    env.post(plain_job(env, 0x3F, 0, 0), expect_status(Status::kBadJob, "unknown opcode" + l));
    post_keygen(env, 0, 0, ps, [=] { return key_c.seed_sk; }, "KEYGEN into the full slot 0" + l, Status::kKeyPolicy);
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 1), expect_status(Status::kOk, "ZEROIZE_SLOT slot 1" + l));
    env.verify_job(0, 1, msg_b, model_sign(ps, key_c, c, msg_b)(), Status::kKeyPolicy, "VERIFY on the erased slot 1" + l);
    ring_and_drain(env);
  }
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u | 1u << last), "SLOT_VALID after the mixed ring");
}
Register r_build_smoke("top_build_smoke", top_build_smoke);

// LIFECYCLE

// A lifecycle change while idle, with every slot full and a presign parked, zeroizes every slot and
// discards the presign, in both directions.
void top_lifecycle_slots(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps}, 64);
  unsigned slots = (env.read(CEL_REG_HWCFG) >> CEL_HWCFG_KEY_SLOTS_SHIFT) & CEL_HWCFG_KEY_SLOTS_MASK;
  uint32_t all = slots >= 32 ? 0xFFFFFFFFu : (1u << slots) - 1;
  TestSeeds a = test_seeds("a");
  write_test_seeds(env, a);
  test_seeds_on(env, true);
  Key key = cel::keygen(ps, a.seed_sk(d));
  Key imported = key_for(ps, 9600);
  SignedMsg sm = sign_for(ps, imported, 9601, 48);
  Bytes msg = cel::test_input("jobs.msg_a");

  auto fill = [&](const std::string& when) {
    post_keygen(env, 0, 0, ps, [=] { return key.seed_sk; }, "KEYGEN slot 0 " + when);
    for (unsigned slot = 1; slot < slots; ++slot) env.import_pk(0, slot, imported.pk, Status::kOk, "IMPORT_PK " + when);
    ring_and_drain(env);
    post_presign(env, 0, 0, Status::kOk, "PRESIGN slot 0 " + when);
    ring_and_drain(env);
    env.check(env.read(CEL_REG_SLOT_VALID) == all, when + ": every slot full");
    check_presign_reg(env, true, 0, 0, when);
  };
  auto changed = [&](uint8_t value, const std::string& when) {
    env.write(CEL_REG_ALARM_CAUSE, 0xFF);
    env.lc_state = value;
    env.run(40);
    uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
    env.check(cause == CEL_ALARM_LC_CHANGE, when + ": ALARM_CAUSE " + hex32(cause) + ", expected LC_CHANGE alone");
    env.check(env.dut()->alarm_o, when + ": alarm_o low");
    uint32_t valid = env.read(CEL_REG_SLOT_VALID);
    env.check(valid == 0, when + ": SLOT_VALID " + hex32(valid));
    for (unsigned slot = 0; slot < slots; ++slot) check_slot(env, slot, 0, when);
    check_presign_reg(env, false, 0, 0, when);
    post_sign(env, 0, 0, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, Status::kKeyPolicy, "use presign on the erased slot 0, " + when);
    env.verify_job(0, slots - 1, sm.msg, sm.sig, Status::kKeyPolicy, "VERIFY on the erased last slot, " + when);
    ring_and_drain(env);
    env.write(CEL_REG_ALARM_CAUSE, cause);
  };

  fill("in TEST");
  changed(CEL_LC_PROD, "TEST to PROD while idle");
  // test seeds are refused in PROD, so slot 0 takes its seed from the TRNG
  size_t from = env.trng.first_since_reset;
  post_keygen(env, 0, 0, ps, [&env, from, d] { return env.trng.bytes_from(from, 2 * d.lb); }, "KEYGEN slot 0 in PROD");
  for (unsigned slot = 1; slot < slots; ++slot) env.import_pk(0, slot, imported.pk, Status::kOk, "IMPORT_PK in PROD");
  ring_and_drain(env);
  post_presign(env, 0, 0, Status::kOk, "PRESIGN slot 0 in PROD");
  ring_and_drain(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == all, "in PROD: every slot full");
  check_presign_reg(env, true, 0, 0, "in PROD");
  changed(CEL_LC_TEST, "PROD to TEST while idle");

  // the ring keeps running
  write_test_seeds(env, a);
  fill("back in TEST");
  post_sign(env, 0, 0, CEL_FLAG_USE_PRESIGN, ps, msg, model_sign(ps, key, a, msg), Status::kOk, "SIGN with use presign after the changes");
  env.verify_job(0, slots - 1, sm.msg, sm.sig, Status::kOk, "VERIFY on the last slot after the changes");
  ring_and_drain(env);
}
Register r_lifecycle_slots("top_lifecycle_slots", top_lifecycle_slots);

// The seed source is latched at job start: CTRL.TEST_SEEDS written while a job waits on the TRNG, or
// while it runs from the test registers, does not change that job.
void top_seed_latch(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  env.trng.valid_pct = 0;  // no entropy until released below
  boot_sets(env, {&ps});
  TestSeeds a = test_seeds("a"), b = test_seeds("b");
  write_test_seeds(env, a);
  Bytes msg = cel::test_input("jobs.msg_b");
  size_t from = env.trng.first_since_reset;

  // KEYGEN from the TRNG, test seeds switched on while it waits for entropy
  test_seeds_on(env, false);
  unsigned waiting = post_keygen(env, 0, 0, ps, [&env, from, d] { return env.trng.bytes_from(from, 2 * d.lb); },
                                 "KEYGEN latched on the TRNG");
  env.doorbell();
  env.wait_until([&] { return job_running(env, waiting); }, 20000, "the KEYGEN to start");
  env.run(200);
  test_seeds_on(env, true);
  env.run(3000);
  env.check(env.pending() == 1, "KEYGEN latched on the TRNG completed with no entropy offered");
  env.trng.valid_pct = 60;
  env.drain();

  // KEYGEN from the test registers, switched off while it runs, with the TRNG silent
  env.trng.valid_pct = 0;
  env.run(50);
  Key test_key = cel::keygen(ps, a.seed_sk(d));
  unsigned running = post_keygen(env, 0, 1, ps, [=] { return test_key.seed_sk; }, "KEYGEN latched on the test registers");
  env.doorbell();
  env.wait_until([&] { return env.pending() == 0 || job_running(env, running); }, 20000, "the KEYGEN to start");
  test_seeds_on(env, false);
  env.drain(200000);
  env.trng.valid_pct = 60;

  // the same for SIGN, whose seed and salt come after the key expansion
  write_test_seeds(env, b);
  test_seeds_on(env, true);
  env.trng.valid_pct = 0;
  env.run(50);
  SignPost from_test = post_sign(env, 0, 1, 0, ps, msg, model_sign(ps, test_key, b, msg), Status::kOk,
                                 "SIGN latched on the test registers");
  env.doorbell();
  env.wait_until([&] { return env.pending() == 0 || job_running(env, from_test.index); }, 20000, "the SIGN to start");
  test_seeds_on(env, false);
  env.drain(400000);

  // SIGN from the TRNG, each from a fresh reset so that no entropy is buffered, first without and
  // then with the CTRL write while it waits
  for (bool toggle : {false, true}) {
    std::string what = toggle ? "SIGN latched on the TRNG" : "SIGN from the TRNG after a stall, no CTRL write";
    env.trng.valid_pct = 0;
    boot_sets(env, {&ps});
    write_test_seeds(env, a);
    test_seeds_on(env, true);
    post_keygen(env, 0, 1, ps, [=] { return test_key.seed_sk; }, "KEYGEN after a reset, before " + what);
    ring_and_drain(env);
    test_seeds_on(env, false);
    size_t sign_from = env.trng.first_since_reset;
    SignPost from_trng = post_sign(env, 0, 1, 0, ps, msg,
                                   [&env, ps, test_key, msg, sign_from, d] {
                                     Bytes rnd = env.trng.bytes_from(sign_from, 3 * d.lb);
                                     return cel::sign(ps, test_key, head(rnd, d.lb), Bytes(rnd.begin() + d.lb, rnd.end()),
                                                      msg);
                                   },
                                   Status::kOk, what);
    env.doorbell();
    env.wait_until([&] { return env.pending() == 0 || job_running(env, from_trng.index); }, 20000, what + " to start");
    env.run(200);
    if (toggle) test_seeds_on(env, true);
    env.run(4000);
    env.check(env.pending() == 1, what + ": completed with no entropy offered");
    env.trng.valid_pct = 60;
    env.drain(400000);
  }
}
Register r_seed_latch("top_seed_latch", top_seed_latch);

}  // namespace
}  // namespace tb
