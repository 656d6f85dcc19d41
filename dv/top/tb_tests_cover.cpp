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

// The combinations the test sets leave out, each with KEYGEN, SIGN (with
// verify after sign on every other set) and VERIFY against the model.
void top_cover_sets(Env& env) {
  std::vector<ParamSet> sets = {
      cel::make_set("cover-r-f128", Variant::kRsdp, TreeShape::kFast, 128, 127, 7, 2, 16, 8, 0, 16, 10),
      cel::make_set("cover-g-t128", Variant::kRsdpG, TreeShape::kTruncated, 128, 509, 127, 16, 16, 8, 6, 16, 10),
      cel::make_set("cover-r-t192", Variant::kRsdp, TreeShape::kTruncated, 192, 127, 7, 2, 24, 12, 0, 21, 13),
      cel::make_set("cover-g-f192", Variant::kRsdpG, TreeShape::kFast, 192, 509, 127, 16, 24, 12, 10, 20, 12),
      cel::make_set("cover-r-f256", Variant::kRsdp, TreeShape::kFast, 256, 127, 7, 2, 32, 16, 0, 24, 15),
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

}  // namespace
}  // namespace tb
