#include <chrono>
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <set>

#include "cel_model.h"

using namespace cel;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// SHAKE of the empty string, FIPS 202 example values
void test_shake() {
  check(hex(shake(128, {}, 16)) == "7f9c2ba4e88f827d616045507605853e", "SHAKE-128 empty input");
  check(hex(shake(256, {}, 16)) == "46b9dd2b0ba88d13233b3feb743eeb24", "SHAKE-256 empty input");
  Bytes in = {0x01, 0x02};
  Bytes plain = shake(128, {0x01, 0x02, 0x05, 0x00}, 8);
  check(csprng(128, in, 5, 8) == plain, "CSPRNG appends u16(i) low byte first");
  check(hash(192, in, 3) == shake(256, {0x01, 0x02, 0x03, 0x80}, 48), "Hash appends 2^15 + i");
}

// derived values worked by hand from the formulas for two sets
void test_derived() {
  Derived d = derive(test_set("tiny-r-t128"));
  check(d.wp == 7 && d.wz == 3 && d.depth == 4, "tiny-r-t128 widths");
  check(d.y_bytes == 14 && d.v_bytes == 6 && d.resp_bytes == 52, "tiny-r-t128 resp_bytes");
  check(d.nodes_max == 10 && d.sig_bytes == 888 && d.pk_bytes == 39, "tiny-r-t128 sig_bytes and pk_bytes");
  d = derive(test_set("small-g-t192"));
  // wp 9, wz 7, nv 10, D 5: y 27, v 9, resp 27 + 9 + 48 = 84, nodes min(13, 8 * 5) = 13
  check(d.y_bytes == 27 && d.v_bytes == 9 && d.resp_bytes == 84 && d.nodes_max == 13, "small-g-t192 sizes");
  check(d.sig_bytes == 6 * 24 + 8 * 84 + 72 * 13, "small-g-t192 sig_bytes");
  const ParamSet& large = test_set("large-r");
  d = derive(large);
  check(d.nodes_max == 900 && d.depth == 10, "large-r nodes_max");
  check(large.budget.c1 == (2 * 1024 * 10 + 7) / 8 + 16, "large-r chall1 budget");
  for (const ParamSet& ps : test_sets()) check(check_load(ps) == LoadResult::kOk, ps.name + " loads");
}

void test_samplers() {
  // the last candidate may end exactly on the budget's last bit
  Bytes zeros(3, 0);
  check(sample_range(zeros, 8, 3, 0, 6).size() == 8, "candidate ending on bit 8B accepted");
  bool fault = false;
  try {
    sample_range(zeros, 9, 3, 0, 6);
  } catch (const BudgetFault&) {
    fault = true;
  }
  check(fault, "candidate past bit 8B is a budget fault");
  fault = false;
  try {
    sample_range(Bytes(8, 0xFF), 1, 3, 0, 6);
  } catch (const BudgetFault&) {
    fault = true;
  }
  check(fault, "rejected candidates exhaust the budget");
  // chall1 rejects zero
  Vec c = sample_range({0x00, 0x05}, 1, 3, 1, 6);
  check(c.size() == 1 && c[0] == 4, "F_p* skips zero candidates");  // bits 6..8 read 0, 0, 1
  // Fisher-Yates keeps weight w and is a permutation of the start vector
  for (unsigned t : {2u, 5u, 16u, 21u, 1024u}) {
    for (uint64_t s = 0; s < 20; ++s) {
      unsigned w = 1 + static_cast<unsigned>(s % (t - 1));
      std::vector<uint8_t> bits = sample_chall2(test_bytes(s + 7 * t, 4 * t + 64), t, w);
      unsigned weight = 0;
      for (uint8_t b : bits) weight += b;
      check(weight == w, "chall2 weight t=" + std::to_string(t));
    }
  }
  Vec elems = {1, 2, 3, 4, 5};
  Bytes packed = pack(elems, 3);
  check(packed.size() == 2 && packed[0] == 0xD1 && packed[1] == 0x58, "pack_p bit order");
}

// truncated tree leaves read left to right by an in-order walk must be rounds 0..t-1
void test_leaf_order() {
  for (unsigned t = 2; t <= 40; ++t) {
    ParamSet ps = make_set("walk", Variant::kRsdp, TreeShape::kTruncated, 128, 127, 7, 2, 16, 8, 0, t, 1);
    Derived d = derive(ps);
    std::vector<unsigned> order;
    std::function<void(unsigned)> walk = [&](unsigned j) {
      if (j >= t - 1) {
        order.push_back(j);
        return;
      }
      walk(2 * j + 1);
      walk(2 * j + 2);
    };
    walk(0);
    unsigned q = 1u << d.depth, c = 2 * t - q;
    bool ok = order.size() == t;
    for (unsigned i = 0; ok && i < t; ++i) {
      unsigned node = i < c ? q - 1 + i : q / 2 - 1 + c / 2 + (i - c);
      ok = order[i] == node;
    }
    check(ok, "leaf order t=" + std::to_string(t));
  }
}

// sign and verify a set, then every mutant and every single-byte flip
void round_trip(const ParamSet& ps, uint64_t seed, bool every_byte) {
  Derived d = derive(ps);
  Key key = keygen(ps, test_bytes(seed, 2 * d.lb));
  check(key.pk.size() == d.pk_bytes, ps.name + " pk length");
  check(check_public_key(ps, key.pk) == Status::kOk, ps.name + " pk well formed");
  Key again = keygen(ps, key.seed_sk);
  check(again.pk == key.pk, ps.name + " keygen deterministic");
  Bytes msg = test_bytes(seed + 1, 1 + seed % 300);
  Bytes sig = sign(ps, key, test_bytes(seed + 2, d.lb), test_bytes(seed + 3, 2 * d.lb), msg);
  check(sig.size() == d.sig_bytes, ps.name + " sig length");
  check(sig == sign(ps, key, test_bytes(seed + 2, d.lb), test_bytes(seed + 3, 2 * d.lb), msg),
        ps.name + " sign deterministic");
  check(verify(ps, key.pk, msg, sig) == Status::kOk, ps.name + " valid signature accepted");

  // layout: w revealed rounds, node pairs within nodes_max
  std::vector<Field> fields = layout(ps, sig);
  unsigned resp = 0, pairs = 0;
  for (const Field& f : fields) {
    resp += f.kind == FieldKind::kCmt1;
    pairs += f.kind == FieldKind::kSeedNode;
  }
  check(resp == ps.t - ps.w && pairs >= 1 && pairs <= d.nodes_max, ps.name + " layout counts");

  Bytes other_msg = msg;
  other_msg[0] ^= 1;
  check(verify(ps, key.pk, other_msg, sig) == Status::kInvalid, ps.name + " other message rejected");
  Key other = keygen(ps, test_bytes(seed + 9, 2 * d.lb));
  check(verify(ps, other.pk, msg, sig) == Status::kInvalid, ps.name + " other key rejected");
  for (const Mutant& mu : mutants(ps, sig, seed)) {
    check(verify(ps, key.pk, msg, mu.sig) == Status::kInvalid, ps.name + " mutant " + mu.name);
  }
  for (const Mutant& mu : bad_public_keys(ps, key.pk)) {
    check(check_public_key(ps, mu.sig) == Status::kInvalid, ps.name + " bad key " + mu.name);
  }
  if (every_byte) {
    std::mt19937 rng(static_cast<unsigned>(seed));
    for (size_t j = 0; j < sig.size(); ++j) {
      Bytes bad = sig;
      flip_bit(bad, j, rng() % 8);
      if (verify(ps, key.pk, msg, bad) != Status::kInvalid) {
        check(false, ps.name + " flip of byte " + std::to_string(j) + " accepted");
        break;
      }
    }
  }
}

// two keys sharing seed_pk with different seed_e
void test_shared_seed_pk() {
  const ParamSet& ps = test_set("small-r-t256");
  Derived d = derive(ps);
  Bytes seed_pk = test_bytes(50, 2 * d.lb);
  Key a = keygen_expanded(ps, test_bytes(51, 2 * d.lb), seed_pk);
  Key b = keygen_expanded(ps, test_bytes(52, 2 * d.lb), seed_pk);
  check(a.s != b.s, "shared seed_pk keys differ in s");
  Bytes msg = test_bytes(53, 40);
  Bytes sig_a = sign(ps, a, test_bytes(54, d.lb), test_bytes(55, 2 * d.lb), msg);
  check(verify(ps, a.pk, msg, sig_a) == Status::kOk, "shared seed_pk: own key accepts");
  check(verify(ps, b.pk, msg, sig_a) == Status::kInvalid, "shared seed_pk: other s rejects");
}

void test_budget_fault() {
  ParamSet ps = test_set("tiny-r-t128");
  Derived d = derive(ps);
  ParamSet tight = ps;
  tight.budget.v = (ps.k * (ps.n - ps.k) * d.wp) / 8 - 1;  // short of one candidate per element
  bool fault = false;
  try {
    keygen(tight, test_bytes(60, 2 * d.lb));
  } catch (const BudgetFault&) {
    fault = true;
  }
  check(fault, "keygen with a short V budget faults");
  Key key = keygen(ps, test_bytes(61, 2 * d.lb));
  tight = ps;
  tight.budget.uround = 13;  // 104 bits, short of 16 candidates of 7 bits
  fault = false;
  try {
    for (uint64_t s = 0; s < 4; ++s) sign(tight, key, test_bytes(62 + s, d.lb), test_bytes(70, 2 * d.lb), {});
  } catch (const BudgetFault&) {
    fault = true;
  }
  check(fault, "sign with a short u' budget faults");
}

void test_load_checks() {
  ParamSet ps = test_set("tiny-r-t128");
  ParamSet bad = ps;
  bad.g = 3;  // 3 has order 126 modulo 127
  check(check_load(bad) == LoadResult::kOrder, "g of wrong order");
  bad = ps;
  bad.z = 5;  // 5 does not divide 126
  check(check_load(bad) == LoadResult::kRange, "z not dividing p - 1");
  bad = ps;
  bad.w = ps.t;
  check(check_load(bad) == LoadResult::kRange, "w equal to t");
  bad = ps;
  bad.tree = TreeShape::kFast;
  bad.t = 3;
  bad.w = 1;
  check(check_load(bad) == LoadResult::kRange, "fast tree with t below 4");
  bad = ps;
  bad.budget.c2 = 0;
  check(check_load(bad) == LoadResult::kRange, "zero budget");
}

// random legal sets with odd shapes
void test_random_sets() {
  struct Field3 {
    unsigned p, z, g;
  };
  const Field3 fields[] = {{127, 7, 2}, {509, 127, 16}, {1019, 509, 4}, {11, 5, 3}};
  std::mt19937 rng(11);
  for (unsigned j = 0; j < 12; ++j) {
    const Field3& f = fields[rng() % 4];
    Variant variant = rng() % 2 ? Variant::kRsdpG : Variant::kRsdp;
    TreeShape tree = rng() % 2 ? TreeShape::kFast : TreeShape::kTruncated;
    unsigned lambda = 128 + 64 * (rng() % 3);
    unsigned n = 2 + rng() % 20, k = 1 + rng() % (n - 1), m = 1 + rng() % (n - 1);
    unsigned t = (tree == TreeShape::kFast ? 4 : 2) + rng() % 30, w = 1 + rng() % (t - 1);
    ParamSet ps = make_set("random" + std::to_string(j), variant, tree, lambda, f.p, f.z, f.g, n, k, m, t, w);
    if (check_load(ps) != LoadResult::kOk) {
      check(false, ps.name + " random set legal");
      continue;
    }
    round_trip(ps, 100 + j, false);
  }
}

}  // namespace

int main(int argc, char** argv) {
  bool with_large = true;
  for (int j = 1; j < argc; ++j)
    if (!std::strcmp(argv[j], "--small")) with_large = false;
  auto start = std::chrono::steady_clock::now();
  test_shake();
  test_derived();
  test_samplers();
  test_leaf_order();
  test_load_checks();
  test_budget_fault();
  test_shared_seed_pk();
  uint64_t seed = 1;
  for (const std::string& name : small_set_names()) round_trip(test_set(name), seed++, true);
  test_random_sets();
  if (with_large) {
    round_trip(test_set("large-r"), 20, false);
    round_trip(test_set("large-g"), 21, false);
  }
  double secs = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("model self-test: %d failures (%.1f s)\n", failures, secs);
  return failures ? 1 : 0;
}
