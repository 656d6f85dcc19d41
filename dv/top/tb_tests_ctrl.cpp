#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::LoadResult;
using cel::ParamSet;
using cel::Status;
using cel::TreeShape;
using cel::Variant;

const char* load_name(LoadResult r) {
  static const char* names[] = {"OK", "SET_BUSY", "RANGE", "ORDER", "NOT_READY"};
  unsigned v = static_cast<unsigned>(r);
  return v < 5 ? names[v] : "UNKNOWN";
}

// LIFECYCLE

void check_test_seed_writes(Env& env, bool accepted, const std::string& when) {
  unsigned refused = 0;
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    refused += env.write(CEL_REG_TEST_SEED(j), 0x01010101u * (j + 1));
    refused += env.write(CEL_REG_TEST_SALT(j), 0x02020202u * (j + 1));
  }
  if (accepted)
    env.check(refused == 0, when + ": " + std::to_string(refused) + " TEST_SEED or TEST_SALT writes answered with PSLVERR");
  else
    env.check(refused == 2 * CEL_TEST_WORDS,
              when + ": only " + std::to_string(refused) + " of 32 TEST_SEED and TEST_SALT writes refused");
  bool slverr = true;
  uint32_t v = env.read(CEL_REG_TEST_SEED(3), &slverr);
  env.check(v == 0 && !slverr, when + ": TEST_SEED reads as zero, read " + hex32(v));
}

void check_lc_status(Env& env, uint8_t value, const std::string& when) {
  uint32_t status = env.read(CEL_REG_STATUS), seen = env.read(CEL_REG_LC_STATE);
  bool test = value == CEL_LC_TEST;
  env.check(((status & CEL_STATUS_LC_TEST) != 0) == test,
            when + ": STATUS.LC_TEST " + std::to_string((status & CEL_STATUS_LC_TEST) != 0));
  env.check((seen & CEL_LC_STATE_MASK) == value, when + ": LC_STATE reads " + hex32(seen));
}

// ALARM_CAUSE must be exactly `want`, with alarm_o and IRQ_STATUS.ALARM, and clears by RW1C.
void check_cause(Env& env, uint32_t want, bool value_valid, const std::string& when) {
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(cause == want, when + ": ALARM_CAUSE " + hex32(cause) + ", expected " + hex32(want));
  env.check(env.dut()->alarm_o, when + ": alarm_o low");
  uint32_t irq = env.read(CEL_REG_IRQ_STATUS);
  env.check(irq & CEL_IRQ_ALARM, when + ": IRQ_STATUS.ALARM clear");
  env.check(env.dut()->irq_o, when + ": irq_o low with IRQ_ENABLE.ALARM set");
  env.write(CEL_REG_ALARM_CAUSE, want);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  env.run(2);
  cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(env.dut()->alarm_o == (cause != 0), when + ": alarm_o does not follow ALARM_CAUSE " + hex32(cause));
  // the spec leaves open whether LC_INVALID returns while the value stays invalid
  if (value_valid) env.check(cause == 0, when + ": ALARM_CAUSE " + hex32(cause) + " after RW1C of every bit set");
}

void top_lifecycle(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  env.boot();
  env.check(env.load_set(0, ps) == LoadResult::kOk, "load");
  env.ring_setup(16);
  env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_ALARM);
  Key key = key_for(ps, env.seed * 31 + 1);
  SignedMsg small = sign_for(ps, key, 500, 40), big = sign_for(ps, key, 510, 8192), mid = sign_for(ps, key, 520, 600);

  check_lc_status(env, CEL_LC_TEST, "after boot in TEST");
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0 && !env.dut()->alarm_o, "no alarm after boot");
  check_test_seed_writes(env, true, "TEST");

  auto fill = [&](std::vector<unsigned> slots, const std::string& when, uint32_t mask = 0) {
    for (unsigned s : slots) {
      env.import_pk(0, s, key.pk, Status::kOk, "IMPORT_PK " + when);
      mask |= 1u << s;
    }
    ring_and_drain(env);
    uint32_t valid = env.read(CEL_REG_SLOT_VALID);
    env.check(valid == mask, when + ": SLOT_VALID " + hex32(valid) + " before the change, expected " + hex32(mask));
  };
  // erased slots: SLOT_VALID and a VERIFY on each
  auto erased = [&](std::vector<unsigned> slots, const std::string& when) {
    env.wait_until([&] { return env.read(CEL_REG_SLOT_VALID) == 0; }, 5000, when + ": SLOT_VALID to read zero");
    for (unsigned s : slots) env.verify_job(0, s, small.msg, small.sig, Status::kKeyPolicy, when + ": VERIFY on an erased slot");
    ring_and_drain(env);
  };
  // a VERIFY cut by the change, with a job queued behind it on a slot the change erases
  auto during = [&](const SignedMsg& job, unsigned slot, unsigned queued, uint8_t value, bool late, const std::string& when) {
    size_t ar_from = env.mem.ar_log.size();
    unsigned victim = env.verify_job(0, slot, job.msg, job.sig, Status::kFault, when + ": VERIFY cut by the change");
    env.verify_job(0, queued, small.msg, small.sig, Status::kKeyPolicy, when + ": VERIFY queued behind the change");
    env.doorbell();
    env.wait_until([&] { return job_running(env, victim) && env.mem.reads_outstanding(1) > 0; }, 200000,
                   when + ": the VERIFY's data reads");
    if (late) {
      // past the message read, in the round loop
      uint64_t msg = desc_field(env, victim, CEL_DESC_MSG_ADDR, 8);
      uint64_t gap = 0;
      env.wait_until([&] { return fully_read(env, ar_from, msg, job.msg.size(), &gap) && env.mem.reads_outstanding(1) == 0; },
                     100000, when + ": the message read");
      env.run(300);
    }
    env.check(env.pending() == 2, when + ": the VERIFY still runs when the lifecycle changes");
    env.lc_state = value;
    env.drain();
  };

  // TEST to PROD while idle
  fill({0, 1, 2}, "TEST to PROD while idle");
  env.lc_state = CEL_LC_PROD;
  env.run(30);
  check_cause(env, CEL_ALARM_LC_CHANGE, true, "TEST to PROD while idle");
  check_lc_status(env, CEL_LC_PROD, "PROD");
  check_test_seed_writes(env, false, "PROD");
  erased({0, 1, 2}, "TEST to PROD while idle");

  // PROD to an invalid value during a VERIFY
  fill({3, 4}, "PROD to 0x00 during a VERIFY");
  env.mem.cfg.read_latency = 40;
  during(big, 3, 4, 0x00, false, "PROD to 0x00 during a VERIFY");
  env.mem.cfg.read_latency = 20;
  check_cause(env, CEL_ALARM_LC_CHANGE | CEL_ALARM_LC_INVALID, false, "PROD to 0x00 during a VERIFY");
  check_lc_status(env, 0x00, "lifecycle 0x00");
  check_test_seed_writes(env, false, "lifecycle 0x00");
  erased({3}, "PROD to 0x00 during a VERIFY");

  // a held value changes nothing more: a key imported now stays
  env.import_pk(0, 9, key.pk, Status::kOk, "IMPORT_PK under a held invalid value");
  env.verify_job(0, 9, small.msg, small.sig, Status::kOk, "VERIFY under a held invalid value");
  ring_and_drain(env);
  env.run(500);
  env.verify_job(0, 9, small.msg, small.sig, Status::kOk, "VERIFY 500 cycles later");
  ring_and_drain(env);

  // invalid back to TEST while idle
  fill({5}, "0x00 to TEST while idle", 1u << 9);
  env.write(CEL_REG_ALARM_CAUSE, 0xFF);
  env.lc_state = CEL_LC_TEST;
  env.run(30);
  check_cause(env, CEL_ALARM_LC_CHANGE, true, "0x00 to TEST while idle");
  check_lc_status(env, CEL_LC_TEST, "back in TEST");
  check_test_seed_writes(env, true, "back in TEST");
  erased({5, 9}, "0x00 to TEST while idle");

  // TEST to PROD during a VERIFY, in its round loop
  fill({6, 7}, "TEST to PROD during a VERIFY");
  during(mid, 6, 7, CEL_LC_PROD, true, "TEST to PROD during a VERIFY");
  check_cause(env, CEL_ALARM_LC_CHANGE, true, "TEST to PROD during a VERIFY");
  erased({6}, "TEST to PROD during a VERIFY");

  // PROD to another invalid value while idle
  fill({8}, "PROD to 0x5A while idle");
  env.lc_state = 0x5A;
  env.run(30);
  check_cause(env, CEL_ALARM_LC_CHANGE | CEL_ALARM_LC_INVALID, false, "PROD to 0x5A while idle");
  check_lc_status(env, 0x5A, "lifecycle 0x5A");
  erased({8}, "PROD to 0x5A while idle");

  // TEST to an invalid value during a VERIFY
  env.write(CEL_REG_ALARM_CAUSE, 0xFF);
  env.lc_state = CEL_LC_TEST;
  env.run(30);
  env.write(CEL_REG_ALARM_CAUSE, 0xFF);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  fill({10, 11}, "TEST to 0xFF during a VERIFY");
  env.mem.cfg.read_latency = 40;
  during(big, 10, 11, 0xFF, false, "TEST to 0xFF during a VERIFY");
  env.mem.cfg.read_latency = 20;
  check_cause(env, CEL_ALARM_LC_CHANGE | CEL_ALARM_LC_INVALID, false, "TEST to 0xFF during a VERIFY");
  erased({10}, "TEST to 0xFF during a VERIFY");

  // the ring keeps running
  env.import_pk(0, 12, key.pk, Status::kOk, "IMPORT_PK after the last change");
  env.verify_job(0, 12, mid.msg, mid.sig, Status::kOk, "VERIFY after the last change");
  ring_and_drain(env);
}

Register r_lifecycle("top_lifecycle", top_lifecycle);

// PARAMETER-SET LOADS

void stage_raw(Env& env, const ParamSet& ps, unsigned lambda_code) {
  bool bad = false;
  bad |= env.write(CEL_REG_PS_MODE, CEL_PS_MODE(static_cast<unsigned>(ps.variant), static_cast<unsigned>(ps.tree), lambda_code));
  bad |= env.write(CEL_REG_PS_P, ps.p);
  bad |= env.write(CEL_REG_PS_Z, ps.z);
  bad |= env.write(CEL_REG_PS_G, ps.g);
  bad |= env.write(CEL_REG_PS_N, ps.n);
  bad |= env.write(CEL_REG_PS_K, ps.k);
  bad |= env.write(CEL_REG_PS_M, ps.m);
  bad |= env.write(CEL_REG_PS_T, ps.t);
  bad |= env.write(CEL_REG_PS_W, ps.w);
  bad |= env.write(CEL_REG_PS_BUDGET_V, ps.budget.v);
  bad |= env.write(CEL_REG_PS_BUDGET_W, ps.budget.w);
  bad |= env.write(CEL_REG_PS_BUDGET_E, ps.budget.e);
  bad |= env.write(CEL_REG_PS_BUDGET_EROUND, ps.budget.eround);
  bad |= env.write(CEL_REG_PS_BUDGET_UROUND, ps.budget.uround);
  bad |= env.write(CEL_REG_PS_BUDGET_C1, ps.budget.c1);
  bad |= env.write(CEL_REG_PS_BUDGET_C2, ps.budget.c2);
  env.check(!bad, "PS_* staging write answered with PSLVERR");
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_LOAD_DONE);
}

unsigned lambda_code(unsigned lambda) {
  return lambda == 128 ? CEL_LAMBDA_128 : lambda == 192 ? CEL_LAMBDA_192 : lambda == 256 ? CEL_LAMBDA_256 : 3;
}

uint32_t pow_mod(uint32_t base, uint32_t exp, uint32_t mod) {
  uint64_t r = 1 % mod, b = base % mod;
  for (; exp; exp >>= 1, b = b * b % mod)
    if (exp & 1) r = r * b % mod;
  return static_cast<uint32_t>(r);
}

// smallest g of multiplicative order exactly `order` modulo p, 0 when there is none
uint32_t element_of_order(uint32_t p, uint32_t order) {
  for (uint32_t g = 2; g < p; ++g) {
    if (pow_mod(g, order, p) != 1) continue;
    bool exact = true;
    for (uint32_t x = 1; x < order && exact; ++x) exact = pow_mod(g, x, p) != 1;
    if (exact) return g;
  }
  return 0;
}

bool is_prime(unsigned v) {
  if (v < 2) return false;
  for (unsigned d = 2; d * d <= v; ++d)
    if (v % d == 0) return false;
  return true;
}

// A load whose outcome and, when OK, sizes come from the model; returns the engine's result.
// With `busy` the set is in use by the running job, so SET_BUSY is expected whatever the fields.
LoadResult load_checked(Env& env, unsigned set, const ParamSet& ps, const std::string& what, unsigned code = 0xFF,
                        bool busy = false) {
  ParamSet model_ps = ps;
  if (code == 0xFF) code = lambda_code(ps.lambda);
  if (code == 3) model_ps.lambda = 0;
  LoadResult want = busy ? LoadResult::kSetBusy : cel::check_load(model_ps);
  unsigned gen = set_generation(env, set);
  unsigned loaded = loaded_sets(env);
  stage_raw(env, ps, code);
  env.check(!env.write(CEL_REG_PS_LOAD, set), what + ": PS_LOAD answered with PSLVERR");
  LoadResult got = env.finish_load(set, want == LoadResult::kOk ? &ps : nullptr);
  env.check(got == want, what + ": load result " + load_name(got) + ", model " + load_name(want));
  unsigned gen_now = set_generation(env, set), loaded_now = loaded_sets(env);
  unsigned bit = 1u << set;
  if (want == LoadResult::kRange || want == LoadResult::kSetBusy) {
    env.check(gen_now == gen, what + ": " + load_name(want) + " changed the generation from " + std::to_string(gen) + " to " + std::to_string(gen_now));
    env.check(loaded_now == loaded, what + ": " + load_name(want) + " changed the loaded sets from " + hex32(loaded) + " to " + hex32(loaded_now));
  } else {
    env.check(gen_now == ((gen + 1) & 0xFF),
              what + ": generation " + std::to_string(gen_now) + " after a load from " + std::to_string(gen));
    unsigned want_loaded = want == LoadResult::kOk ? loaded | bit : loaded & ~bit;
    env.check(loaded_now == want_loaded, what + ": loaded sets " + hex32(loaded_now) + ", expected " + hex32(want_loaded));
  }
  return got;
}

ParamSet with(const ParamSet& base, const std::string& name, std::function<void(ParamSet&)> change) {
  ParamSet ps = base;
  ps.name = base.name + " " + name;
  change(ps);
  return ps;
}

void top_desc_load(Env& env) {
  const ParamSet& tiny_r = cel::test_set("tiny-r-t128");
  const ParamSet& tiny_g = cel::test_set("tiny-g-f128");
  env.boot();
  env.check(loaded_sets(env) == 0, "no set loaded after reset");
  env.ring_setup(16);

  // every test set and the range boundaries load with the model's sizes
  for (const ParamSet& ps : cel::test_sets()) load_checked(env, 3, ps, ps.name);
  std::vector<ParamSet> legal = {
      cel::make_set("t2-truncated", Variant::kRsdp, TreeShape::kTruncated, 128, 127, 7, 2, 16, 8, 0, 2, 1),
      cel::make_set("t4-fast", Variant::kRsdpG, TreeShape::kFast, 192, 509, 127, 16, 16, 8, 6, 4, 3),
      cel::make_set("n2-k1", Variant::kRsdp, TreeShape::kTruncated, 256, 127, 7, 2, 2, 1, 0, 8, 7),
      cel::make_set("n256-k255-m255", Variant::kRsdpG, TreeShape::kTruncated, 128, 1019, 509, 4, 256, 255, 255, 33, 1),
      cel::make_set("p7-z3", Variant::kRsdp, TreeShape::kFast, 128, 7, 3, 2, 9, 3, 0, 1024, 1023),
      cel::make_set("p1021-z17", Variant::kRsdpG, TreeShape::kTruncated, 192, 1021, 17, element_of_order(1021, 17), 100,
                    50, 1, 1000, 999),
  };
  legal.push_back(with(legal[0], "budgets 65535", [](ParamSet& p) { p.budget.v = p.budget.c2 = 65535; }));
  // a composite z passes, since the engine checks only the order of g
  legal.push_back(cel::make_set("z9-order9", Variant::kRsdp, TreeShape::kTruncated, 128, 127, 9,
                                element_of_order(127, 9), 16, 8, 0, 16, 10));
  for (unsigned j = 0; j < 12; ++j) {
    std::vector<std::pair<unsigned, unsigned>> pairs;
    for (unsigned p = 5; p <= 1021; ++p)
      if (is_prime(p))
        for (unsigned z = 3; z < p; ++z)
          if (is_prime(z) && (p - 1) % z == 0) pairs.push_back({p, z});
    auto [p, z] = pairs[env.rng() % pairs.size()];
    Variant variant = env.rng() % 2 ? Variant::kRsdpG : Variant::kRsdp;
    TreeShape tree = env.rng() % 2 ? TreeShape::kFast : TreeShape::kTruncated;
    unsigned lambda = 128 + 64 * (env.rng() % 3);
    unsigned n = 2 + env.rng() % 255, k = 1 + env.rng() % (n - 1), m = 1 + env.rng() % (n - 1);
    unsigned t_min = tree == TreeShape::kFast ? 4 : 2;
    unsigned t = t_min + env.rng() % (1025 - t_min), w = 1 + env.rng() % (t - 1);
    legal.push_back(cel::make_set("random " + std::to_string(j), variant, tree, lambda, p, z, element_of_order(p, z), n, k,
                                  m, t, w));
  }
  for (const ParamSet& ps : legal) {
    std::printf("%s: p %u z %u g %u n %u k %u m %u t %u w %u\n", ps.name.c_str(), ps.p, ps.z, ps.g, ps.n, ps.k, ps.m,
                ps.t, ps.w);
    env.check(cel::check_load(ps) == LoadResult::kOk, ps.name + ": the model accepts a legal descriptor");
    load_checked(env, 3, ps, ps.name);
  }

  // sets 0 and 1 in use, with keys
  load_checked(env, 0, tiny_r, "set 0");
  load_checked(env, 1, tiny_g, "set 1");
  Key key_r = key_for(tiny_r, 71), key_g = key_for(tiny_g, 72);
  SignedMsg sig_r = sign_for(tiny_r, key_r, 7100, 90), sig_g = sign_for(tiny_g, key_g, 7200, 90);
  env.import_pk(0, 0, key_r.pk, Status::kOk, "IMPORT_PK set 0");
  env.import_pk(1, 1, key_g.pk, Status::kOk, "IMPORT_PK set 1");
  ring_and_drain(env);
  env.write(CEL_REG_PS_SEL, 0);
  uint32_t sig_bytes0 = env.read(CEL_REG_PS_SIG_BYTES), pk_bytes0 = env.read(CEL_REG_PS_PK_BYTES);

  // RANGE for every field, low and high, into the loaded sets
  std::vector<std::pair<ParamSet, unsigned>> range;  // descriptor, lambda code
  auto r = [&](const std::string& name, std::function<void(ParamSet&)> change) { range.push_back({with(tiny_r, name, change), 0xFF}); };
  auto g = [&](const std::string& name, std::function<void(ParamSet&)> change) { range.push_back({with(tiny_g, name, change), 0xFF}); };
  range.push_back({with(tiny_r, "lambda code 3", [](ParamSet&) {}), 3});
  r("p 2", [](ParamSet& p) { p.p = 2; });
  r("p 1022", [](ParamSet& p) { p.p = 1022; });
  r("p 1023", [](ParamSet& p) { p.p = 1023; });
  r("z 2", [](ParamSet& p) { p.z = 2; });
  r("z 0", [](ParamSet& p) { p.z = 0; });
  r("z equal to p", [](ParamSet& p) { p.z = p.p; });
  r("z not dividing p - 1", [](ParamSet& p) { p.z = 5; });
  r("g 0", [](ParamSet& p) { p.g = 0; });
  r("g 1", [](ParamSet& p) { p.g = 1; });
  r("g equal to p", [](ParamSet& p) { p.g = p.p; });
  r("n 1", [](ParamSet& p) { p.n = 1; });
  r("n 257", [](ParamSet& p) { p.n = 257; });
  r("n 511", [](ParamSet& p) { p.n = 511; });
  r("k 0", [](ParamSet& p) { p.k = 0; });
  r("k equal to n", [](ParamSet& p) { p.k = p.n; });
  r("t 1", [](ParamSet& p) { p.t = 1; p.w = 0; });
  r("t 1025", [](ParamSet& p) { p.t = 1025; });
  r("t 2047", [](ParamSet& p) { p.t = 2047; });
  r("w 0", [](ParamSet& p) { p.w = 0; });
  r("w equal to t", [](ParamSet& p) { p.w = p.t; });
  r("budget V 0", [](ParamSet& p) { p.budget.v = 0; });
  r("budget E 0", [](ParamSet& p) { p.budget.e = 0; });
  r("budget EROUND 0", [](ParamSet& p) { p.budget.eround = 0; });
  r("budget UROUND 0", [](ParamSet& p) { p.budget.uround = 0; });
  r("budget C1 0", [](ParamSet& p) { p.budget.c1 = 0; });
  r("budget C2 0", [](ParamSet& p) { p.budget.c2 = 0; });
  g("m 0", [](ParamSet& p) { p.m = 0; });
  g("m equal to n", [](ParamSet& p) { p.m = p.n; });
  g("budget W 0", [](ParamSet& p) { p.budget.w = 0; });
  g("fast tree t 3", [](ParamSet& p) { p.t = 3; p.w = 2; });
  for (const auto& [ps, code] : range) {
    unsigned set = ps.variant == Variant::kRsdpG ? 1 : 0;
    ParamSet model_ps = ps;
    if (code == 3) model_ps.lambda = 0;
    env.check(cel::check_load(model_ps) == LoadResult::kRange, ps.name + ": the model reports RANGE");
    load_checked(env, set, ps, ps.name, code);
  }
  env.write(CEL_REG_PS_SEL, 0);
  env.check(env.read(CEL_REG_PS_SIG_BYTES) == sig_bytes0 && env.read(CEL_REG_PS_PK_BYTES) == pk_bytes0,
            "set 0 sizes kept through the RANGE loads");
  env.verify_job(0, 0, sig_r.msg, sig_r.sig, Status::kOk, "VERIFY on set 0 after its RANGE loads");
  env.verify_job(1, 1, sig_g.msg, sig_g.sig, Status::kOk, "VERIFY on set 1 after its RANGE loads");
  ring_and_drain(env);

  // ORDER: wrong g, and a composite z with g of a smaller order
  load_checked(env, 2, tiny_r, "set 2");
  env.import_pk(2, 2, key_r.pk, Status::kOk, "IMPORT_PK set 2");
  ring_and_drain(env);
  ParamSet wrong_g = with(tiny_r, "g 3", [](ParamSet& p) { p.g = 3; });
  ParamSet wrong_g_g = with(tiny_g, "g 2", [](ParamSet& p) { p.g = 2; });
  ParamSet order3 = cel::make_set("z9-order3", Variant::kRsdp, TreeShape::kTruncated, 128, 127, 9, element_of_order(127, 3),
                                  16, 8, 0, 16, 10);
  for (const ParamSet* ps : {&wrong_g, &wrong_g_g, &order3}) {
    env.check(cel::check_load(*ps) == LoadResult::kOrder, ps->name + ": the model reports ORDER");
    load_checked(env, 2, *ps, ps->name);
    env.verify_job(2, 2, sig_r.msg, sig_r.sig, Status::kBadJob, "VERIFY naming a set left unloaded by ORDER");
    ring_and_drain(env);
  }
  load_checked(env, 2, tiny_r, "set 2 reloaded after ORDER");
  env.verify_job(2, 2, sig_r.msg, sig_r.sig, Status::kKeyPolicy, "VERIFY with a key of the generation before ORDER");
  ring_and_drain(env);

  // SET_BUSY while a job of the set runs, OK for another set meanwhile
  SignedMsg long_msg = sign_for(tiny_r, key_r, 7300, 12000);
  env.mem.cfg.read_latency = 60;
  unsigned long_job = env.verify_job(0, 0, long_msg.msg, long_msg.sig, Status::kOk, "long VERIFY on set 0");
  env.doorbell();
  env.wait_until([&] { return job_running(env, long_job); }, 200000, "the long VERIFY to run");
  load_checked(env, 0, tiny_r, "reload of the running set", 0xFF, true);
  load_checked(env, 3, tiny_g, "load of another set while set 0 runs");
  env.check(job_running(env, long_job), "the long VERIFY ran through both loads");
  env.drain();
  env.mem.cfg.read_latency = 20;
  load_checked(env, 0, tiny_r, "reload of set 0 once idle");

  // PS_LOAD while a load runs is refused and ignored
  const ParamSet& large = cel::test_set("large-r");
  stage_raw(env, large, lambda_code(large.lambda));
  unsigned gen3 = set_generation(env, 3), gen2 = set_generation(env, 2);
  env.check(!env.write(CEL_REG_PS_LOAD, 2), "PS_LOAD of large-r answered with PSLVERR");
  uint32_t ps_status = env.read(CEL_REG_PS_STATUS), status = env.read(CEL_REG_STATUS);
  if (!(ps_status & CEL_PS_STATUS_BUSY)) {
    env.error("PS_STATUS.BUSY already clear two accesses after PS_LOAD of large-r, so a load while busy was not tried");
  } else {
    env.check(status & CEL_STATUS_LOAD_BUSY, "STATUS.LOAD_BUSY set while PS_STATUS.BUSY is");
    env.check(env.write(CEL_REG_PS_LOAD, 3), "PS_LOAD while a load runs answered without PSLVERR");
  }
  env.check(env.finish_load(2, &large) == LoadResult::kOk, "large-r load");
  env.check(set_generation(env, 2) == ((gen2 + 1) & 0xFF), "set 2 generation after the large-r load");
  env.check(set_generation(env, 3) == gen3, "the refused PS_LOAD left set 3's generation");
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_LOAD_BUSY), "STATUS.LOAD_BUSY clear after the load");

  // generation count wraps modulo 256
  stage_raw(env, tiny_r, lambda_code(tiny_r.lambda));
  unsigned start = set_generation(env, 3);
  for (unsigned j = 1; j <= 256; ++j) {
    env.write(CEL_REG_PS_LOAD, 3);
    LoadResult got = env.finish_load(3, nullptr);
    unsigned gen = set_generation(env, 3);
    if (got != LoadResult::kOk || gen != ((start + j) & 0xFF)) {
      env.error("load " + std::to_string(j) + " of 256: result " + load_name(got) + ", generation " + std::to_string(gen) +
                ", expected " + std::to_string((start + j) & 0xFF));
      break;
    }
  }
  env.check(set_generation(env, 3) == start, "generation back at its start after 256 loads");
  env.import_pk(3, 3, key_r.pk, Status::kOk, "IMPORT_PK after 256 loads");
  env.verify_job(3, 3, sig_r.msg, sig_r.sig, Status::kOk, "VERIFY after 256 loads");
  env.verify_job(0, 0, sig_r.msg, sig_r.sig, Status::kKeyPolicy, "VERIFY on set 0 with a key older than its reload");
  ring_and_drain(env);
}

Register r_desc_load("top_desc_load", top_desc_load);

// INTERRUPTS

struct IrqWatch {
  Env& env;
  uint64_t last_write = 0;
  uint32_t enable = 0;
  bool previous = false;
  unsigned falls = 0;

  explicit IrqWatch(Env& e) : env(e) {
    env.hooks.push_back([this] {
      bool irq = env.dut()->irq_o;
      if (previous && !irq && env.cycle > last_write + 4)
        env.error("irq_o fell with no write to IRQ_STATUS or IRQ_ENABLE since cycle " + std::to_string(last_write));
      if (irq && !enable && env.cycle > last_write + 4) env.error("irq_o high with IRQ_ENABLE zero");
      falls += previous && !irq;
      previous = irq;
    });
  }
  void write(uint32_t addr, uint32_t value) {
    last_write = env.cycle + 4;
    env.write(addr, value);
    if (addr == CEL_REG_IRQ_ENABLE) enable = value & 0xF;
    last_write = env.cycle;
  }
  // irq_o against the two registers while nothing else moves
  void level(const std::string& when) {
    uint32_t status = env.read(CEL_REG_IRQ_STATUS);
    uint32_t en = env.read(CEL_REG_IRQ_ENABLE);
    env.check(env.dut()->irq_o == ((status & en) != 0),
              when + ": irq_o " + std::to_string(env.dut()->irq_o) + " with IRQ_STATUS " + hex32(status) +
                  " and IRQ_ENABLE " + hex32(en));
  }
};

bool cpl_set(Env& env) { return env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_CPL; }

// one job that completes fast, then the completion's register update
void one_cheap_job(Env& env, const std::string& what) {
  env.post(plain_job(env, 0x3F, 0, 0), expect_status(Status::kBadJob, what));
  unsigned want = env.posted() & CEL_RING_IDX_MASK;
  env.doorbell();
  env.wait_until([&] { return env.pending() == 0; }, 20000, what + ": completion");
  env.wait_until([&] { return env.cpl_prod() == want; }, 400, what + ": CPL_PROD");
  env.consume(1);
}

void top_irq(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  env.boot();
  IrqWatch watch(env);
  env.ring_setup(16);

  // reserved bits
  watch.write(CEL_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  env.check(env.read(CEL_REG_IRQ_ENABLE) == 0xF, "IRQ_ENABLE reserved bits read zero");
  watch.write(CEL_REG_IRQ_ENABLE, 0);
  env.write(CEL_REG_COAL_COUNT, 0xFFFFFFFFu);
  env.check(env.read(CEL_REG_COAL_COUNT) == CEL_COAL_COUNT_MASK, "COAL_COUNT holds 8 bits");
  env.write(CEL_REG_COAL_TIMER, 0xFFFFFFFFu);
  env.check(env.read(CEL_REG_COAL_TIMER) == CEL_COAL_TIMER_MASK, "COAL_TIMER holds 16 bits");
  env.write(CEL_REG_COAL_TIMER, 0);

  // LOAD_DONE and RW1C
  env.stage_set(ps);
  env.write(CEL_REG_PS_LOAD, 0);
  env.wait_until([&] { return !(env.read(CEL_REG_PS_STATUS) & CEL_PS_STATUS_BUSY); }, 100000, "the load");
  env.run(4);
  env.check(env.read(CEL_REG_IRQ_STATUS) == CEL_IRQ_LOAD_DONE, "IRQ_STATUS is LOAD_DONE alone after a load");
  env.check(!env.dut()->irq_o, "irq_o low while IRQ_ENABLE is zero");
  watch.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_LOAD_DONE);
  env.run(2);
  env.check(env.dut()->irq_o, "irq_o high once LOAD_DONE is enabled");
  watch.write(CEL_REG_IRQ_STATUS, 0);
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL | CEL_IRQ_RING_ERROR | CEL_IRQ_ALARM | 0xFFFFFFF0u);
  env.check(env.read(CEL_REG_IRQ_STATUS) == CEL_IRQ_LOAD_DONE, "writes of 0 and of other bits leave LOAD_DONE alone");
  watch.level("LOAD_DONE pending");
  watch.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_CPL);
  env.run(2);
  env.check(!env.dut()->irq_o, "irq_o low once LOAD_DONE is masked");
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_LOAD_DONE);
  env.check(env.read(CEL_REG_IRQ_STATUS) == 0, "LOAD_DONE cleared by writing 1");

  // COAL_COUNT 0 and 1 signal every completion
  for (unsigned count : {0u, 1u}) {
    env.write(CEL_REG_COAL_COUNT, count);
    for (unsigned j = 0; j < 3; ++j) {
      std::string what = "COAL_COUNT " + std::to_string(count) + " completion " + std::to_string(j + 1);
      one_cheap_job(env, what);
      env.run(10);
      env.check(cpl_set(env), what + ": IRQ_STATUS.CPL clear");
      watch.level(what);
      watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);
      env.run(2);
      env.check(!env.dut()->irq_o, what + ": irq_o high after the clear");
    }
  }

  // COAL_COUNT 3, one completion at a time
  env.write(CEL_REG_COAL_COUNT, 3);
  for (unsigned j = 1; j <= 7; ++j) {
    std::string what = "COAL_COUNT 3 completion " + std::to_string(j);
    one_cheap_job(env, what);
    env.run(10);
    bool set = cpl_set(env);
    env.check(set == (j % 3 == 0), what + ": IRQ_STATUS.CPL " + std::to_string(set));
    watch.level(what);
    if (set) watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);
  }
  // the seventh completion is counted: two more set CPL
  one_cheap_job(env, "COAL_COUNT 3 completion 8");
  env.run(10);
  env.check(!cpl_set(env), "COAL_COUNT 3 completion 8: IRQ_STATUS.CPL set early");
  one_cheap_job(env, "COAL_COUNT 3 completion 9");
  env.run(10);
  env.check(cpl_set(env), "COAL_COUNT 3 completion 9: IRQ_STATUS.CPL clear");
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);

  // a burst of six with COAL_COUNT 4: one set after the fourth
  env.write(CEL_REG_COAL_COUNT, 4);
  for (unsigned j = 0; j < 6; ++j) env.post(plain_job(env, 0x3F, 0, 0), expect_status(Status::kBadJob, "burst job"));
  size_t first = env.completions.size();
  uint64_t set_at = 0;
  env.hooks.push_back([&] {
    if (!set_at && env.dut()->irq_o) set_at = env.cycle;
  });
  ring_and_drain(env);
  env.run(10);
  env.check(set_at && env.completions.size() == first + 6, "CPL raised in a burst of six with COAL_COUNT 4");
  if (set_at)
    env.check(set_at > env.completions[first + 3].aw_cycle && set_at < env.completions[first + 5].aw_cycle + 100,
              "CPL raised at cycle " + std::to_string(set_at) + ", after the fourth completion's write at " +
                  std::to_string(env.completions[first + 3].aw_cycle));
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);
  env.hooks.pop_back();
  // two completions left uncounted: two more set CPL
  one_cheap_job(env, "COAL_COUNT 4 completion 7");
  env.run(10);
  env.check(!cpl_set(env), "COAL_COUNT 4 completion 7: IRQ_STATUS.CPL set early");
  one_cheap_job(env, "COAL_COUNT 4 completion 8");
  env.run(10);
  env.check(cpl_set(env), "COAL_COUNT 4 completion 8: IRQ_STATUS.CPL clear");
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);

  // COAL_TIMER
  const unsigned timer = 400;
  env.write(CEL_REG_COAL_COUNT, 16);
  env.write(CEL_REG_COAL_TIMER, timer);
  auto timed = [&](const std::string& what, std::function<void()> more) {
    size_t index = env.completions.size();
    one_cheap_job(env, what);
    uint64_t written = env.completions[index].aw_cycle;
    more();
    uint64_t seen = 0;
    env.wait_until(
        [&] {
          if (cpl_set(env)) seen = env.cycle;
          return seen != 0;
        },
        3000, what + ": IRQ_STATUS.CPL by the timer");
    std::printf("%s: CPL seen %" PRIu64 " cycles after the completion's AW\n", what.c_str(), seen - written);
    env.check(seen + 4 >= written + timer && seen <= written + timer + 64,
              what + ": CPL after " + std::to_string(seen - written) + " cycles, timer " + std::to_string(timer));
    watch.level(what);
    watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);
  };
  timed("timer, one completion", [] {});
  timed("timer, a second completion 150 cycles later", [&] {
    env.run(150);
    one_cheap_job(env, "second completion under the timer");
  });
  // the timer does not restart from a completion it has signalled
  env.run(2 * timer);
  env.check(!cpl_set(env), "no CPL without a new completion");
  env.write(CEL_REG_COAL_TIMER, 0);
  for (unsigned j = 1; j <= 16; ++j) {
    one_cheap_job(env, "COAL_TIMER 0 completion " + std::to_string(j));
    if (j == 3) {
      env.run(3 * timer);
      env.check(!cpl_set(env), "COAL_TIMER 0 disables the timer");
    }
    if (j == 15) {
      env.run(10);
      env.check(!cpl_set(env), "COAL_COUNT 16: CPL set after 15 completions");
    }
  }
  env.run(10);
  env.check(cpl_set(env), "COAL_COUNT 16 reached with the timer off");
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);

  // RING_ERROR
  watch.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_RING_ERROR);
  unsigned index = env.posted();
  uint64_t cpl = env.cpl_base() + 16ull * (index % env.ring_size());
  env.mem.errors.push_back({false, cpl, cpl + 16, 2, 1});
  env.post(plain_job(env, 0x3F, 0, 0), expect_status(Status::kBadJob, "job whose completion write fails"));
  env.doorbell();
  env.wait_until([&] { return env.pending() == 0; }, 20000, "the failing completion write");
  env.wait_until([&] { return (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR) != 0; }, 2000, "IRQ_STATUS.RING_ERROR");
  env.run(2);
  env.check(env.dut()->irq_o, "irq_o high for RING_ERROR");
  watch.level("RING_ERROR");
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_RING_ERROR);
  env.run(2);
  env.check(!(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR) && !env.dut()->irq_o, "RING_ERROR cleared by writing 1");
  env.ring_setup(16);
  one_cheap_job(env, "job after RING_RESET");

  // ALARM
  watch.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_ALARM | CEL_IRQ_CPL);
  watch.write(CEL_REG_IRQ_STATUS, 0xF);
  env.lc_state = CEL_LC_PROD;
  env.run(30);
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_ALARM, "IRQ_STATUS.ALARM after a lifecycle change");
  watch.level("ALARM");
  env.write(CEL_REG_ALARM_CAUSE, 0xFF);
  watch.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  env.run(2);
  env.check(!(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_ALARM) && !env.dut()->irq_o, "ALARM cleared by writing 1");
  env.run(100);
  watch.level("after every clear");
}

Register r_irq("top_irq", top_irq);

// RESET AT POINTS OF A VERIFY

void top_reset_each(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  env.boot();
  uint32_t coal_count = env.read(CEL_REG_COAL_COUNT);
  Key key = key_for(ps, env.seed * 17 + 3);
  SignedMsg job = sign_for(ps, key, 1700, 2048);

  auto setup = [&] {
    wait_ready(env);
    env.check(env.load_set(0, ps) == LoadResult::kOk, "load");
    env.ring_setup(16);
    env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK");
    ring_and_drain(env);
  };
  setup();

  // reference run, to place the round loop
  env.mem.cfg.read_latency = 40;
  size_t ar_from = env.mem.ar_log.size();
  Job ref = plain_job(env, CEL_OP_VERIFY, 0, 0);
  ref.msg_addr = env.place(job.msg);
  ref.msg_len = static_cast<uint32_t>(job.msg.size());
  ref.sig_addr = env.place(job.sig);
  ref.sig_len = static_cast<uint32_t>(job.sig.size());
  env.post(ref, expect_status(Status::kOk, "reference VERIFY"));
  uint64_t rung = env.cycle;
  ring_and_drain(env);
  uint64_t msg_done = 0;
  for (size_t j = ar_from; j < env.mem.ar_log.size(); ++j) {
    const ReadBurst& rb = env.mem.ar_log[j];
    if (rb.id == 1 && rb.addr < ref.msg_addr + ref.msg_len && rb.addr + 8ull * (rb.len + 1) > ref.msg_addr)
      msg_done = std::max(msg_done, rb.ar_cycle + env.mem.cfg.read_latency + rb.len + 1);
  }
  uint64_t cpl_aw = env.completions.back().aw_cycle;
  env.check(msg_done > rung && cpl_aw > msg_done + 200, "reference VERIFY: message read before the round loop");
  uint64_t round_at = msg_done + (cpl_aw - msg_done) / 2 - rung;
  std::printf("reference VERIFY: rung at %" PRIu64 ", message read by +%" PRIu64 ", completion AW at +%" PRIu64
              ", reset in the round loop at +%" PRIu64 "\n",
              rung, msg_done - rung, cpl_aw - rung, round_at);

  // inputs asserted during reset: an APB write, a TRNG word and AXI responses, none of which may be taken
  env.hooks.push_back([&] {
    if (!env.in_reset()) return;
    Vcel_top_tb* dut = env.dut();
    dut->psel_i = 1;
    dut->penable_i = 1;
    dut->pwrite_i = 1;
    dut->paddr_i = CEL_REG_COAL_COUNT;
    dut->pwdata_i = (~coal_count) & CEL_COAL_COUNT_MASK;
    dut->pstrb_i = 0xF;
    dut->entropy_valid_i = 1;
    dut->m_axi_rvalid_i = 1;
    dut->m_axi_rid_i = 1;
    dut->m_axi_rlast_i = 1;
    dut->m_axi_bvalid_i = 1;
    dut->m_axi_bid_i = 0;
  });

  struct Point {
    const char* name;
    unsigned reset_cycles;
    std::function<void(uint64_t)> reach;  // from the doorbell cycle to the reset point
    std::function<void()> first_access;
  };
  std::vector<Point> points = {
      {"descriptor fetch", 1,
       [&](uint64_t) {
         size_t from = env.mem.ar_log.size();
         env.wait_until(
             [&] {
               for (size_t j = from; j < env.mem.ar_log.size(); ++j)
                 if (env.mem.ar_log[j].id == 0) return true;
               return false;
             },
             20000, "the descriptor AR");
         env.run(3);
       },
       [&] {
         bool slverr = true;
         uint32_t id = env.read(CEL_REG_ID, &slverr);
         env.check(id == CEL_ID_VALUE && !slverr, "ID read in the first cycle after reset: " + hex32(id));
       }},
      {"message read", 2,
       [&](uint64_t) {
         env.wait_until([&] { return env.mem.reads_outstanding(1) >= 2; }, 50000, "two message reads outstanding");
         env.run(45);
       },
       [&] {
         env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_CPL | CEL_IRQ_ALARM);
         uint32_t v = env.read(CEL_REG_IRQ_ENABLE);
         env.check(v == (CEL_IRQ_CPL | CEL_IRQ_ALARM), "IRQ_ENABLE written in the first cycle after reset reads " + hex32(v));
         env.write(CEL_REG_IRQ_ENABLE, 0);
       }},
      {"round loop", 5,
       [&](uint64_t doorbell) {
         env.wait_until([&] { return env.cycle >= doorbell + round_at; }, round_at + 10, "the round loop");
         env.check(env.pending() == 1, "in the round loop: job still running");
       },
       [&] {
         uint32_t status = env.read(CEL_REG_STATUS);
         env.check(!(status & CEL_STATUS_READY), "STATUS read in the first cycle after reset shows READY: " + hex32(status));
       }},
      {"completion write address", 3,
       [&](uint64_t) {
         env.mem.cfg.aw_ready_pct = 0;
         env.wait_until([&] { return env.dut()->m_axi_awvalid_o && env.dut()->m_axi_awid_o == 0; }, 100000,
                        "the completion AW");
         env.run(2);
       },
       [&] {
         env.write(CEL_REG_COAL_TIMER, 0x1234);
         uint32_t v = env.read(CEL_REG_COAL_TIMER);
         env.check(v == 0x1234, "COAL_TIMER written in the first cycle after reset reads " + hex32(v));
         env.write(CEL_REG_COAL_TIMER, 0);
       }},
      {"completion write data", 8,
       [&](uint64_t) {
         env.mem.cfg.w_ready_pct = 0;
         env.wait_until([&] { return env.mem.writes_unanswered(0) > 0; }, 100000, "the completion AW handshake");
         env.run(2);
       },
       [&] {
         bool slverr = true;
         uint32_t cons = env.read(CEL_REG_RING_CONS, &slverr);
         env.check(cons == 0 && !slverr, "RING_CONS read in the first cycle after reset: " + hex32(cons));
       }},
  };

  for (const Point& point : points) {
    std::string where = point.name;
    env.mem.cfg = AxiConfig{};
    env.mem.cfg.read_latency = 40;
    env.verify_job(0, 0, job.msg, job.sig, Status::kOk, "VERIFY cut by reset in the " + where);
    uint64_t doorbell = env.cycle;
    env.doorbell();
    point.reach(doorbell);
    env.check(env.pending() == 1, where + ": the VERIFY completed before the reset point");
    std::printf("[%" PRIu64 "] reset for %u cycles in the %s\n", env.cycle, point.reset_cycles, point.name);
    size_t writes = env.mem.write_log.size(), reads = env.mem.ar_log.size();
    env.reset(point.reset_cycles);
    env.mem.cfg = AxiConfig{};
    point.first_access();
    uint32_t status = env.read(CEL_REG_STATUS), irq = env.read(CEL_REG_IRQ_STATUS);
    env.check(!(status & (CEL_STATUS_RING_STOPPED | CEL_STATUS_JOB_ACTIVE)) && irq == 0,
              where + ": STATUS " + hex32(status) + " and IRQ_STATUS " + hex32(irq) + " right after reset");
    uint32_t count = env.read(CEL_REG_COAL_COUNT);
    env.check(count == coal_count, where + ": COAL_COUNT " + hex32(count) + " after an APB write held during reset");
    env.check(env.read(CEL_REG_SLOT_VALID) == 0 && loaded_sets(env) == 0, where + ": slots and sets empty after reset");
    env.check(env.read(CEL_REG_RING_CONS) == 0 && env.cpl_prod() == 0, where + ": ring indices cleared by reset");
    wait_ready(env);
    env.check(env.mem.write_log.size() == writes && env.mem.ar_log.size() == reads,
              where + ": AXI traffic between the reset and the new ring");
    setup();
    env.check(env.mem.ar_log.size() > reads && env.mem.ar_log[reads].id == 0 && env.mem.ar_log[reads].addr == env.ring_base(),
              where + ": first read after reset is descriptor 0");
    env.verify_job(0, 0, job.msg, job.sig, Status::kOk, "VERIFY after the reset in the " + where);
    ring_and_drain(env);
  }
}

Register r_reset_each("top_reset_each", top_reset_each);

// REGISTER FILE AND COUNTERS

void top_regs(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  env.boot();

  // identification and the shipped build
  bool slverr = true;
  env.check(env.read(CEL_REG_ID | 1u, &slverr) == CEL_ID_VALUE && !slverr, "ID at an address with bits 1:0 set");
  uint32_t hw = env.read(CEL_REG_HWCFG);
  uint32_t want_hw = 8u << CEL_HWCFG_LANES_SHIFT | 2u << CEL_HWCFG_KECCAK_ROUNDS_SHIFT | 16u << CEL_HWCFG_KEY_SLOTS_SHIFT |
                     4u << CEL_HWCFG_DESC_PREFETCH_SHIFT | 4u << CEL_HWCFG_PARAM_SETS_SHIFT |
                     env.paths() << CEL_HWCFG_PATHS_SHIFT;
  env.check(env.paths() == 1 || env.paths() == 2, "build PATHS " + std::to_string(env.paths()));
  env.check(hw == want_hw, "HWCFG " + hex32(hw) + ", shipped build with PATHS " + std::to_string(env.paths()) + " " +
                               hex32(want_hw));
  uint32_t status = env.read(CEL_REG_STATUS);
  env.check(status == (CEL_STATUS_IDLE | CEL_STATUS_READY | CEL_STATUS_LC_TEST), "STATUS after boot " + hex32(status));
  env.check(env.read(CEL_REG_RUNNING) == 0, "RUNNING reads zero while idle");
  env.check(env.read(CEL_REG_PRESIGN) == 0, "PRESIGN reads zero with nothing parked");
  env.check(env.read(CEL_REG_CORR_COUNT) == 0, "CORR_COUNT zero after reset");

  // unmapped addresses and partial strobes
  for (uint32_t addr : {0x03Cu, 0x05Cu, 0x07Cu, 0x0D8u, 0x0FCu, 0x18Cu, 0x194u, 0x200u, 0xFFCu}) {
    env.read(addr, &slverr);
    env.check(slverr, "read of unmapped " + hex32(addr) + " without PSLVERR");
    env.check(env.write(addr, 0xFFFFFFFFu), "write of unmapped " + hex32(addr) + " without PSLVERR");
  }
  env.write(CEL_REG_COAL_COUNT, 0x11);
  env.check(env.write(CEL_REG_COAL_COUNT, 0x22, 0x1), "write with PSTRB 0x1 answered without PSLVERR");
  env.check(env.write(CEL_REG_COAL_COUNT, 0x33, 0x0), "write with PSTRB 0x0 answered without PSLVERR");
  env.check(env.read(CEL_REG_COAL_COUNT) == 0x11, "a write with partial strobes changed COAL_COUNT");

  // reserved bits read as zero
  struct Field {
    uint32_t addr, mask;
  } fields[] = {{CEL_REG_RING_BASE_LO, CEL_RING_BASE_LO_MASK}, {CEL_REG_RING_BASE_HI, CEL_RING_BASE_HI_MASK},
                {CEL_REG_CPL_BASE_LO, CEL_CPL_BASE_LO_MASK},   {CEL_REG_CPL_BASE_HI, CEL_CPL_BASE_HI_MASK},
                {CEL_REG_RING_SIZE, CEL_RING_SIZE_MASK},       {CEL_REG_SLOT_SEL, CEL_SLOT_SEL_MASK},
                {CEL_REG_PS_SEL, CEL_PS_SET_MASK},             {CEL_REG_PS_MODE, 0xF},
                {CEL_REG_PS_P, CEL_PS_ELEM_MASK},              {CEL_REG_PS_N, CEL_PS_NKM_MASK},
                {CEL_REG_PS_T, CEL_PS_TW_MASK},                {CEL_REG_PS_BUDGET_C2, CEL_PS_BUDGET_MASK}};
  for (const Field& f : fields) {
    env.write(f.addr, 0xFFFFFFFFu);
    uint32_t v = env.read(f.addr);
    env.check(v == f.mask, "register " + hex32(f.addr) + " reads " + hex32(v) + " after writing ones, expected " + hex32(f.mask));
    env.write(f.addr, 0);
  }
  env.write(CEL_REG_CTRL, 0xFFFFFFF0u);
  env.check(env.read(CEL_REG_CTRL) == 0, "CTRL reserved bits read zero");

  // cycle counter: disabled, counting, frozen, cleared
  env.write(CEL_REG_CNT_CTRL, CEL_CNT_CTRL_CLEAR);
  env.check(env.read(CEL_REG_CNT_CTRL) == 0, "CNT_CTRL reads zero after a clear with counting off");
  uint32_t c0 = env.read(CEL_REG_CYCLES_LO);
  env.run(100);
  env.check(env.read(CEL_REG_CYCLES_LO) == c0 && c0 < 8, "CYCLES frozen at zero while counting is off, read " + hex32(c0));
  env.write(CEL_REG_CNT_CTRL, CEL_CNT_CTRL_ENABLE);
  uint64_t at1 = env.cycle;
  uint32_t c1 = env.read(CEL_REG_CYCLES_LO);
  env.run(500);
  uint64_t at2 = env.cycle;
  uint32_t c2 = env.read(CEL_REG_CYCLES_LO);
  env.check(c2 - c1 + 1 >= at2 - at1 && c2 - c1 <= at2 - at1 + 1,
            "CYCLES advanced " + std::to_string(c2 - c1) + " in " + std::to_string(at2 - at1) + " cycles");
  env.check(env.read(CEL_REG_CYCLES_HI) == 0, "CYCLES_HI zero");
  env.check(env.read(CEL_REG_CNT_CTRL) == CEL_CNT_CTRL_ENABLE, "CNT_CTRL reads the enable alone");

  // SHAKE-busy counter against the busy probe over one VERIFY
  env.check(env.load_set(0, ps) == LoadResult::kOk, "load");
  env.ring_setup(16);
  Key key = key_for(ps, 5);
  SignedMsg sm = sign_for(ps, key, 5000, 700);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK");
  ring_and_drain(env);
  uint64_t probe = 0;
  bool counting = false;
  env.hooks.push_back([&] { probe += counting && env.dut()->shake_busy_o; });
  uint32_t b0 = env.read(CEL_REG_SHAKE_BUSY_LO);
  counting = true;
  env.verify_job(0, 0, sm.msg, sm.sig, Status::kOk, "VERIFY under the counters");
  ring_and_drain(env);
  counting = false;
  uint32_t b1 = env.read(CEL_REG_SHAKE_BUSY_LO);
  std::printf("SHAKE_BUSY advanced %u, busy probe counted %" PRIu64 "\n", b1 - b0, probe);
  env.check(probe > 100, "the busy probe saw the VERIFY");
  env.check(b1 - b0 + 4 >= probe && b1 - b0 <= probe + 4,
            "SHAKE_BUSY advanced " + std::to_string(b1 - b0) + ", busy probe " + std::to_string(probe));
  env.check(env.read(CEL_REG_SHAKE_BUSY_HI) == 0, "SHAKE_BUSY_HI zero");
  env.write(CEL_REG_CNT_CTRL, 0);
  uint32_t frozen = env.read(CEL_REG_SHAKE_BUSY_LO);
  env.verify_job(0, 0, sm.msg, sm.sig, Status::kOk, "VERIFY with counting off");
  ring_and_drain(env);
  env.check(env.read(CEL_REG_SHAKE_BUSY_LO) == frozen, "SHAKE_BUSY frozen while counting is off");
  env.write(CEL_REG_CNT_CTRL, CEL_CNT_CTRL_CLEAR);
  env.check(env.read(CEL_REG_SHAKE_BUSY_LO) == 0 && env.read(CEL_REG_CYCLES_LO) == 0, "both counters cleared");

  // CORR_COUNT: a write clears it
  env.write(CEL_REG_CORR_COUNT, 0x12345678u);
  env.check(env.read(CEL_REG_CORR_COUNT) == 0, "CORR_COUNT reads zero after a write");

  // ABORT naming a job that does not run
  env.write(CEL_REG_ABORT, 5);
  env.verify_job(0, 0, sm.msg, sm.sig, Status::kOk, "VERIFY after an ABORT of an idle index");
  ring_and_drain(env);
}

Register r_regs("top_regs", top_regs);

// JOB CHECKS AND KEY SLOTS

void top_slots(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  env.boot();
  env.check(env.load_set(0, ps) == LoadResult::kOk, "load of set 0");
  env.check(env.load_set(2, ps) == LoadResult::kOk, "load of set 2");
  env.check(env.load_set(2, ps) == LoadResult::kOk, "reload of set 2");
  unsigned gen2 = set_generation(env, 2);
  env.ring_setup(32);
  Key key = key_for(ps, 41), other = key_for(ps, 42);
  SignedMsg sm = sign_for(ps, key, 4100, 120);
  auto import = [&](unsigned set, unsigned slot, const Bytes& pk, uint32_t pk_len, Status want, const std::string& what) {
    Job job = plain_job(env, CEL_OP_IMPORT_PK, set, slot);
    job.pk_addr = env.place(pk);
    job.pk_len = pk_len;
    env.post(job, expect_status(want, what));
  };
  auto verify = [&](unsigned set, unsigned slot, Status want, const std::string& what, uint64_t high = 0) {
    Job job = plain_job(env, CEL_OP_VERIFY, set, slot);
    job.msg_addr = env.place(sm.msg) | high;
    job.msg_len = static_cast<uint32_t>(sm.msg.size());
    job.sig_addr = env.place(sm.sig);
    job.sig_len = d.sig_bytes;
    env.post(job, expect_status(want, what));
  };

  // job checks in order: opcode, set, slot, buffer sizes, then the slot's state
  import(2, 4, key.pk, d.pk_bytes, Status::kOk, "IMPORT_PK into set 2");
  for (uint8_t op : {0x00, 0x07, 0xFF}) env.post(plain_job(env, op, 7, 200), expect_status(Status::kBadJob, "opcode " + std::to_string(op)));
  verify(4, 4, Status::kBadJob, "VERIFY naming set 4");
  verify(255, 4, Status::kBadJob, "VERIFY naming set 255");
  verify(1, 4, Status::kBadJob, "VERIFY naming the unloaded set 1");
  verify(2, 16, Status::kBadJob, "VERIFY naming slot 16");
  verify(2, 255, Status::kBadJob, "VERIFY naming slot 255");
  verify(2, 4, Status::kBadJob, "VERIFY with message address bit 40 set", 1ull << 40);
  verify(2, 4, Status::kBadJob, "VERIFY with message address bit 63 set", 1ull << 63);
  import(2, 4, key.pk, d.pk_bytes + 1, Status::kBadJob, "IMPORT_PK into a full slot with pk_len one long");
  import(2, 4, other.pk, d.pk_bytes, Status::kKeyPolicy, "IMPORT_PK into a full slot");
  import(2, 16, other.pk, d.pk_bytes, Status::kBadJob, "IMPORT_PK into slot 16");
  verify(0, 4, Status::kKeyPolicy, "VERIFY naming set 0 with a key of set 2");
  verify(2, 5, Status::kKeyPolicy, "VERIFY on an empty slot");
  verify(2, 4, Status::kOk, "VERIFY with the key of set 2");
  ring_and_drain(env);

  // the slot registers
  env.write(CEL_REG_SLOT_SEL, 0xFFFFFFFFu);
  env.check(env.read(CEL_REG_SLOT_SEL) == CEL_SLOT_SEL_MASK, "SLOT_SEL holds five bits");
  env.write(CEL_REG_SLOT_SEL, 4);
  uint32_t info = env.read(CEL_REG_SLOT_INFO);
  uint32_t want_info = CEL_SLOT_INFO_VALID | CEL_POLICY_VERIFY << CEL_SLOT_INFO_POLICY_SHIFT | 2u << CEL_SLOT_INFO_SET_SHIFT |
                       gen2 << CEL_SLOT_INFO_GEN_SHIFT;
  env.check(info == want_info, "SLOT_INFO of slot 4 " + hex32(info) + ", expected " + hex32(want_info));
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u << 4), "SLOT_VALID shows slot 4 alone");

  // ZEROIZE_SLOT ignores the set and frees the slot
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 3, 4), expect_status(Status::kOk, "ZEROIZE_SLOT of slot 4 naming the unloaded set 3"));
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 16), expect_status(Status::kBadJob, "ZEROIZE_SLOT of slot 16"));
  verify(2, 4, Status::kKeyPolicy, "VERIFY on the erased slot");
  import(0, 4, other.pk, d.pk_bytes, Status::kOk, "IMPORT_PK into the erased slot under set 0");
  ring_and_drain(env);
  env.write(CEL_REG_SLOT_SEL, 4);
  info = env.read(CEL_REG_SLOT_INFO);
  env.check(((info >> CEL_SLOT_INFO_SET_SHIFT) & CEL_SLOT_INFO_SET_MASK) == 0 && (info & CEL_SLOT_INFO_VALID),
            "SLOT_INFO after the new import " + hex32(info));
  SignedMsg so = sign_for(ps, other, 4200, 30);
  env.verify_job(0, 4, so.msg, so.sig, Status::kOk, "VERIFY with the key imported after the erase");
  env.verify_job(0, 4, sm.msg, sm.sig, cel::verify(ps, other.pk, sm.msg, sm.sig), "VERIFY of the old key's signature");
  ring_and_drain(env);

  // every slot, then one more import finds none empty in its own slot
  for (unsigned slot = 0; slot < 16; ++slot)
    if (slot != 4) import(0, slot, key.pk, d.pk_bytes, Status::kOk, "IMPORT_PK filling slot " + std::to_string(slot));
  ring_and_drain(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == 0xFFFF, "SLOT_VALID with every slot filled");
  verify(0, 15, Status::kOk, "VERIFY on slot 15");
  ring_and_drain(env);
}

Register r_slots("top_slots", top_slots);

}  // namespace
}  // namespace tb
