#include <cinttypes>
#include <cstdio>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;
using cel::TreeShape;
using cel::Variant;

// HELPERS

// a buffer that starts exactly `offset` bytes past an 8-byte boundary
uint64_t place_at(Env& env, const Bytes& data, unsigned offset) {
  uint64_t addr = env.alloc(data.size() + 8, false) + offset;
  env.mem.write(addr, data);
  return addr;
}

Bytes head(const Bytes& b, size_t len) { return Bytes(b.begin(), b.begin() + len); }

void load_test_seeds(Env& env, const Bytes& seed, const Bytes& salt) {
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t word_seed = 0, word_salt = 0;
    for (unsigned b = 0; b < 4; ++b) {
      word_seed |= static_cast<uint32_t>(seed[4 * j + b]) << (8 * b);
      word_salt |= static_cast<uint32_t>(salt[4 * j + b]) << (8 * b);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), word_seed), "TEST_SEED write in TEST");
    env.check(!env.write(CEL_REG_TEST_SALT(j), word_salt), "TEST_SALT write in TEST");
  }
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);
}

Job verify_at(Env& env, unsigned set, unsigned slot, const Bytes& msg, unsigned msg_offset, const Bytes& sig,
              unsigned sig_offset) {
  Job job = plain_job(env, CEL_OP_VERIFY, set, slot);
  job.msg_addr = place_at(env, msg, msg_offset);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = place_at(env, sig, sig_offset);
  job.sig_len = static_cast<uint32_t>(sig.size());
  return job;
}

// VARIANT, TREE SHAPE AND LAMBDA

// The combinations the small test sets leave out (RSDP(G) with the truncated
// tree at lambda 256 only in large-g), each with KEYGEN, SIGN (with verify
// after sign on every other set) and VERIFY against the model.
void top_cover_sets(Env& env) {
  std::vector<ParamSet> sets = {
      cel::make_set("cover-r-f128", Variant::kRsdp, TreeShape::kFast, 128, 127, 7, 2, 16, 8, 0, 16, 10),
      cel::make_set("cover-g-t128", Variant::kRsdpG, TreeShape::kTruncated, 128, 509, 127, 16, 16, 8, 6, 16, 10),
      cel::make_set("cover-r-t192", Variant::kRsdp, TreeShape::kTruncated, 192, 127, 7, 2, 24, 12, 0, 21, 13),
      cel::make_set("cover-g-f192", Variant::kRsdpG, TreeShape::kFast, 192, 509, 127, 16, 24, 12, 10, 20, 12),
      cel::make_set("cover-r-f256", Variant::kRsdp, TreeShape::kFast, 256, 127, 7, 2, 32, 16, 0, 24, 15),
      cel::make_set("cover-g-t256", Variant::kRsdpG, TreeShape::kTruncated, 256, 509, 127, 16, 32, 16, 12, 24, 15),
  };
  env.boot();
  env.ring_setup(8);
  Bytes seed = cel::test_bytes(env.seed * 1000 + 11, 64);
  Bytes salt = cel::test_bytes(env.seed * 1000 + 12, 64);
  load_test_seeds(env, seed, salt);

  for (unsigned j = 0; j < sets.size(); ++j) {
    const ParamSet& ps = sets[j];
    Derived d = cel::derive(ps);
    unsigned set = j % 4, slot = j;
    env.check(env.load_set(set, ps) == cel::LoadResult::kOk, "load of " + ps.name);
    Key key = cel::keygen(ps, head(seed, 2 * d.lb));

    // KEYGEN
    Job keygen = plain_job(env, CEL_OP_KEYGEN, set, slot);
    keygen.pk_addr = place_at(env, Bytes(d.pk_bytes + 3, 0x5A), j % 8);
    keygen.pk_len = d.pk_bytes + 3;
    Expect ek = expect_status(Status::kOk, ps.name + " KEYGEN", d.pk_bytes);
    uint64_t pk_addr = keygen.pk_addr;
    Bytes pk = key.pk;
    ek.check = [&env, pk_addr, pk, ps] {
      env.check(env.mem.read(pk_addr, pk.size()) == pk, ps.name + ": public key differs from the model");
    };
    env.post(keygen, ek);
    ring_and_drain(env);

    // SIGN
    Bytes msg = cel::test_bytes(env.seed * 1000 + 20 + j, 5 + 17 * j);
    Bytes want = cel::sign(ps, key, head(seed, d.lb), head(salt, 2 * d.lb), msg);
    env.check(want.size() == d.sig_bytes, ps.name + ": model signature length");
    env.check(cel::verify(ps, key.pk, msg, want) == Status::kOk, ps.name + ": the model accepts its own signature");
    Job sign = plain_job(env, CEL_OP_SIGN, set, slot);
    sign.flags = j % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0;
    sign.msg_addr = place_at(env, msg, (j + 3) % 8);
    sign.msg_len = static_cast<uint32_t>(msg.size());
    sign.sig_len = d.sig_bytes + 5;
    sign.sig_addr = place_at(env, Bytes(sign.sig_len, 0xC3), (j + 5) % 8);
    Expect es = expect_status(Status::kOk, ps.name + " SIGN", d.sig_bytes);
    uint64_t sig_addr = sign.sig_addr;
    es.check = [&env, sig_addr, want, ps] {
      Bytes got = env.mem.read(sig_addr, want.size() + 5);
      env.check(Bytes(got.begin(), got.begin() + want.size()) == want, ps.name + ": signature differs from the model");
      env.check(Bytes(got.begin() + want.size(), got.end()) == Bytes(5, 0xC3), ps.name + ": bytes past sig_bytes changed");
    };
    env.post(sign, es);
    ring_and_drain(env);

    // VERIFY of the same signature, and of one with a flipped bit
    env.post(verify_at(env, set, slot, msg, j % 8, want, (j + 1) % 8), expect_status(Status::kOk, ps.name + " VERIFY"));
    Bytes bad = want;
    cel::flip_bit(bad, bad.size() / 2, j % 8);
    Status model = cel::verify(ps, key.pk, msg, bad);
    env.check(model == Status::kInvalid, ps.name + ": the model rejects a flipped bit");
    env.post(verify_at(env, set, slot, msg, 0, bad, 0), expect_status(model, ps.name + " VERIFY of a flipped bit"));
    ring_and_drain(env);
  }
}
Register r_sets("top_cover_sets", top_cover_sets);

// BUFFER OFFSETS AND LENGTHS

// Eight RSDP sets whose sig_bytes take every value modulo 8. VERIFY jobs
// on them put the message and the signature at every offset modulo 8, with
// every message length and signature length modulo 8.
void top_cover_buffers(Env& env) {
  std::vector<ParamSet> sets(8);
  std::vector<bool> found(8, false);
  for (unsigned n = 8; n <= 48; ++n)
    for (unsigned w = 8; w < 16; ++w) {
      ParamSet ps = cel::make_set("cover-n" + std::to_string(n) + "-w" + std::to_string(w), Variant::kRsdp,
                                  TreeShape::kTruncated, 128, 127, 7, 2, n, n / 2, 0, 16, w);
      if (cel::check_load(ps) != cel::LoadResult::kOk) continue;
      unsigned r = cel::derive(ps).sig_bytes % 8;
      if (!found[r]) {
        found[r] = true;
        sets[r] = ps;
      }
    }
  for (unsigned r = 0; r < 8; ++r)
    if (!found[r]) throw Fatal("no test set with sig_bytes = " + std::to_string(r) + " mod 8");

  env.boot();
  env.ring_setup(8);
  for (unsigned group = 0; group < 2; ++group) {
    for (unsigned set = 0; set < 4; ++set) {
      const ParamSet& ps = sets[4 * group + set];
      env.check(env.load_set(set, ps) == cel::LoadResult::kOk, "load of " + ps.name);
    }
    for (unsigned set = 0; set < 4; ++set) {
      unsigned r = 4 * group + set;
      const ParamSet& ps = sets[r];
      Derived d = cel::derive(ps);
      Key key = cel::keygen(ps, cel::test_bytes(env.seed * 1000 + 40 + r, 2 * d.lb));
      env.import_pk(set, r, key.pk, Status::kOk, ps.name + " IMPORT_PK");
      ring_and_drain(env);
      for (unsigned offset = 0; offset < 8; ++offset) {
        size_t msg_len = 8 * (1 + offset % 3) + (r + offset) % 8;
        Bytes msg = cel::test_bytes(env.seed * 1000 + 100 + 8 * r + offset, msg_len);
        Bytes sig = cel::sign(ps, key, cel::test_bytes(env.seed + 7 * r + offset, d.lb),
                              cel::test_bytes(env.seed + 9 * r + offset, 2 * d.lb), msg);
        env.check(cel::verify(ps, key.pk, msg, sig) == Status::kOk, ps.name + ": the model accepts its own signature");
        env.post(verify_at(env, set, r, msg, offset, sig, offset),
                 expect_status(Status::kOk, ps.name + " VERIFY, buffers at offset " + std::to_string(offset)));
      }
      ring_and_drain(env);
    }
  }
  std::printf("sig_bytes of the eight sets:");
  for (const ParamSet& ps : sets) std::printf(" %u", cel::derive(ps).sig_bytes);
  std::printf("\n");
}
Register r_buffers("top_cover_buffers", top_cover_buffers);


// JOBS STOPPED IN A CHOSEN PHASE

// Watches the data bursts that touch one buffer.
struct BufferWatch {
  uint64_t lo = 0, hi = 0;
  bool read = false, written = false;
  uint64_t first_read = 0;
};

void watch(Env& env, BufferWatch& w, uint64_t lo, uint64_t len) {
  w = BufferWatch{lo, lo + len};
  auto saved_ar = env.mem.on_ar;
  auto saved_aw = env.mem.on_aw;
  env.mem.on_ar = [&env, &w, saved_ar](const ReadBurst& rb) {
    if (saved_ar) saved_ar(rb);
    if (rb.id == 1 && rb.addr + 8 * (rb.len + 1) > w.lo && rb.addr < w.hi && !w.read) {
      w.read = true;
      w.first_read = env.cycle;
    }
  };
  env.mem.on_aw = [&w, saved_aw](const WriteBurst& wb) {
    if (saved_aw) saved_aw(wb);
    if (wb.id == 1 && wb.addr + 8 * (wb.len + 1) > w.lo && wb.addr < w.hi) w.written = true;
  };
}

struct Bench {
  ParamSet ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  Bytes seed, salt;
  Key key;
  std::function<void(const ReadBurst&)> env_ar;
  std::function<void(const WriteBurst&)> env_aw;
};

void bench_boot(Env& env, Bench& b, uint64_t salt_seed) {
  env.boot();
  env.check(env.load_set(0, b.ps) == cel::LoadResult::kOk, "load of " + b.ps.name);
  env.ring_setup(8);
  b.seed = cel::test_bytes(env.seed * 1000 + salt_seed, 64);
  b.salt = cel::test_bytes(env.seed * 1000 + salt_seed + 1, 64);
  load_test_seeds(env, b.seed, b.salt);
  b.key = cel::keygen(b.ps, head(b.seed, 2 * b.d.lb));
  b.env_ar = env.mem.on_ar;
  b.env_aw = env.mem.on_aw;
}

void unwatch(Env& env, const Bench& b) {
  env.mem.on_ar = b.env_ar;
  env.mem.on_aw = b.env_aw;
}

void keygen_checked(Env& env, const Bench& b, unsigned slot, const std::string& what) {
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot);
  job.pk_addr = env.alloc(b.d.pk_bytes);
  job.pk_len = b.d.pk_bytes;
  Expect e = expect_status(Status::kOk, what, b.d.pk_bytes);
  uint64_t addr = job.pk_addr;
  Bytes pk = b.key.pk;
  e.check = [&env, addr, pk, what] { env.check(env.mem.read(addr, pk.size()) == pk, what + ": public key differs from the model"); };
  env.post(job, e);
  ring_and_drain(env);
}

// A SIGN whose buffer must hold the model's signature after OK, and no
// signature byte after any other status.
unsigned post_sign_checked(Env& env, const Bench& b, unsigned slot, uint8_t flags, const Bytes& msg, Status status,
                           const std::string& what, uint64_t* sig_addr_out = nullptr, uint64_t* msg_addr_out = nullptr) {
  Bytes want = cel::sign(b.ps, b.key, head(b.seed, b.d.lb), head(b.salt, 2 * b.d.lb), msg);
  Job job = plain_job(env, CEL_OP_SIGN, 0, slot);
  job.flags = flags;
  job.msg_addr = place_at(env, msg, 5);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_len = b.d.sig_bytes;
  Bytes before(b.d.sig_bytes, 0x96);
  job.sig_addr = place_at(env, before, 3);
  uint64_t sig_addr = job.sig_addr;
  Expect e = expect_status(status, what, status == Status::kOk ? b.d.sig_bytes : 0);
  e.check = [&env, sig_addr, before, want, status, what] {
    Bytes now = env.mem.read(sig_addr, before.size());
    if (status == Status::kOk) {
      env.check(now == want, what + ": signature differs from the model");
      return;
    }
    size_t left = 0;
    for (size_t j = 0; j < now.size(); ++j) left += now[j] != before[j] && now[j] != 0;
    env.check(left == 0, what + ": " + std::to_string(left) + " signature bytes left in memory");
  };
  if (sig_addr_out) *sig_addr_out = sig_addr;
  if (msg_addr_out) *msg_addr_out = job.msg_addr;
  return env.post(job, e);
}

uint32_t slot_valid(Env& env) { return env.read(CEL_REG_SLOT_VALID); }

// SIGN with verify after sign aborted in its read-back of the signature,
// PRESIGN aborted in its round loop and IMPORT_PK aborted in its key read,
// each with a read outstanding: ABORTED, no signature bytes left, the
// signing slot zeroized, no alarm. The slot then signs against the model.
void top_cover_abort_phases(Env& env) {
  Bench b;
  bench_boot(env, b, 61);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 63, 3000);
  BufferWatch w;

  // SIGN in verify after sign
  std::string what = "SIGN aborted in its read-back for verify after sign";
  keygen_checked(env, b, 2, "KEYGEN before the " + what);
  uint64_t sig_addr = 0;
  unsigned index = post_sign_checked(env, b, 2, CEL_FLAG_VERIFY_AFTER_SIGN, msg, Status::kAborted, what, &sig_addr);
  watch(env, w, sig_addr, b.d.sig_bytes);
  env.mem.cfg.read_latency = 200;
  env.doorbell();
  env.wait_until([&] { return w.read; }, 400000, what + ": the read-back to start");
  env.check(env.mem.reads_outstanding() > 0, what + ": no read outstanding at the abort");
  env.write(CEL_REG_ABORT, index & CEL_RING_IDX_MASK);
  env.drain();
  unwatch(env, b);
  env.check(!(slot_valid(env) & (1u << 2)), what + ": the signing slot is not zeroized");
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, what + ": an alarm is raised");

  // PRESIGN in its round loop, once the seed tree has been built
  what = "PRESIGN aborted in its round loop";
  keygen_checked(env, b, 2, "KEYGEN before the " + what);
  index = env.post(plain_job(env, CEL_OP_PRESIGN, 0, 2), expect_status(Status::kAborted, what));
  env.doorbell();
  env.wait_until([&] { return job_running(env, index); }, 20000, what + ": the PRESIGN to start");
  env.wait_until([&] { return env.dut()->seq_loop_o; }, 20000, what + ": the PRESIGN's round loop");
  env.run(100);
  env.check(job_running(env, index), what + ": the PRESIGN ended before the abort");
  env.write(CEL_REG_ABORT, index & CEL_RING_IDX_MASK);
  env.drain();
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), what + ": a presign is parked");
  env.check(!(slot_valid(env) & (1u << 2)), what + ": the signing slot is not zeroized");

  // IMPORT_PK in its key read
  what = "IMPORT_PK aborted in its key read";
  Job import = plain_job(env, CEL_OP_IMPORT_PK, 0, 4);
  import.pk_addr = place_at(env, b.key.pk, 6);
  import.pk_len = b.d.pk_bytes;
  index = env.post(import, expect_status(Status::kAborted, what));
  watch(env, w, import.pk_addr, b.d.pk_bytes);
  env.doorbell();
  env.wait_until([&] { return w.read; }, 20000, what + ": the key read to start");
  env.write(CEL_REG_ABORT, index & CEL_RING_IDX_MASK);
  env.drain();
  unwatch(env, b);
  env.mem.cfg.read_latency = 20;
  env.check(!(slot_valid(env) & (1u << 4)), what + ": the slot holds a key");

  // the slot signs again
  keygen_checked(env, b, 2, "KEYGEN after the aborts");
  post_sign_checked(env, b, 2, CEL_FLAG_VERIFY_AFTER_SIGN, msg, Status::kOk, "SIGN after the aborts");
  ring_and_drain(env);
}
Register r_abort_phases("top_cover_abort_phases", top_cover_abort_phases);

// LIFECYCLE CHANGES IN EACH SIGN PHASE

// TEST to PROD and TEST to an invalid value in the later phases of a SIGN
// with verify after sign, and in a PRESIGN and an IMPORT_PK: FAULT, no
// signature bytes, ALARM_CAUSE.LC_CHANGE (with LC_INVALID for the invalid
// value), every slot zeroized. The lifecycle then goes back to TEST.
void top_cover_lifecycle_phases(Env& env) {
  Bench b;
  bench_boot(env, b, 71);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 73, 800);
  BufferWatch w;

  // reference SIGN, which times the first loop
  keygen_checked(env, b, 0, "KEYGEN for the reference SIGN");
  uint64_t msg_addr = 0;
  post_sign_checked(env, b, 0, CEL_FLAG_VERIFY_AFTER_SIGN, msg, Status::kOk, "reference SIGN", nullptr, &msg_addr);
  watch(env, w, msg_addr, msg.size());
  uint64_t start = env.cycle;
  ring_and_drain(env);
  unwatch(env, b);
  env.check(w.read, "reference SIGN: no message read seen");
  uint64_t first_loop = (w.first_read - start) * 6 / 10;

  enum Trigger { kFirstLoop, kMessage, kOutput, kReadBack, kPresign, kImport };
  struct Case {
    Trigger trigger;
    uint8_t lc;
    const char* what;
  };
  const Case cases[] = {
      {kOutput, CEL_LC_PROD, "TEST to PROD in the signature writes"},
      {kReadBack, CEL_LC_PROD, "TEST to PROD in verify after sign"},
      {kFirstLoop, 0x00, "TEST to an invalid value in the first loop"},
      {kMessage, 0x00, "TEST to an invalid value in the message read"},
      {kOutput, 0x00, "TEST to an invalid value in the signature writes"},
      {kReadBack, 0x00, "TEST to an invalid value in verify after sign"},
      {kPresign, CEL_LC_PROD, "TEST to PROD in a PRESIGN"},
      {kImport, CEL_LC_PROD, "TEST to PROD in an IMPORT_PK"},
  };
  for (const Case& c : cases) {
    std::string what = c.what;
    env.lc_state = CEL_LC_TEST;
    env.run(30);
    env.write(CEL_REG_ALARM_CAUSE, 0x1FF);
    load_test_seeds(env, b.seed, b.salt);
    if (slot_valid(env) & 1u) {
      env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 0), expect_status(Status::kOk, "ZEROIZE_SLOT before " + what));
      ring_and_drain(env);
    }
    keygen_checked(env, b, 0, "KEYGEN before " + what);
    env.check(slot_valid(env) == 1u, what + ": slot 0 alone holds a key before the change");

    unsigned index = 0;
    uint64_t sig_addr = 0;
    if (c.trigger == kPresign) {
      index = env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kFault, what));
    } else if (c.trigger == kImport) {
      Job import = plain_job(env, CEL_OP_IMPORT_PK, 0, 3);
      import.pk_addr = place_at(env, b.key.pk, 2);
      import.pk_len = b.d.pk_bytes;
      index = env.post(import, expect_status(Status::kFault, what));
      watch(env, w, import.pk_addr, b.d.pk_bytes);
    } else {
      index = post_sign_checked(env, b, 0, CEL_FLAG_VERIFY_AFTER_SIGN, msg, Status::kFault, what, &sig_addr, &msg_addr);
      watch(env, w, c.trigger == kMessage ? msg_addr : sig_addr, c.trigger == kMessage ? msg.size() : b.d.sig_bytes);
    }
    env.mem.cfg.read_latency = c.trigger == kImport ? 300 : 20;
    env.mem.cfg.write_latency = c.trigger == kOutput ? 300 : 6;
    start = env.cycle;
    env.doorbell();
    switch (c.trigger) {
      case kFirstLoop:
        env.wait_until([&] { return env.cycle >= start + first_loop; }, first_loop + 10, what + ": the first loop");
        env.check(!w.read, what + ": the message read has started");
        break;
      case kMessage:
      case kReadBack:
      case kImport:
        env.wait_until([&] { return w.read; }, 400000, what + ": the read to start");
        break;
      case kOutput:
        env.wait_until([&] { return w.written; }, 400000, what + ": the signature writes to start");
        env.check(!w.read, what + ": the read-back has started");
        break;
      case kPresign:
        env.wait_until([&] { return job_running(env, index); }, 20000, what + ": the PRESIGN to start");
        env.wait_until([&] { return env.dut()->seq_loop_o; }, 20000, what + ": the PRESIGN's round loop");
        env.run(100);
        break;
    }
    env.check(job_running(env, index), what + ": the job ended before the change");
    env.lc_state = c.lc;
    env.drain();
    unwatch(env, b);
    uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
    uint32_t want = CEL_ALARM_LC_CHANGE | (c.lc == 0x00 ? CEL_ALARM_LC_INVALID : 0u);
    env.check((cause & ~CEL_ALARM_LC_INVALID) == CEL_ALARM_LC_CHANGE && (cause & want) == want,
              what + ": ALARM_CAUSE " + hex32(cause));
    env.check(env.dut()->alarm_o, what + ": alarm_o low");
    env.check(slot_valid(env) == 0, what + ": slots left after the change");
    env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), what + ": a presign is parked");
  }
  env.mem.cfg.read_latency = 20;
  env.mem.cfg.write_latency = 6;

  // back in TEST the engine signs against the model
  env.lc_state = CEL_LC_TEST;
  env.run(30);
  env.write(CEL_REG_ALARM_CAUSE, 0x1FF);
  load_test_seeds(env, b.seed, b.salt);
  keygen_checked(env, b, 0, "KEYGEN after the changes");
  post_sign_checked(env, b, 0, CEL_FLAG_VERIFY_AFTER_SIGN, msg, Status::kOk, "SIGN after the changes");
  ring_and_drain(env);
}
Register r_lifecycle("top_cover_lifecycle_phases", top_cover_lifecycle_phases);

// PRESIGN DISCARD RULES

// ZEROIZE_SLOT of another slot keeps a parked presign and ZEROIZE_SLOT of
// the bound slot discards it; a load of another set keeps it and a load of
// the bound set discards it. A PRESIGN parked after all of these gives the
// model's signature.
void top_cover_presign_rules(Env& env) {
  Bench b;
  bench_boot(env, b, 81);
  ParamSet other = cel::test_set("tiny-g-f128");
  env.check(env.load_set(1, other) == cel::LoadResult::kOk, "load of " + other.name);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 83, 90);
  uint32_t bound = CEL_PRESIGN_PARKED | (1u << CEL_PRESIGN_SLOT_SHIFT);
  auto parked = [&env] { return env.read(CEL_REG_PRESIGN) & 0xFFu; };

  keygen_checked(env, b, 1, "KEYGEN of slot 1");
  keygen_checked(env, b, 2, "KEYGEN of slot 2");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 1), expect_status(Status::kOk, "PRESIGN on slot 1"));
  ring_and_drain(env);
  env.check(parked() == bound, "PRESIGN register " + hex32(parked()) + " after PRESIGN on slot 1");
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 2), expect_status(Status::kOk, "ZEROIZE_SLOT of slot 2"));
  ring_and_drain(env);
  env.check(parked() == bound, "ZEROIZE_SLOT of another slot discards the presign");
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 1), expect_status(Status::kOk, "ZEROIZE_SLOT of slot 1"));
  ring_and_drain(env);
  env.check(parked() == 0, "ZEROIZE_SLOT of the bound slot keeps the presign");

  keygen_checked(env, b, 1, "KEYGEN of slot 1 again");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 1), expect_status(Status::kOk, "PRESIGN on slot 1 again"));
  ring_and_drain(env);
  env.check(parked() == bound, "PRESIGN register after the second PRESIGN");
  env.check(env.load_set(1, other) == cel::LoadResult::kOk, "reload of set 1");
  env.check(parked() == bound, "a load of another set discards the presign");
  env.check(env.load_set(0, b.ps) == cel::LoadResult::kOk, "reload of set 0");
  env.check(parked() == 0, "a load of the bound set keeps the presign");

  // a presign parked now signs as the model does
  keygen_checked(env, b, 3, "KEYGEN of slot 3");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 3), expect_status(Status::kOk, "PRESIGN on slot 3"));
  ring_and_drain(env);
  post_sign_checked(env, b, 3, CEL_FLAG_USE_PRESIGN, msg, Status::kOk, "SIGN with use presign on slot 3");
  ring_and_drain(env);
  env.check(parked() == 0, "the SIGN with use presign did not consume the presign");
}
Register r_presign_rules("top_cover_presign_rules", top_cover_presign_rules);

// A stray R beat while a PRESIGN runs ends it with BUS_ERROR. The PRESIGN
// keeps its slot and parks nothing, so a SIGN with use presign on the slot
// ends NO_PRESIGN, and a new PRESIGN then signs as the model does.
void top_cover_presign_bus_error(Env& env) {
  Bench b;
  bench_boot(env, b, 91);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 93, 70);
  keygen_checked(env, b, 3, "KEYGEN of slot 3");
  unsigned index =
      env.post(plain_job(env, CEL_OP_PRESIGN, 0, 3), expect_status(Status::kBusError, "PRESIGN hit by a stray R beat"));
  env.doorbell();
  env.wait_until([&] { return job_running(env, index); }, 20000, "the PRESIGN to start");
  env.run(400);
  env.check(job_running(env, index) && env.mem.reads_outstanding() == 0, "the PRESIGN runs with no read outstanding");
  env.mem.inject_stray_beat(1);
  env.drain();
  uint32_t parked = env.read(CEL_REG_PRESIGN) & 0xFFu;
  env.check(!(parked & CEL_PRESIGN_PARKED), "PRESIGN register " + hex32(parked) + " after a PRESIGN that ended with BUS_ERROR");
  env.check(slot_valid(env) & (1u << 3), "a PRESIGN that ended with BUS_ERROR zeroized its slot");
  post_sign_checked(env, b, 3, CEL_FLAG_USE_PRESIGN, msg, Status::kNoPresign, "SIGN with use presign after the BUS_ERROR");
  ring_and_drain(env);
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 3), expect_status(Status::kOk, "PRESIGN on slot 3"));
  ring_and_drain(env);
  post_sign_checked(env, b, 3, CEL_FLAG_USE_PRESIGN, msg, Status::kOk, "SIGN with use presign on slot 3");
  ring_and_drain(env);
}
Register r_presign_bus_error("top_cover_presign_bus_error", top_cover_presign_bus_error);

}  // namespace
}  // namespace tb
