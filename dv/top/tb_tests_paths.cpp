#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>

#include "tb_util.h"
#ifdef CEL_FAULT_BUILD
#include "tb_fault_util.h"
#endif

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

using Chall2 = std::vector<uint8_t>;

// BENCH

Bytes head(const Bytes& b, size_t len) { return Bytes(b.begin(), b.begin() + len); }

// Boots with the given sets loaded from set 0 on, the ring set up and test
// seeds in use, so every KEYGEN and SIGN of the test is the model's.
struct PathBench {
  Env& env;
  std::vector<ParamSet> sets;
  Bytes seed, salt;

  PathBench(Env& e, std::vector<ParamSet> list, unsigned ring_size = 32) : env(e), sets(std::move(list)) {
    env.boot();
    for (unsigned j = 0; j < sets.size(); ++j) {
      cel::LoadResult want = cel::check_load(sets[j]);
      env.check(want == cel::LoadResult::kOk, "the model refuses " + sets[j].name);
      env.check(env.load_set(j, sets[j]) == want, "load of " + sets[j].name + " into set " + std::to_string(j));
    }
    env.ring_setup(ring_size);
    seed = cel::test_bytes(env.seed * 100 + 81, 64);
    salt = cel::test_bytes(env.seed * 100 + 82, 64);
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
    std::printf("build with %u CROSS-ID paths\n", env.paths());
  }

  const ParamSet& ps(unsigned set) const { return sets[set]; }
  Derived d(unsigned set) const { return cel::derive(sets[set]); }
  Key key(unsigned set) const { return cel::keygen(sets[set], head(seed, 2 * d(set).lb)); }
  Bytes root(unsigned set) const { return head(seed, d(set).lb); }
  Bytes salt_of(unsigned set) const { return head(salt, 2 * d(set).lb); }

  // chall2 of a SIGN of msg with the test seeds, kept from the secret scan
  // because the test looks at many messages it never signs
  Chall2 chall2(unsigned set, const Key& key, const Bytes& msg) {
    env.listen_for_secrets(false);
    Chall2 c = cel::sign_trace(sets[set], key, root(set), salt_of(set), msg).chall2;
    env.listen_for_secrets(true);
    return c;
  }

  // the first of the test's messages whose chall2 the rule accepts
  Bytes find_message(unsigned set, const Key& key, uint64_t tag, size_t len,
                     const std::function<bool(const Chall2&)>& rule, const std::string& what) {
    for (unsigned k = 0; k < 4000; ++k) {
      Bytes msg = cel::test_bytes(tag + k, len + k % 7);
      if (rule(chall2(set, key, msg))) return msg;
    }
    throw Fatal("no message of the test gives " + what + " on " + sets[set].name);
  }

  unsigned keygen(unsigned set, unsigned slot, const Key& key, const std::string& what) {
    Job job = plain_job(env, CEL_OP_KEYGEN, set, slot);
    job.pk_addr = env.alloc(d(set).pk_bytes);
    job.pk_len = d(set).pk_bytes;
    Expect e = expect_status(Status::kOk, what, d(set).pk_bytes);
    uint64_t addr = job.pk_addr;
    Bytes pk = key.pk;
    Env* envp = &env;
    e.check = [envp, addr, pk, what] {
      envp->check(envp->mem.read(addr, pk.size()) == pk, what + ": public key differs from the model");
    };
    return env.post(job, e);
  }

  // a SIGN into a buffer of 0xEE longer than the signature, against the model
  unsigned sign(unsigned set, unsigned slot, const Key& key, const Bytes& msg, uint8_t flags, const std::string& what) {
    uint32_t sig_bytes = d(set).sig_bytes;
    Bytes want = cel::sign(sets[set], key, root(set), salt_of(set), msg);
    Job job = plain_job(env, CEL_OP_SIGN, set, slot);
    job.flags = flags;
    job.msg_addr = env.place(msg);
    job.msg_len = static_cast<uint32_t>(msg.size());
    job.sig_len = sig_bytes + 11;
    job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
    Expect e = expect_status(Status::kOk, what, sig_bytes);
    uint64_t addr = job.sig_addr;
    Env* envp = &env;
    e.check = [envp, addr, want, what] {
      envp->check(envp->mem.read(addr, want.size()) == want, what + ": signature differs from the model");
      Bytes tail = envp->mem.read(addr + want.size(), 11);
      envp->check(std::all_of(tail.begin(), tail.end(), [](uint8_t x) { return x == 0xEE; }),
                  what + ": bytes past sig_bytes written");
    };
    return env.post(job, e);
  }

  // a VERIFY whose expected result is the model's
  unsigned verify(unsigned set, unsigned slot, const Key& key, const Bytes& msg, const Bytes& sig,
                  const std::string& what) {
    Status want = cel::verify(sets[set], key.pk, msg, sig);
    std::printf("%s: model says %s\n", what.c_str(), cel::status_name(want));
    return env.verify_job(set, slot, msg, sig, want, what);
  }
};

// chall2 as a string of 0 (unrevealed) and 1 (revealed), pairs apart
std::string chall2_text(const Chall2& c) {
  std::string s;
  for (size_t i = 0; i < c.size(); ++i) s += std::string(i && i % 2 == 0 ? " " : "") + (c[i] ? "1" : "0");
  return s;
}

unsigned unrevealed_pairs(const Chall2& c) {
  unsigned n = 0;
  for (size_t i = 0; i + 1 < c.size(); i += 2) n += !c[i] && !c[i + 1];
  return n;
}

// the body field of a kind that round `round` carries in sig
cel::Field field_of(const ParamSet& ps, const Bytes& sig, cel::FieldKind kind, unsigned round) {
  for (const cel::Field& f : cel::layout(ps, sig))
    if (f.kind == kind && f.round == round) return f;
  throw Fatal(std::string("no ") + cel::field_name(kind) + " field of round " + std::to_string(round));
}

// P1: ROUND PAIRS WITH TWO PRODUCTS, ODD t

// On each set, VERIFY and SIGN with verify after sign of messages whose
// chall2 leaves both rounds of the first pair unrevealed, and both rounds of
// the last whole pair, so two products of one pair wait on cel_arith while
// the parser hands out resp0 of round 2j whole before round 2j + 1. A VERIFY
// with round 2j + 1's y changed must be rejected as the model rejects it.
void top_p1_unrevealed_pair(Env& env) {
  PathBench b(env, {cel::test_set("tiny-r-t128"), cel::test_set("tiny-g-f128"), cel::test_set("small-g-t192")});
  for (unsigned set = 0; set < b.sets.size(); ++set) {
    const ParamSet& ps = b.ps(set);
    Key key = b.key(set);
    unsigned last = (ps.t / 2 - 1) * 2;  // first round of the last whole pair
    auto pair_hidden = [](unsigned first) {
      return [first](const Chall2& c) { return !c[first] && !c[first + 1]; };
    };
    Bytes first_pair = b.find_message(set, key, 1000 * (set + 1), 40, pair_hidden(0), "rounds 0 and 1 unrevealed");
    Bytes last_pair = b.find_message(set, key, 1000 * (set + 1) + 500, 70, pair_hidden(last),
                                     "rounds " + std::to_string(last) + " and " + std::to_string(last + 1) + " unrevealed");
    for (const Bytes* msg : {&first_pair, &last_pair}) {
      Chall2 c = b.chall2(set, key, *msg);
      std::printf("%s: chall2 %s, %u pairs with both rounds unrevealed\n", ps.name.c_str(), chall2_text(c).c_str(),
                  unrevealed_pairs(c));
    }

    std::string on = " on " + ps.name;
    b.keygen(set, set, key, "KEYGEN" + on);
    b.sign(set, set, key, first_pair, CEL_FLAG_VERIFY_AFTER_SIGN, "SIGN with verify after sign, pair 0 unrevealed" + on);
    b.sign(set, set, key, last_pair, CEL_FLAG_VERIFY_AFTER_SIGN,
           "SIGN with verify after sign, last whole pair unrevealed" + on);
    ring_and_drain(env);

    Bytes sig_first = cel::sign(ps, key, b.root(set), b.salt_of(set), first_pair);
    Bytes sig_last = cel::sign(ps, key, b.root(set), b.salt_of(set), last_pair);
    b.verify(set, set, key, first_pair, sig_first, "VERIFY, pair 0 unrevealed" + on);
    b.verify(set, set, key, last_pair, sig_last, "VERIFY, last whole pair unrevealed" + on);
    for (unsigned round : {1u, last + 1}) {
      const Bytes& msg = round == 1 ? first_pair : last_pair;
      Bytes bad = round == 1 ? sig_first : sig_last;
      cel::Field y = field_of(ps, bad, cel::FieldKind::kY, round);
      uint32_t value = cel::get_element(bad, y.offset, 0, b.d(set).wp);
      cel::set_element(bad, y.offset, 0, b.d(set).wp, (value + 1) % ps.p);
      b.verify(set, set, key, msg, bad, "VERIFY with y[" + std::to_string(round) + "][0] changed" + on);
    }
    ring_and_drain(env);
  }
}
Register r_p1_pair("top_p1_unrevealed_pair", top_p1_unrevealed_pair);

// Sets with odd t, on which the last round runs on path 0 alone. The
// smallest legal t is 2 on the truncated tree and 4 on the fast tree, so
// t = 1 is refused with RANGE, and the smallest odd t is 3 (truncated) and 5
// (fast).
std::vector<ParamSet> odd_sets() {
  using cel::TreeShape;
  using cel::Variant;
  return {cel::make_set("odd-r-t3", Variant::kRsdp, TreeShape::kTruncated, 128, 127, 7, 2, 16, 8, 0, 3, 1),
          cel::make_set("odd-g-t7", Variant::kRsdpG, TreeShape::kTruncated, 128, 509, 127, 16, 16, 8, 6, 7, 4),
          cel::make_set("odd-r-f5", Variant::kRsdp, TreeShape::kFast, 192, 127, 7, 2, 24, 12, 0, 5, 2),
          cel::make_set("odd-g-f9", Variant::kRsdpG, TreeShape::kFast, 256, 509, 127, 16, 32, 16, 12, 9, 5)};
}

void top_p1_odd_t(Env& env) {
  std::vector<ParamSet> sets = odd_sets();
  PathBench b(env, sets);

  // the loads the range forbids change nothing, so set 3 keeps its set
  ParamSet one = cel::make_set("t1-r", cel::Variant::kRsdp, cel::TreeShape::kTruncated, 128, 127, 7, 2, 16, 8, 0, 2, 1);
  one.t = 1;
  ParamSet fast3 = sets[2];
  fast3.t = 3;
  fast3.w = 1;
  for (const ParamSet* bad : {&one, &fast3}) {
    cel::LoadResult want = cel::check_load(*bad);
    cel::LoadResult got = env.load_set(3, *bad, false);
    std::printf("load with t = %u on the %s tree: %u, model %u\n", bad->t,
                bad->tree == cel::TreeShape::kFast ? "fast" : "truncated", static_cast<unsigned>(got),
                static_cast<unsigned>(want));
    env.check(want == cel::LoadResult::kRange && got == want,
              "load with t = " + std::to_string(bad->t) + " ends " + std::to_string(static_cast<unsigned>(got)));
  }

  for (unsigned set = 0; set < sets.size(); ++set) {
    const ParamSet& ps = b.ps(set);
    Derived d = b.d(set);
    Key key = b.key(set);
    unsigned lone = ps.t - 1;
    std::string on = " on " + ps.name;
    Bytes hidden = b.find_message(set, key, 2000 * (set + 1), 33, [lone](const Chall2& c) { return !c[lone]; },
                                  "the last round unrevealed");
    Bytes shown = b.find_message(set, key, 2000 * (set + 1) + 700, 51, [lone](const Chall2& c) { return c[lone] != 0; },
                                 "the last round revealed");
    std::printf("%s: chall2 %s and %s\n", ps.name.c_str(), chall2_text(b.chall2(set, key, hidden)).c_str(),
                chall2_text(b.chall2(set, key, shown)).c_str());

    b.keygen(set, set, key, "KEYGEN" + on);
    b.sign(set, set, key, hidden, CEL_FLAG_VERIFY_AFTER_SIGN, "SIGN with verify after sign, last round unrevealed" + on);
    b.sign(set, set, key, shown, CEL_FLAG_VERIFY_AFTER_SIGN, "SIGN with verify after sign, last round revealed" + on);
    b.sign(set, set, key, hidden, 0, "SIGN, last round unrevealed" + on);
    env.import_pk(set, 8 + set, key.pk, Status::kOk, "IMPORT_PK" + on);
    ring_and_drain(env);

    Bytes sig_hidden = cel::sign(ps, key, b.root(set), b.salt_of(set), hidden);
    Bytes sig_shown = cel::sign(ps, key, b.root(set), b.salt_of(set), shown);
    b.verify(set, 8 + set, key, hidden, sig_hidden, "VERIFY, last round unrevealed" + on);
    b.verify(set, 8 + set, key, shown, sig_shown, "VERIFY, last round revealed" + on);
    Bytes bad = sig_hidden;
    cel::Field y = field_of(ps, bad, cel::FieldKind::kY, lone);
    uint32_t value = cel::get_element(bad, y.offset, 0, d.wp);
    cel::set_element(bad, y.offset, 0, d.wp, (value + 1) % ps.p);
    b.verify(set, 8 + set, key, hidden, bad, "VERIFY with y of the last round changed" + on);
    ring_and_drain(env);

    // the mutants on one set of each tree shape
    if (set == 1 || set == 2) continue;
    unsigned batch = 0;
    for (const cel::Mutant& mu : cel::mutants(ps, sig_hidden, env.seed + set)) {
      b.verify(set, 8 + set, key, hidden, mu.sig, "VERIFY of mutant " + mu.name + on);
      if (++batch == 24) {
        ring_and_drain(env);
        batch = 0;
      }
    }
    ring_and_drain(env);
  }
}
Register r_p1_odd("top_p1_odd_t", top_p1_odd_t);

// P2: PATH 1 AHEAD OF PATH 0

// Through the first round loop of the next job, holds the tree's ready
// towards core 0's squeeze stream low in windows of 150 to 400 cycles, so
// core 0 waits with its cmt_1 or cmt_0, and counts what core 1 does meanwhile.
struct PathZeroHold {
  Env& env;
  bool in_loop = false, started = false, done = false;
  uint64_t next_change = 0;
  uint64_t windows = 0, held = 0, core1_busy = 0, core1_rises = 0;
  bool core1_last = false;

  explicit PathZeroHold(Env& e) : env(e) {}
  void poll() {
    bool loop = env.dut()->seq_loop_o;
    if (!started && loop) {
      started = true;
      next_change = env.cycle + 40;
    } else if (started && !done && in_loop && !loop) {
      done = true;
      env.hold_path0 = false;
    }
    in_loop = loop;
    if (started && !done && env.cycle >= next_change) {
      env.hold_path0 = !env.hold_path0;
      windows += env.hold_path0;
      next_change = env.cycle + (env.hold_path0 ? 150 + env.rng() % 250 : 20 + env.rng() % 60);
    }
    bool busy1 = env.dut()->shake1_busy_o;
    if (env.hold_path0) {
      ++held;
      core1_busy += busy1;
      core1_rises += busy1 && !core1_last;
    }
    core1_last = busy1;
  }
};

void top_p2_path1_ahead(Env& env) {
  PathBench b(env, {cel::test_set("tiny-r-t128"), cel::test_set("small-g-t192")});
  for (unsigned set = 0; set < b.sets.size(); ++set) {
    const ParamSet& ps = b.ps(set);
    Key key = b.key(set);
    b.keygen(set, set, key, "KEYGEN on " + ps.name);
    ring_and_drain(env);
    for (uint8_t flags : {uint8_t{CEL_FLAG_VERIFY_AFTER_SIGN}, uint8_t{0}}) {
      std::string what = std::string("SIGN") + (flags ? " with verify after sign" : "") + " on " + ps.name;
      Bytes msg = cel::test_bytes(env.seed * 100 + 90 + set + flags, 77);

      // the same SIGN without and with the hold, so the hold is seen to cost cycles
      uint64_t took[2] = {0, 0};
      for (unsigned held = 0; held < 2; ++held) {
        std::string run = what + (held ? " with core 0's squeeze held in the first loop" : "");
        unsigned index = b.sign(set, set, key, msg, flags, run);
        PathZeroHold hold(env);
        if (held) env.hooks.push_back([&hold] { hold.poll(); });
        uint64_t start = env.cycle;
        try {
          ring_and_drain(env);
        } catch (...) {
          if (held) env.hooks.pop_back();
          env.hold_path0 = false;
          throw;
        }
        if (held) env.hooks.pop_back();
        env.hold_path0 = false;
        for (const Completion& c : env.completions)
          if (c.entry == index % env.ring_size() && c.aw_cycle > start) took[held] = c.aw_cycle - start;
        if (!held) continue;
        std::printf("%s: %" PRIu64 " windows, %" PRIu64 " cycles held, core 1 busy in %" PRIu64 " of them, %" PRIu64
                    " busy rises of core 1\n",
                    run.c_str(), hold.windows, hold.held, hold.core1_busy, hold.core1_rises);
        env.check(hold.done, run + ": the first loop never ended");
        env.check(hold.windows >= 2, run + ": " + std::to_string(hold.windows) + " hold windows in the first loop");
        if (env.paths() > 1)
          env.check(hold.core1_rises > 0 && hold.core1_busy > 0,
                    run + ": core 1 did nothing while core 0's squeeze was held");
      }
      std::printf("%s: %" PRIu64 " cycles, %" PRIu64 " with the hold\n", what.c_str(), took[0], took[1]);
      env.check(took[0] && took[1] > took[0], what + ": the hold cost no cycles");
    }
  }
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "ALARM_CAUSE after the held SIGNs");
}
Register r_p2("top_p2_path1_ahead", top_p2_path1_ahead);

// P6: THE TREE'S LEAF ON CORE 0 OFFERED LATE IN THE LAST PAIR OF AN ODD t

// On the two fast-tree sets with odd t, VERIFYs whose last round is revealed
// or unrevealed, each run while the testbench holds the tree's own sponge
// commands away from core 0 through the start of the last pair. Core 0 then
// finishes the sequencer's commands of round t - 1 before the tree's leaf
// absorb reaches it, and the absorb of cmt_1[t - 1] from the tree must still
// come after that leaf. Every VERIFY must end as the model says with no
// alarm, under three memory timings. With a revealed last round the held
// leaf must have found core 0 with no command, or the timing was not the
// adverse one.
void top_p6_late_tree_leaf(Env& env) {
  std::vector<ParamSet> odd = odd_sets();
  PathBench b(env, {odd[2], odd[3]});
  struct Timing {
    const char* name;
    unsigned latency, jitter, r_pct, w_pct;
  };
  const Timing timings[] = {{"default memory", 20, 0, 100, 100},
                            {"slow reads with jitter", 90, 60, 60, 100},
                            {"fast reads, slow writes", 4, 0, 100, 40}};
  for (unsigned set = 0; set < b.sets.size(); ++set) {
    const ParamSet& ps = b.ps(set);
    Key key = b.key(set);
    unsigned lone = ps.t - 1;
    std::string on = " on " + ps.name;
    Bytes hidden = b.find_message(set, key, 5000 * (set + 1), 29, [lone](const Chall2& c) { return !c[lone]; },
                                  "the last round unrevealed");
    Bytes shown = b.find_message(set, key, 5000 * (set + 1) + 600, 43, [lone](const Chall2& c) { return c[lone] != 0; },
                                 "the last round revealed");
    env.import_pk(set, 2 + set, key.pk, Status::kOk, "IMPORT_PK" + on);
    ring_and_drain(env);
    for (const Timing& t : timings) {
      env.mem.cfg.read_latency = t.latency;
      env.mem.cfg.read_jitter = t.jitter;
      env.mem.cfg.r_valid_pct = t.r_pct;
      env.mem.cfg.w_ready_pct = t.w_pct;
      for (const Bytes* msg : {&hidden, &shown}) {
        bool revealed = msg == &shown;
        std::string what = std::string("VERIFY, last round ") + (revealed ? "revealed" : "unrevealed") +
                           ", tree held from core 0, " + t.name + on;
        Bytes sig = cel::sign(ps, key, b.root(set), b.salt_of(set), *msg);
        b.verify(set, 2 + set, key, *msg, sig, what);
        uint64_t late = 0;
        env.hooks.push_back([&env, &late] { late += env.dut()->tree0_late_o; });
        env.hold_tree0 = true;
        try {
          ring_and_drain(env);
        } catch (...) {
          env.hooks.pop_back();
          env.hold_tree0 = false;
          throw;
        }
        env.hooks.pop_back();
        env.hold_tree0 = false;
        std::printf("%s: %" PRIu64 " cycles with the held leaf waiting on an idle core 0\n", what.c_str(), late);
        if (env.paths() > 1 && revealed) env.check(late > 0, what + ": core 0 was never idle under the held leaf");
      }
    }
  }
  env.mem.cfg = AxiConfig{};
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "ALARM_CAUSE after the held VERIFYs");
}
Register r_p6("top_p6_late_tree_leaf", top_p6_late_tree_leaf);

// P4: A MALFORMED VERIFY STOPPED EARLY, THEN A VALID ONE

// Malformed VERIFYs, each with its fault in the first pair of rounds, every
// one followed back to back in the same ring by a valid VERIFY under the same
// key. Each malformed one ends INVALID, the valid one OK, no alarm is raised,
// and the hand-over from the malformed job's completion write to the next
// job's first absorb (on either core) stays within 300 cycles.
void top_p4_malformed_back_to_back(Env& env) {
  const uint64_t kHandOver = 300;
  PathBench b(env, {cel::test_set("tiny-r-t128"), cel::test_set("small-g-t192")});
  for (unsigned set = 0; set < b.sets.size(); ++set) {
    const ParamSet& ps = b.ps(set);
    Derived d = b.d(set);
    Key key = b.key(set);
    unsigned slot = 4 + set;
    std::string on = " on " + ps.name;
    env.import_pk(set, slot, key.pk, Status::kOk, "IMPORT_PK" + on);
    Bytes warm = cel::test_bytes(env.seed * 100 + 40 + set, 64);
    b.verify(set, slot, key, warm, cel::sign(ps, key, b.root(set), b.salt_of(set), warm),
             "VERIFY filling the matrix cache" + on);
    ring_and_drain(env);

    Bytes both = b.find_message(set, key, 3000 * (set + 1), 45,
                                [](const Chall2& c) { return !c[0] && !c[1]; }, "rounds 0 and 1 unrevealed");
    Bytes mixed = b.find_message(set, key, 3000 * (set + 1) + 900, 45,
                                 [](const Chall2& c) { return !c[0] && c[1]; }, "round 0 unrevealed, round 1 revealed");
    Bytes sig_both = cel::sign(ps, key, b.root(set), b.salt_of(set), both);
    Bytes sig_mixed = cel::sign(ps, key, b.root(set), b.salt_of(set), mixed);

    struct Bad {
      std::string name;
      const Bytes* msg;
      Bytes sig;
    };
    std::vector<Bad> bad;
    {
      Bad x{"y[0][0] equal to p, round 1 unrevealed", &both, sig_both};
      cel::set_element(x.sig, field_of(ps, x.sig, cel::FieldKind::kY, 0).offset, 0, d.wp, ps.p);
      bad.push_back(x);
    }
    {
      Bad x{"v[1][0] equal to z", &both, sig_both};
      cel::set_element(x.sig, field_of(ps, x.sig, cel::FieldKind::kV, 1).offset, 0, d.wz, ps.z);
      bad.push_back(x);
    }
    if (d.nv * d.wz < 8 * d.v_bytes) {
      Bad x{"padding bit of v[0] set", &both, sig_both};
      cel::flip_bit(x.sig, field_of(ps, x.sig, cel::FieldKind::kV, 0).offset + d.v_bytes - 1, 7);
      bad.push_back(x);
    }
    if (ps.n * d.wp < 8 * d.y_bytes) {
      Bad x{"padding bit of y[1] set", &both, sig_both};
      cel::flip_bit(x.sig, field_of(ps, x.sig, cel::FieldKind::kY, 1).offset + d.y_bytes - 1, 7);
      bad.push_back(x);
    }
    {
      Bad x{"y[0][0] equal to p, round 1 revealed", &mixed, sig_mixed};
      cel::set_element(x.sig, field_of(ps, x.sig, cel::FieldKind::kY, 0).offset, 0, d.wp, ps.p);
      bad.push_back(x);
    }

    std::vector<unsigned> malformed;
    for (unsigned j = 0; j < bad.size(); ++j) {
      Status want = cel::verify(ps, key.pk, *bad[j].msg, bad[j].sig);
      env.check(want == Status::kInvalid, "the model rejects the VERIFY with " + bad[j].name);
      malformed.push_back(env.verify_job(set, slot, *bad[j].msg, bad[j].sig, want, "VERIFY with " + bad[j].name + on));
      Bytes good = cel::test_bytes(env.seed * 100 + 60 + 10 * set + j, 20 + 9 * j);
      b.verify(set, slot, key, good, cel::sign(ps, key, b.root(set), b.salt_of(set), good),
               "valid VERIFY behind the one with " + bad[j].name + on);
    }
    size_t before = env.completions.size();
    ring_and_drain(env);
    env.check(env.completions.size() == before + 2 * bad.size(), "one completion per VERIFY" + on);

    uint64_t worst = 0;
    for (unsigned j = 0; j < bad.size() && before + 2 * j + 1 < env.completions.size(); ++j) {
      const Completion& stop = env.completions[before + 2 * j];
      const Completion& next = env.completions[before + 2 * j + 1];
      env.check(stop.entry == malformed[j] % env.ring_size(), "completions in ring order" + on);
      uint64_t rise = env.first_busy_rise(stop.aw_cycle);
      if (rise >= next.aw_cycle) {
        env.error("no SHAKE busy rise between the VERIFY with " + bad[j].name + " and the next" + on);
        continue;
      }
      uint64_t gap = rise - stop.aw_cycle;
      std::printf("hand-over after the VERIFY with %s%s: %" PRIu64 " cycles\n", bad[j].name.c_str(), on.c_str(), gap);
      worst = std::max(worst, gap);
    }
    std::printf("hand-over after a malformed VERIFY%s: worst %" PRIu64 " cycles (limit %" PRIu64 ")\n", on.c_str(),
                worst, kHandOver);
    env.check(worst <= kHandOver, "hand-over of " + std::to_string(worst) + " cycles after a malformed VERIFY" + on);
    uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
    env.check(alarm == 0 && !env.dut()->alarm_o, "ALARM_CAUSE " + hex32(alarm) + " after the malformed VERIFYs" + on);
    env.check(env.read(CEL_REG_SLOT_VALID) & (1u << slot), "slot " + std::to_string(slot) + " kept" + on);
  }
}
Register r_p4("top_p4_malformed_back_to_back", top_p4_malformed_back_to_back);

#ifdef CEL_FAULT_BUILD

// UPSETS OF PATH 1

const std::string kPath1 = kDut + ".g_path1";

struct Path1Rig : FaultBench {
  Path1Rig(Env& e) : FaultBench(e, cel::test_set("tiny-r-t128"), 61) {}
};

// A SIGN with verify after sign on slot 0, with slot 3 holding another key,
// and an upset that poll() makes at its moment. The SIGN must end FAULT with
// zero output bytes and no signature byte left, with exactly `cause` in
// ALARM_CAUSE, its slot zeroized, working memory cleared, and the ring must
// run on.
void path1_upset(Env& env, const std::string& what, uint32_t cause,
                 const std::function<std::function<bool()>(Path1Rig&)>& make_poll) {
  if (env.paths() != 2)
    throw Fatal(what + ": runs in the paths2 build only, this build has " + std::to_string(env.paths()) + " path");
  Path1Rig r(env);
  r.keygen(0, Status::kOk, "KEYGEN into slot 0");
  Key other = key_for(r.ps, env.seed * 10 + 61);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);

  Bytes msg = cel::test_bytes(env.seed * 10 + 62, 111);
  Job job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
  env.post(job, expect_status(Status::kFault, "SIGN with verify after sign and " + what));
  std::function<bool()> poll = make_poll(r);
  bool fired = false;
  run_with(env, [&] {
    if (!fired) fired = poll();
  });
  env.check(fired, what + ": the upset never happened");
  expect_no_signature(env, job, what);
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(alarm == cause, what + ": ALARM_CAUSE " + hex32(alarm) + ", expected " + hex32(cause) + " alone");
  expect_alarm(env, cause, what);
  expect_slots(env, 1u << 3, what);
  expect_not_parked(env, what);
  expect_cleared(r, what);

  r.keygen(1, Status::kOk, what + ": next KEYGEN");
  SignedMsg s = r.message(env.seed * 10 + 63, 45);
  env.verify_job(0, 1, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": next jobs");
}

// a bit of core 1's main or shadow state flipped in the n-th cycle in which
// core 1 runs in lockstep
std::function<bool()> core1_state(Path1Rig& r, const std::string& state, unsigned bit, unsigned nth) {
  auto lockstep = std::make_shared<fault::Signal>(kPath1 + ".u_shake1.lockstep_q");
  auto upset = std::make_shared<FlopUpset>(r.env, kPath1 + ".u_shake1." + state + ".state_q", fixed({bit}),
                                           [lockstep, nth, seen = std::make_shared<unsigned>(0)] {
                                             return lockstep->bit(0) && ++*seen == nth;
                                           });
  return [upset] {
    upset->poll();
    return upset->fired();
  };
}

Register r_core1_main("fault_path1_keccak_main_sign", [](Env& env) {
  path1_upset(env, "core 1's main state bit 777 flipped in lockstep", CEL_ALARM_KECCAK,
              [](Path1Rig& r) { return core1_state(r, "u_main", 777, 5); });
});
Register r_core1_shadow("fault_path1_keccak_shadow_sign", [](Env& env) {
  path1_upset(env, "core 1's shadow state bit 1234 flipped in lockstep", CEL_ALARM_KECCAK,
              [](Path1Rig& r) { return core1_state(r, "u_shadow", 1234, 150); });
});

// The first word that the job writes into sampler 1's F_p FIFO is the first
// of u'[1], which the first loop samples for s'[1] and so for cmt_0[1], and
// which the second loop squeezes again for y[1]. Bit 0 of that word, flipped
// before the sampler reads it, would change u'[1][0] in the first loop only.
// The word fails its parity at the head of the FIFO, so sampler 1 never takes
// it and the SIGN ends FAULT with PARITY.
Register r_sample1_fifo("fault_path1_sample_fifo_sign", [](Env& env) {
  const std::string fifo = kPath1 + ".u_sample1.u_fifo_p.u_words.";
  path1_upset(env, "bit 0 of the first word of sampler 1's F_p FIFO flipped", CEL_ALARM_PARITY,
              [fifo](Path1Rig& r) -> std::function<bool()> {
                auto write = std::make_shared<fault::Signal>(fifo + "wr_ptr_q");
                auto read = std::make_shared<fault::Signal>(fifo + "rd_ptr_q");
                auto first = std::make_shared<int>(-1);
                Env* env = &r.env;
                return [=] {
                  uint32_t at = write->get()[0];
                  if (*first < 0) {
                    *first = static_cast<int>(at);
                    return false;
                  }
                  if (at == static_cast<uint32_t>(*first)) return false;
                  env->check(read->get()[0] == static_cast<uint32_t>(*first),
                             "sampler 1 read its first F_p word before the flip");
                  fault::Signal word(fifo + "mem_q", *first);
                  std::string before = fault::hex(word.get());
                  word.flip(0);
                  env->dut()->eval();
                  std::printf("[%" PRIu64 "] flipped bit 0 of %s[%d] (was %s)\n", env->cycle, (fifo + "mem_q").c_str(),
                              *first, before.c_str());
                  return true;
                };
              });
});

// Bit 3 of sampler 1's F_p bit buffer, flipped in the first cycle in which the
// sampler runs with more than 16 bits in it: the buffer fails its parity and
// the SIGN ends in FAULT with PARITY.
Register r_sample1_buffer("fault_path1_sample_buffer_sign", [](Env& env) {
  const std::string sampler = kPath1 + ".u_sample1.u_sampler_p.";
  path1_upset(env, "bit 3 of sampler 1's F_p bit buffer flipped", CEL_ALARM_PARITY,
              [sampler](Path1Rig& r) -> std::function<bool()> {
                auto state = std::make_shared<fault::Signal>(sampler + "state_q");
                auto level = std::make_shared<fault::Signal>(sampler + "level_q");
                Env* env = &r.env;
                return [=] {
                  if (state->get()[0] != 1 || level->get()[0] <= 16) return false;
                  fault::Signal buffer(sampler + "buf_q");
                  buffer.flip(3);
                  env->dut()->eval();
                  std::printf("[%" PRIu64 "] flipped bit 3 of %sbuf_q\n", env->cycle, sampler.c_str());
                  return true;
                };
              });
});

// cel_tree's cmt_1 holding register of core 1: bit 0 of its first word,
// flipped in the first cycle in which the register holds core 1's cmt_1, ends
// the SIGN in FAULT with PARITY.
Register r_tree_cmt1("fault_path1_tree_cmt1_sign", [](Env& env) {
  const std::string cmt1 = kDut + ".u_tree.g_two_paths.u_cmt1.";
  path1_upset(env, "bit 0 of core 1's cmt_1 holding register in cel_tree flipped", CEL_ALARM_PARITY,
              [cmt1](Path1Rig& r) -> std::function<bool()> {
                auto valid = std::make_shared<fault::Signal>(cmt1 + "valid_q");
                auto word = std::make_shared<fault::Signal>(cmt1 + "reg_q");
                Env* env = &r.env;
                return [=] {
                  if (!valid->bit(1)) return false;
                  // two cores of 2 LB bytes at most, core 1 in the upper half
                  unsigned bit = word->width() / 2;
                  word->flip(bit);
                  env->dut()->eval();
                  std::printf("[%" PRIu64 "] flipped bit %u of %s\n", env->cycle, bit, word->name().c_str());
                  return true;
                };
              });
});

// The squeeze holding buffer of core 1 in cel_tree: bit 0 of the word at its
// read index, flipped in the first cycle in which the buffer holds a word,
// ends the SIGN in FAULT with PARITY.
Register r_tree_hold("fault_path1_tree_hold_sign", [](Env& env) {
  const std::string hold = kDut + ".u_tree.g_two_paths.u_cores.g_core[1].u_hold.";
  path1_upset(env, "bit 0 of a live word of core 1's squeeze holding buffer in cel_tree flipped", CEL_ALARM_PARITY,
              [hold](Path1Rig& r) -> std::function<bool()> {
                auto level = std::make_shared<fault::Signal>(hold + "level_q");
                auto read = std::make_shared<fault::Signal>(hold + "rd_q");
                auto words = std::make_shared<fault::Signal>(hold + "word_q");
                auto parity = std::make_shared<fault::Signal>(hold + "word_parity_q");
                Env* env = &r.env;
                return [=] {
                  if (level->get()[0] == 0) return false;
                  unsigned at = read->get()[0];
                  unsigned bit = at * (words->width() / parity->width());
                  words->flip(bit);
                  env->dut()->eval();
                  std::printf("[%" PRIu64 "] flipped bit %u (word %u) of %s\n", env->cycle, bit, at,
                              words->name().c_str());
                  return true;
                };
              });
});

// UPSETS OF THE REST OF THE TWO-PATH STORAGE

// Flips `bit` of the flop `name` in the nth cycle in which live() holds, so
// the flip lands on storage that holds data. A SIGN with fewer such cycles
// leaves the upset undone, which path1_upset fails.
std::function<bool()> live_flip(Path1Rig& r, const std::string& name, unsigned bit, unsigned nth,
                                std::function<bool()> live) {
  auto target = std::make_shared<fault::Signal>(name);
  auto seen = std::make_shared<unsigned>(0);
  Env* env = &r.env;
  return [=] {
    if (!live() || ++*seen < nth) return false;
    std::string before = target->width() <= 64 ? fault::hex(target->get()) : "wide";
    target->flip(bit);
    env->dut()->eval();
    std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s) in live cycle %u\n", env->cycle, bit,
                target->name().c_str(), before.c_str(), nth);
    return true;
  };
}

uint32_t field(const fault::Signal& s, unsigned lsb, unsigned width) {
  std::vector<uint32_t> v = s.get();
  uint64_t word = v[lsb / 32];
  if (lsb / 32 + 1 < v.size()) word |= static_cast<uint64_t>(v[lsb / 32 + 1]) << 32;
  return static_cast<uint32_t>(word >> (lsb % 32)) & ((1u << width) - 1u);
}

// SEQUENCER

const std::string kSeqPath1 = kDut + ".u_seq.u_issue.g_path1.";

// a path-1 command register of the sequencer reads valid
std::function<bool()> command_held(const std::string& reg) {
  auto valid = std::make_shared<fault::Signal>(kSeqPath1 + reg + ".valid_q");
  auto valid_n = std::make_shared<fault::Signal>(kSeqPath1 + reg + ".valid_n_q");
  return [=] { return valid->bit(0) && !valid_n->bit(0); };
}

void command_upset(Env& env, const std::string& reg, const std::string& flop, unsigned bit, unsigned nth,
                   const std::string& what) {
  path1_upset(env, what, CEL_ALARM_PARITY, [=](Path1Rig& r) {
    return live_flip(r, kSeqPath1 + reg + "." + flop, bit, nth, command_held(reg));
  });
}

Register r_seq_shake1_payload("fault_path1_seq_shake_cmd_sign", [](Env& env) {
  command_upset(env, "u_shake_reg", "data_q", 0, 100, "bit 0 of the sequencer's held command to core 1 flipped");
});
Register r_seq_shake1_parity("fault_path1_seq_shake_parity_sign", [](Env& env) {
  command_upset(env, "u_shake_reg", "parity_q", 0, 150,
                "the payload parity of the sequencer's held command to core 1 flipped");
});
Register r_seq_shake1_valid("fault_path1_seq_shake_valid_sign", [](Env& env) {
  command_upset(env, "u_shake_reg", "valid_n_q", 0, 60,
                "the complement valid bit of the sequencer's held command to core 1 flipped");
});
Register r_seq_sample1_payload("fault_path1_seq_sample_cmd_sign", [](Env& env) {
  command_upset(env, "u_sample_reg", "data_q", 0, 16, "bit 0 of the sequencer's held command to sampler 1 flipped");
});
Register r_seq_sample1_valid("fault_path1_seq_sample_valid_sign", [](Env& env) {
  command_upset(env, "u_sample_reg", "valid_q", 0, 24,
                "the valid bit of the sequencer's held command to sampler 1 flipped");
});

// The lowest clear bit of the scoreboard count of `unit`, flipped in the nth
// cycle in which that unit has commands outstanding, so the count rises and
// its parity no longer matches.
void count_upset(Env& env, unsigned unit, unsigned nth, const std::string& what) {
  path1_upset(env, what, CEL_ALARM_PARITY, [=](Path1Rig& r) -> std::function<bool()> {
    auto count = std::make_shared<fault::Signal>(kDut + ".u_seq.u_board.count_q");
    auto seen = std::make_shared<unsigned>(0);
    Env* envp = &r.env;
    return [=] {
      uint32_t n = field(*count, unit * kCountBits, kCountBits);
      if (!n || ++*seen < nth) return false;
      unsigned bit = 0;
      while ((n >> bit) & 1u) ++bit;
      if (bit >= kCountBits) throw Fatal(what + ": count " + std::to_string(n) + " has no clear bit");
      count->flip(unit * kCountBits + bit);
      envp->dut()->eval();
      std::printf("[%" PRIu64 "] flipped bit %u of unit %u's count %u in %s\n", envp->cycle, bit, unit, n,
                  count->name().c_str());
      return true;
    };
  });
}

// UNIT_SHAKE1 and UNIT_SAMPLE1 of cel_seq_pkg
Register r_count_shake1("fault_path1_count_shake_sign", [](Env& env) {
  count_upset(env, 10, 900, "a bit of the scoreboard count of core 1 flipped");
});
Register r_count_sample1("fault_path1_count_sample_sign", [](Env& env) {
  count_upset(env, 11, 500, "a bit of the scoreboard count of sampler 1 flipped");
});

// TREE

const std::string kTreeTwo = kDut + ".u_tree.g_two_paths.";

// Bit 0 of core 1's holding buffer read pointer, flipped while the buffer
// holds words, no longer matches the parity over the pointers and level.
Register r_tree_hold_pointer("fault_path1_tree_hold_pointer_sign", [](Env& env) {
  const std::string hold = kTreeTwo + "u_cores.g_core[1].u_hold.";
  path1_upset(env, "bit 0 of the read pointer of core 1's squeeze holding buffer in cel_tree flipped",
              CEL_ALARM_PARITY, [hold](Path1Rig& r) {
                auto level = std::make_shared<fault::Signal>(hold + "level_q");
                return live_flip(r, hold + "rd_q", 0, 150, [level] { return level->get()[0] != 0; });
              });
});

// The complement valid bit of core 1's cmt_1 register, flipped while the
// register holds core 1's cmt_1.
Register r_tree_cmt1_valid("fault_path1_tree_cmt1_valid_sign", [](Env& env) {
  const std::string cmt1 = kTreeTwo + "u_cmt1.";
  path1_upset(env, "the complement valid bit of core 1's cmt_1 register in cel_tree flipped", CEL_ALARM_PARITY,
              [cmt1](Path1Rig& r) {
                auto valid = std::make_shared<fault::Signal>(cmt1 + "valid_q");
                auto valid_n = std::make_shared<fault::Signal>(cmt1 + "valid_n_q");
                return live_flip(r, cmt1 + "valid_n_q", 1, 2000,
                                 [=] { return valid->bit(1) && !valid_n->bit(1); });
              });
});

// The core of the running tree command, flipped from core 1 to core 0 while
// core 1's holding buffer has words for it to read. The check ends the SIGN,
// and the abort must leave no failed check behind for the jobs after it.
Register r_tree_cores("fault_path1_tree_cores_sign", [](Env& env) {
  const std::string cores = kTreeTwo + "u_cores.";
  path1_upset(env, "the core of the running tree command in cel_tree flipped", CEL_ALARM_PARITY,
              [cores](Path1Rig& r) {
                auto run_core = std::make_shared<fault::Signal>(cores + "run_core_q");
                auto level = std::make_shared<fault::Signal>(cores + "g_core[1].u_hold.level_q");
                return live_flip(r, cores + "run_core_q", 0, 60,
                                 [=] { return run_core->bit(0) && level->get()[0] != 0; });
              });
});

// The capture state of the seed tree's expansion over both cores: core 1's
// node address and core 0's word count, each flipped while its core captures
// a step of SeedLeaves.
Register r_tree_capture("fault_path1_tree_capture_sign", [](Env& env) {
  const std::string build = kDut + ".u_tree.u_sign.u_build.";
  path1_upset(env, "bit 0 of core 1's capture address in cel_tree's SeedLeaves flipped", CEL_ALARM_PARITY,
              [build](Path1Rig& r) {
                auto active = std::make_shared<fault::Signal>(build + "g_split.active1_q");
                return live_flip(r, build + "g_split.addr1_q", 0, 40, [=] { return active->bit(0); });
              });
});
Register r_tree_capture_core0("fault_path1_tree_capture_core0_sign", [](Env& env) {
  const std::string build = kDut + ".u_tree.u_sign.u_build.";
  path1_upset(env, "bit 0 of core 0's capture word count in cel_tree's SeedLeaves flipped", CEL_ALARM_PARITY,
              [build](Path1Rig& r) {
                auto active = std::make_shared<fault::Signal>(build + "cap_active_q");
                auto merkle = std::make_shared<fault::Signal>(build + "merkle_q");
                return live_flip(r, build + "cap_word_q", 0, 40,
                                 [=] { return active->bit(0) && !merkle->bit(0); });
              });
});

// ARITHMETIC

// The v buffer copy of result slot 2 or 3, slots that only the two-path
// build has, flipped while the slot holds a result of AR_COMMIT or
// AR_RESPONSE_STORED.
Register r_arith_slot_v("fault_path1_arith_slot_v_sign", [](Env& env) {
  const std::string slots = kDut + ".u_arith.u_slots.";
  path1_upset(env, "bit 0 of the v buffer copy of a result slot of cel_arith flipped", CEL_ALARM_SRAM_DED,
              [slots](Path1Rig& r) -> std::function<bool()> {
                auto busy = std::make_shared<fault::Signal>(slots + "busy_q");
                auto complete = std::make_shared<fault::Signal>(slots + "complete_q");
                auto ready = std::make_shared<fault::Signal>(slots + "ready_q");
                auto has_v = std::make_shared<fault::Signal>(slots + "has_v_q");
                auto buffers = std::make_shared<fault::Signal>(slots + "g_buffer.buffer_q");
                auto seen = std::make_shared<unsigned>(0);
                Env* envp = &r.env;
                return [=] {
                  uint32_t held = (busy->get()[0] | complete->get()[0] | ready->get()[0]) & has_v->get()[0];
                  int slot = (held >> 2) & 1u ? 2 : ((held >> 3) & 1u ? 3 : -1);
                  if (slot < 0 || ++*seen < 600) return false;
                  unsigned bit = static_cast<unsigned>(slot) * 2;
                  std::string before = fault::hex(buffers->get());
                  buffers->flip(bit);
                  envp->dut()->eval();
                  std::printf("[%" PRIu64 "] flipped bit %u (slot %d) of %s (was %s)\n", envp->cycle, bit, slot,
                              buffers->name().c_str(), before.c_str());
                  return true;
                };
              });
});

// TREE CORES RECORD

// The cores of the running tree command (which holding buffer a capture reads,
// which fast-forward register is written, and their parity), each flipped
// between jobs. The tree's parity flag takes the abort with no job, which
// restores the register: a corrected upset, counted once in CORR_COUNT with no
// alarm and the key kept. A SIGN with verify after sign and a VERIFY after it
// match the model with no alarm.
Register r_tree_cores_idle("fault_path1_tree_cores_idle", [](Env& env) {
  if (env.paths() != 2)
    throw Fatal("fault_path1_tree_cores_idle: runs in the paths2 build only, this build has " +
                std::to_string(env.paths()) + " path");
  const std::string cores = kDut + ".u_tree.g_two_paths.u_cores.";
  Path1Rig r(env);
  r.keygen(0, Status::kOk, "KEYGEN into slot 0");
  ring_and_drain(env);
  unsigned n = 0;
  for (const char* reg : {"run_core_q", "ff_core_q", "core_parity_q"}) {
    std::string what = std::string("cel_tree's ") + reg + " flipped between jobs";
    expect_slots(env, 1u, what + ": before the upset");
    env.write(CEL_REG_CORR_COUNT, 0);

    fault::Signal flop(cores + reg);
    flop.flip(0);
    env.dut()->eval();
    std::printf("[%" PRIu64 "] flipped %s\n", env.cycle, flop.name().c_str());
    env.run(50);
    expect_no_alarm(env, what);
    expect_slots(env, 1u, what);
    uint32_t count = env.read(CEL_REG_CORR_COUNT);
    env.check(count == 1, what + ": CORR_COUNT " + std::to_string(count) + ", expected 1");

    Bytes msg = cel::test_bytes(env.seed * 10 + 64 + n, 57);
    Bytes want = r.model_sig(msg);
    Job job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
    Expect e = expect_status(Status::kOk, what + ": SIGN with verify after sign behind it", r.d.sig_bytes);
    uint64_t addr = job.sig_addr;
    Env* envp = &env;
    e.check = [envp, addr, want, what] {
      envp->check(envp->mem.read(addr, want.size()) == want, what + ": signature differs from the model");
    };
    env.post(job, e);
    SignedMsg s = r.message(env.seed * 10 + 70 + n, 45);
    env.verify_job(0, 0, s.msg, s.sig, Status::kOk, what + ": VERIFY");
    ring_and_drain(env);
    expect_no_alarm(env, what + ": jobs after the upset");
    expect_slots(env, 1u, what + ": after the jobs");
    ++n;
  }
});

#endif

}  // namespace
}  // namespace tb
