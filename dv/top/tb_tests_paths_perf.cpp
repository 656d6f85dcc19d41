#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <type_traits>
#include <utility>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

// CORE 1 PROBES

// The testbench of a one-path revision has no outputs for core 1, so they are
// looked up when the harness is compiled. A run told +paths=2 fails without them.
template <typename T, typename = void>
struct HasCore1 : std::false_type {};
template <typename T>
struct HasCore1<T, std::void_t<decltype(std::declval<T&>().shake1_busy_o), decltype(std::declval<T&>().seq_shake1_issue_o),
                               decltype(std::declval<T&>().seq_shake1_done_o)>> : std::true_type {};

template <typename T, typename = void>
struct HasPathsOutput : std::false_type {};
template <typename T>
struct HasPathsOutput<T, std::void_t<decltype(std::declval<T&>().paths_o)>> : std::true_type {};

// the testbench's own PATHS, 0 where it does not report it
template <typename T>
unsigned build_paths(T& dut) {
  if constexpr (HasPathsOutput<T>::value) return dut.paths_o;
  return 0;
}

struct Core1Sample {
  bool busy = false, issue = false, done = false;
};

template <typename T>
Core1Sample core1(T& dut) {
  Core1Sample s;
  if constexpr (HasCore1<T>::value) {
    s.busy = dut.shake1_busy_o;
    s.issue = dut.seq_shake1_issue_o;
    s.done = dut.seq_shake1_done_o;
  }
  return s;
}

// one cycle of the job, as seen on the probes
enum ProbeBit : uint8_t {
  kBusy0 = 1,
  kPerm0 = 2,
  kIssue0 = 4,
  kDone0 = 8,
  kBusy1 = 16,
  kIssue1 = 32,
  kDone1 = 64,
  kLoop = 128
};

unsigned plusarg_value(Env& env, const char* name, bool* given) {
  std::string match = env.dut()->contextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name + "=";
  *given = !match.empty();
  if (match.empty()) return 0;
  if (match.compare(0, prefix.size(), prefix) != 0) throw Fatal("malformed plusarg " + match);
  return static_cast<unsigned>(std::strtoul(match.c_str() + prefix.size(), nullptr, 0));
}

// Records the probes of every cycle from the doorbell to the completion write.
struct JobProfile {
  std::vector<uint8_t> cycles;
  uint64_t doorbell = 0, total = 0;
};

JobProfile run_profiled(Env& env, uint64_t timeout) {
  JobProfile p;
  size_t before = env.completions.size();
  env.hooks.push_back([&] {
    Vcel_top_tb* dut = env.dut();
    Core1Sample c1 = core1(*dut);
    uint8_t bits = 0;
    bits |= dut->shake_busy_o ? kBusy0 : 0;
    bits |= dut->shake_perm_o ? kPerm0 : 0;
    bits |= dut->seq_shake_issue_o ? kIssue0 : 0;
    bits |= dut->seq_shake_done_o ? kDone0 : 0;
    bits |= c1.busy ? kBusy1 : 0;
    bits |= c1.issue ? kIssue1 : 0;
    bits |= c1.done ? kDone1 : 0;
    bits |= dut->seq_loop_o ? kLoop : 0;
    p.cycles.push_back(bits);
  });
  p.doorbell = env.cycle;
  env.doorbell();
  env.drain(timeout);
  env.hooks.pop_back();
  if (env.completions.size() == before) throw Fatal("the job under the probes never completed");
  p.total = env.completions.back().aw_cycle - p.doorbell;
  if (p.cycles.size() > p.total) p.cycles.resize(p.total);
  return p;
}

uint64_t count(const JobProfile& p, uint8_t bit, size_t from, size_t to) {
  uint64_t n = 0;
  for (size_t c = from; c < to && c < p.cycles.size(); ++c) n += (p.cycles[c] & bit) != 0;
  return n;
}

// ROUND LOOP WINDOWS

// A SIGN without verify after sign runs four loops: the first and second
// round loops, then the body and path loops. A round loop is measured from
// its loop start until each core has reported done on the sponge commands
// that the sequencer issues after the loop state to finish the loop's last
// pair (or last round, with one path):
//  * first loop, core 0: one, the cmt_0 hash of the pair's path-0 round;
//    core 1: one, the cmt_0 hash of its path-1 round, if the pair has one;
//  * second loop, core 0: one per round of the last pair, the absorbs of its
//    y into context 1; core 1: none, its last regeneration feeds y[t - 1].
// With one path this is the window of the SHAKE-busy tests.
struct Window {
  size_t start = 0, state_end = 0, end = 0;  // cycles from the doorbell, end inclusive
  uint64_t cycles = 0, tail = 0, busy0 = 0, perm0 = 0, busy1 = 0;
};

// the cycle in which a core's done count reaches its issue count at the
// `commands`-th issue from cycle `from` on; `from - 1` when nothing is owed
size_t tail_end(const JobProfile& p, size_t from, unsigned commands, uint8_t issue_bit, uint8_t done_bit) {
  if (commands == 0) return from - 1;
  uint64_t issued = count(p, issue_bit, 0, from), done = count(p, done_bit, 0, from);
  uint64_t ticket = 0;
  unsigned seen = 0;
  for (size_t c = from; c < p.cycles.size(); ++c) {
    if (p.cycles[c] & issue_bit) {
      ++issued;
      if (++seen == commands) ticket = issued;
    }
    done += (p.cycles[c] & done_bit) != 0;
    if (ticket && done >= ticket) return c;
  }
  return p.cycles.size();
}

std::vector<std::pair<size_t, size_t>> loop_states(const JobProfile& p) {
  std::vector<std::pair<size_t, size_t>> out;
  for (size_t c = 0; c < p.cycles.size(); ++c) {
    bool on = p.cycles[c] & kLoop, was = c > 0 && (p.cycles[c - 1] & kLoop);
    if (on && !was) out.push_back({c, p.cycles.size()});
    if (!on && was) out.back().second = c;
  }
  return out;
}

// VERIFY AND SIGN ON ONE SET

struct Bench {
  Env& env;
  const ParamSet& ps;
  Derived d;
  unsigned paths = 1, lanes = 0;
  Key key;
  Bytes seed = cel::test_input("sign_tests.seed");
  Bytes salt = cel::test_input("sign_tests.salt");
  Bench(Env& e, const ParamSet& p) : env(e), ps(p), d(cel::derive(p)) {}
  Bytes head(const Bytes& b, size_t len) const { return Bytes(b.begin(), b.begin() + len); }
};

void setup(Bench& b) {
  Env& env = b.env;
  env.boot();
  env.check(env.load_set(0, b.ps) == cel::LoadResult::kOk, "load of " + b.ps.name);
  env.ring_setup(16);
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t word_seed = 0, word_salt = 0;
    for (unsigned k = 0; k < 4; ++k) {
      word_seed |= static_cast<uint32_t>(b.seed[4 * j + k]) << (8 * k);
      word_salt |= static_cast<uint32_t>(b.salt[4 * j + k]) << (8 * k);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), word_seed), "TEST_SEED write");
    env.check(!env.write(CEL_REG_TEST_SALT(j), word_salt), "TEST_SALT write");
  }
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);

  b.key = cel::keygen(b.ps, b.head(b.seed, 2 * b.d.lb));
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, 0);
  job.pk_addr = env.alloc(b.d.pk_bytes);
  job.pk_len = b.d.pk_bytes;
  Expect e = expect_status(Status::kOk, "KEYGEN from the test seeds", b.d.pk_bytes);
  uint64_t addr = job.pk_addr;
  Bytes pk = b.key.pk;
  Env* envp = &env;
  e.check = [envp, addr, pk] { envp->check(envp->mem.read(addr, pk.size()) == pk, "public key differs from the model"); };
  env.post(job, e);
  ring_and_drain(env);
}

// Cycles, core busy and the window bounds of Sign's two round loops, the
// SIGN checked byte for byte against the model.
struct SignTotals {
  uint64_t cycles = 0, commands0 = 0, commands1 = 0;  // sponge commands the sequencer issued to each core
};

std::vector<Window> sign_loops(Bench& b, const Bytes& msg, const Bytes& want, SignTotals* total) {
  Env& env = b.env;
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_len = b.d.sig_bytes;
  job.sig_addr = env.alloc(job.sig_len);
  Expect e = expect_status(Status::kOk, "SIGN under the loop probes", b.d.sig_bytes);
  uint64_t addr = job.sig_addr;
  Env* envp = &env;
  e.check = [envp, addr, want] {
    envp->check(envp->mem.read(addr, want.size()) == want, "SIGN under the loop probes: signature differs from the model");
  };
  env.post(job, e);
  JobProfile p = run_profiled(env, 3000000);
  total->cycles = p.total;
  total->commands0 = count(p, kIssue0, 0, p.cycles.size());
  total->commands1 = count(p, kIssue1, 0, p.cycles.size());

  auto states = loop_states(p);
  env.check(states.size() == 4, b.ps.name + ": the SIGN ran " + std::to_string(states.size()) + " loops, not 4");
  if (states.size() < 3) throw Fatal(b.ps.name + ": no round loops to measure");

  unsigned t = b.ps.t;
  unsigned last_pair = b.paths == 2 && t % 2 == 0 ? 2 : 1;
  std::vector<Window> loops;
  for (size_t k = 0; k < 2; ++k) {
    Window w;
    w.start = states[k].first;
    w.state_end = states[k].second;
    unsigned core0 = k == 0 ? 1 : last_pair, core1 = k == 0 && last_pair == 2 ? 1 : 0;
    size_t end0 = tail_end(p, w.state_end, core0, kIssue0, kDone0);
    size_t end1 = tail_end(p, w.state_end, core1, kIssue1, kDone1);
    w.end = std::max(end0, end1);
    size_t next = states[k + 1].first;
    env.check(w.end < next, b.ps.name + ": the last sponge command of round loop " + std::to_string(k + 1) +
                                " was not done before the next loop");
    w.end = std::min(w.end, next - 1);
    w.cycles = w.end + 1 - w.start;
    w.tail = w.end + 1 - w.state_end;
    w.busy0 = count(p, kBusy0, w.start, w.end + 1);
    w.perm0 = count(p, kPerm0, w.start, w.end + 1);
    w.busy1 = count(p, kBusy1, w.start, w.end + 1);
    loops.push_back(w);
  }

  // core 1 has no SIGN work outside the two round loops
  uint64_t busy1 = count(p, kBusy1, 0, p.cycles.size());
  uint64_t inside = loops[0].busy1 + loops[1].busy1;
  env.check(busy1 == inside, b.ps.name + ": core 1 busy in " + std::to_string(busy1 - inside) +
                                 " cycles of the SIGN outside its round loops");
  if (b.paths == 2)
    for (size_t k = 0; k < 2; ++k)
      env.check(loops[k].busy1 > 0, b.ps.name + ": core 1 never busy in round loop " + std::to_string(k + 1) +
                                        " of a two-path build");
  if (b.paths == 1) env.check(busy1 == 0, b.ps.name + ": core 1 busy in a one-path build");
  return loops;
}

void print_figure(const Bench& b, const char* figure, uint64_t cycles, const std::string& rest) {
  std::printf("PATHS_FIGURE set=%s paths=%u lanes=%u figure=%s cycles=%" PRIu64 "%s\n", b.ps.name.c_str(), b.paths,
              b.lanes, figure, cycles, rest.c_str());
}

std::string field(const char* name, uint64_t value) { return std::string(" ") + name + "=" + std::to_string(value); }

// Cycle figures of one set in whichever build runs it: Sign's two round
// loops, the whole SIGN and a whole VERIFY of the engine's signature, with
// the busy cycles of each core. The build's PATHS comes as +paths, checked
// against the testbench's paths_o where it has one, and LANES is read from
// HWCFG.
void paths_perf(Env& env, const ParamSet& ps) {
  env.cycle_limit = 5000000;
  env.wall_limit = std::max(env.wall_limit, 3600.0);
  Bench b(env, ps);
  bool given = false;
  b.paths = plusarg_value(env, "paths", &given);
  if (!given || (b.paths != 1 && b.paths != 2)) throw Fatal("the build's PATHS must be given as +paths=1 or +paths=2");
  if (b.paths == 2 && !HasCore1<Vcel_top_tb>::value)
    throw Fatal("the testbench has no core 1 probes (shake1_busy_o, seq_shake1_issue_o, seq_shake1_done_o)");
  setup(b);
  unsigned reported = build_paths(*env.dut());
  if (reported && reported != b.paths)
    throw Fatal("+paths=" + std::to_string(b.paths) + " in a build with PATHS = " + std::to_string(reported));
  b.lanes = env.read(CEL_REG_HWCFG) >> CEL_HWCFG_LANES_SHIFT & CEL_HWCFG_LANES_MASK;
  bool lanes_given = false;
  unsigned lanes = plusarg_value(env, "lanes", &lanes_given);
  if (lanes_given) env.check(b.lanes == lanes, "HWCFG.LANES " + std::to_string(b.lanes) + ", build " + std::to_string(lanes));

  Bytes msg = cel::test_bytes(990, 100);
  Bytes sig = cel::sign(ps, b.key, b.head(b.seed, b.d.lb), b.head(b.salt, 2 * b.d.lb), msg);
  env.check(cel::verify(ps, b.key.pk, msg, sig) == Status::kOk, ps.name + ": the model accepts its own signature");
  SignTotals sign;
  std::vector<Window> loops = sign_loops(b, msg, sig, &sign);

  // VERIFY of the same signature, alone on the ring
  env.verify_job(0, 0, msg, sig, Status::kOk, "VERIFY of the engine's signature");
  JobProfile v = run_profiled(env, 3000000);
  uint64_t verify_busy0 = count(v, kBusy0, 0, v.cycles.size()), verify_busy1 = count(v, kBusy1, 0, v.cycles.size());
  if (b.paths == 1) env.check(verify_busy1 == 0, ps.name + ": core 1 busy in the VERIFY of a one-path build");
  if (b.paths == 2) env.check(verify_busy1 > 0, ps.name + ": core 1 never busy in the VERIFY of a two-path build");

  const char* names[] = {"first_loop", "second_loop"};
  for (size_t k = 0; k < loops.size(); ++k) {
    const Window& w = loops[k];
    print_figure(b, names[k], w.cycles,
                 field("start", w.start) + field("tail", w.tail) + field("core0_busy", w.busy0) +
                     field("core0_perm", w.perm0) + field("core1_busy", w.busy1));
  }
  print_figure(b, "sign", sign.cycles, field("core0_commands", sign.commands0) + field("core1_commands", sign.commands1));
  print_figure(b, "verify", v.total, field("core0_busy", verify_busy0) + field("core1_busy", verify_busy1));
}

Register r_large_r("top_paths_perf_large_r", [](Env& env) { paths_perf(env, cel::test_set("large-r")); });
Register r_large_g("top_paths_perf_large_g", [](Env& env) { paths_perf(env, cel::test_set("large-g")); });
Register r_small("top_paths_perf_small_r_t256", [](Env& env) { paths_perf(env, cel::test_set("small-r-t256")); });

}  // namespace
}  // namespace tb
