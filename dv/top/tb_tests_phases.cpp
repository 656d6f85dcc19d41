// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <memory>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

// job phases in the order of cel_cover's phase_e
enum class Phase : uint32_t { kIdle, kStart, kExpand, kRounds, kChallenges, kOutput, kVerify };

const char* phase_name(Phase p) {
  static const char* const names[] = {"idle", "start checks", "expansion", "round loops",
                                      "challenges", "output writes", "verify after sign"};
  return names[static_cast<uint32_t>(p)];
}

// The watchdog waits 65,536 cycles, which the instrumented coverage build
// runs in more than the usual wall-clock limit on a loaded machine.
const double kWatchdogWall = 400.0;

// BENCH

struct Bench : FaultBench {
  explicit Bench(Env& e) : FaultBench(e, cel::test_set("tiny-r-t128"), 41) {}

  void keygen(unsigned slot, const std::string& what) { FaultBench::keygen(slot, Status::kOk, what); }

  // a SIGN with verify after sign over a buffer filled with a pattern that holds no zero byte
  struct SignRun {
    Job job;
    Bytes before, want;
    size_t writes_from = 0;
  };
  SignRun post_sign(unsigned slot, Status status, uint64_t msg_seed, const std::string& what) {
    SignRun run;
    Bytes msg = cel::test_bytes(msg_seed, 211);
    run.job = plain_job(env, CEL_OP_SIGN, 0, slot);
    run.job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
    run.job.msg_addr = env.place(msg);
    run.job.msg_len = static_cast<uint32_t>(msg.size());
    run.job.sig_len = d.sig_bytes + 13;
    run.before.resize(run.job.sig_len);
    for (size_t j = 0; j < run.before.size(); ++j) run.before[j] = static_cast<uint8_t>(0x81 + 37 * j) | 0x01;
    run.job.sig_addr = env.place(run.before);
    run.want = cel::sign(ps, key, sign_seed(), sign_salt(), msg);
    run.writes_from = env.mem.write_log.size();
    Expect e = expect_status(status, what, status == Status::kOk ? d.sig_bytes : 0);
    if (status == Status::kOk) {
      Env* envp = &env;
      SignRun copy = run;
      e.check = [envp, copy, what] {
        Bytes got = envp->mem.read(copy.job.sig_addr, copy.job.sig_len);
        envp->check(std::equal(copy.want.begin(), copy.want.end(), got.begin()),
                    what + ": signature differs from the model");
        envp->check(std::equal(got.begin() + copy.want.size(), got.end(), copy.before.begin() + copy.want.size()),
                    what + ": bytes past sig_bytes changed");
      };
    }
    env.post(run.job, e);
    return run;
  }
};

// CHECKS

// Every byte the engine wrote into the buffer is zero again, every other byte
// is as it was, and nothing was written outside the buffer.
void expect_no_signature(Env& env, const Bench::SignRun& run, const std::string& what) {
  Bytes now = env.mem.read(run.job.sig_addr, run.job.sig_len);
  std::vector<bool> written(run.job.sig_len, false);
  size_t stray = 0;
  for (size_t j = run.writes_from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    if (wb.id != 1) continue;
    for (size_t k = 0; k < wb.strobe.size(); ++k) {
      if (!wb.strobe[k]) continue;
      uint64_t a = wb.addr + k;
      if (a < run.job.sig_addr || a >= run.job.sig_addr + run.job.sig_len)
        ++stray;
      else
        written[a - run.job.sig_addr] = true;
    }
  }
  size_t nonzero = 0, changed = 0, wrote = 0;
  for (size_t j = 0; j < now.size(); ++j) {
    if (written[j]) {
      ++wrote;
      nonzero += now[j] != 0;
    } else {
      changed += now[j] != run.before[j];
    }
  }
  env.check(stray == 0, what + ": " + std::to_string(stray) + " bytes written outside the signature buffer");
  env.check(nonzero == 0, what + ": " + std::to_string(nonzero) + " written bytes not zero after the FAULT");
  env.check(changed == 0, what + ": " + std::to_string(changed) + " bytes changed that the engine never wrote");
  std::printf("%s: %zu of %u buffer bytes written, all zero again\n", what.c_str(), wrote, run.job.sig_len);
}

// The coverage build binds cel_cover into the harness, and its alarm phase
// is the phase cg_fault samples; the plain fault build has no such scope.
void expect_cover_phase(Env& env, Phase want, const std::string& what) {
  std::unique_ptr<fault::Signal> phase;
  try {
    phase = std::make_unique<fault::Signal>("cel_top_tb.u_cover.alarm_phase");
  } catch (const std::exception&) {
    std::printf("%s: no cover module in this build, the phase is not read back\n", what.c_str());
    return;
  }
  auto got = static_cast<Phase>(phase->get()[0]);
  std::printf("%s: the cover points see the alarm in %s\n", what.c_str(), phase_name(got));
  env.check(got == want, what + ": the alarm rose in " + phase_name(got) + ", aimed at " + phase_name(want));
}

// The ring runs on: a KEYGEN into slot 1, a SIGN with verify after sign
// under it unless the run is short, and a VERIFY, each as the model says.
void expect_next_jobs(Bench& b, const std::string& what, bool short_run = false) {
  Env& env = b.env;
  b.keygen(1, what + ": next KEYGEN");
  if (!short_run) b.post_sign(1, Status::kOk, env.seed * 10 + 3, what + ": next SIGN");
  SignedMsg s = sign_for(b.ps, b.key, env.seed * 10 + 4, 45);
  env.verify_job(0, 1, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": next jobs");
}

// INJECTION

// Job landmarks of a SIGN with verify after sign, seen from the sequencer's
// job port and loop state and from the bus: the take, the exits of its loops
// (first, second, body, verify and path loop) and its first signature write
// and first signature read.
class Landmarks {
 public:
  Landmarks(Env& env, const Bench::SignRun& run)
      : env_(env),
        valid_(kDut + ".u_seq.job_valid_i"),
        ready_(kDut + ".u_seq.job_ready_o"),
        loop_(kDut + ".u_seq.loop_q"),
        sig_lo_(run.job.sig_addr),
        sig_hi_(run.job.sig_addr + run.job.sig_len) {}

  void poll() {
    if (!taken && valid_.bit(0) && ready_.bit(0)) {
      taken = env_.cycle;
      outside_ = loop_.get()[0];
      last_loop_ = outside_;
      ar_from_ = env_.mem.ar_log.size();
      write_from_ = env_.mem.write_log.size();
    }
    if (!taken) return;
    uint32_t loop = loop_.get()[0];
    if (loop != last_loop_ && loop == outside_) loop_exit.push_back(env_.cycle);
    last_loop_ = loop;
    if (!first_write)
      for (size_t j = write_from_; j < env_.mem.write_log.size(); ++j)
        if (env_.mem.write_log[j].id == 1 && env_.mem.write_log[j].aw_cycle > taken) first_write = env_.cycle;
    if (!first_read)
      for (size_t j = ar_from_; j < env_.mem.ar_log.size(); ++j) {
        const ReadBurst& rb = env_.mem.ar_log[j];
        if (rb.id == 1 && rb.addr < sig_hi_ && rb.addr + 8ull * (rb.len + 1) > sig_lo_) first_read = env_.cycle;
      }
  }

  uint64_t taken = 0;
  std::vector<uint64_t> loop_exit;
  uint64_t first_write = 0, first_read = 0;

 private:
  Env& env_;
  fault::Signal valid_, ready_, loop_;
  uint64_t sig_lo_, sig_hi_;
  uint32_t outside_ = 0, last_loop_ = 0;
  size_t ar_from_ = 0, write_from_ = 0;
};

// The cycle from which an upset lies in the phase, from the landmarks: the
// expansion runs from a few cycles after the take to the first loop, the
// challenges after the second loop (chall2 and the wait for every unit before
// the header write), the output writes from the header write to the verify
// after sign, and that check from the signature's read back to the path seeds.
uint64_t phase_start(const Landmarks& m, Phase p) {
  switch (p) {
    case Phase::kExpand:
      return m.taken ? m.taken + 30 : 0;
    case Phase::kChallenges:
      return m.loop_exit.size() >= 2 ? m.loop_exit[1] + 40 : 0;
    case Phase::kOutput:
      return m.first_write ? m.first_write + 60 : 0;
    case Phase::kVerify:
      return m.first_read ? m.first_read + 60 : 0;
    default:
      throw Fatal("no landmark for the phase");
  }
}

enum class Upset {
  kState,     // a job state bit: ILLEGAL_STATE
  kKeccak,    // a shadow Keccak state bit while the two run in lockstep: KECCAK
  kCount,     // a scoreboard count bit: PARITY
  kWatchdog,  // a scoreboard count raised with its parity bit, so a wait never ends: WATCHDOG
};

// One upset of the kind, in the first cycle from `from()` on where it can land.
class Injector {
 public:
  Injector(Env& env, Upset kind, std::function<uint64_t()> from)
      : env_(env),
        kind_(kind),
        from_(std::move(from)),
        lockstep_(kDut + ".u_shake.lockstep_q"),
        perm_(kDut + ".u_shake.u_ctrl.perm_q"),
        perm_cycle_(kDut + ".u_shake.u_ctrl.cycle_q"),
        count_(kDut + ".u_seq.u_board.count_q") {}

  void poll() {
    if (fired_) return;
    uint64_t from = from_();
    if (!from || env_.cycle < from) return;
    std::string name;
    std::vector<unsigned> bits;
    int unit = -1;
    switch (kind_) {
      case Upset::kState:
        name = kDut + ".u_seq.state_q";
        bits = {3};
        break;
      case Upset::kKeccak:
        // Core 0's state is read, not a count of lockstep cycles: the third cycle of a
        // permutation in lockstep, so the shadow is part way through it. With two paths the
        // third lockstep cycle from the landmark falls before a new command's first permutation.
        if (!lockstep_.bit(0) || !perm_.bit(0) || perm_cycle_.get()[0] != 2) return;
        name = kDut + ".u_shake.u_shadow.state_q";
        bits = {1234};
        break;
      case Upset::kCount:
      case Upset::kWatchdog:
        bits = busy_count_bit(count_, kind_ == Upset::kWatchdog ? 1 : 0, &unit);
        if (bits.empty()) return;
        name = count_.name();
        break;
    }
    fault::Signal target(name);
    std::string before = target.width() <= 64 ? fault::hex(target.get()) : "wide";
    for (unsigned b : bits) target.flip(b);
    if (kind_ == Upset::kWatchdog) fault::Signal(kDut + ".u_seq.u_board.parity_q").flip(static_cast<unsigned>(unit));
    env_.dut()->eval();
    fired_ = true;
    std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s)%s\n", env_.cycle, bits[0], name.c_str(), before.c_str(),
                kind_ == Upset::kWatchdog ? " with its parity bit" : "");
  }
  bool fired() const { return fired_; }

 private:
  Env& env_;
  Upset kind_;
  std::function<uint64_t()> from_;
  fault::Signal lockstep_, perm_, perm_cycle_, count_;
  bool fired_ = false;
};

uint32_t cause_of(Upset kind) {
  switch (kind) {
    case Upset::kState:
      return CEL_ALARM_ILLEGAL_STATE;
    case Upset::kKeccak:
      return CEL_ALARM_KECCAK;
    case Upset::kCount:
      return CEL_ALARM_PARITY;
    case Upset::kWatchdog:
      return CEL_ALARM_WATCHDOG;
  }
  return 0;
}

// UPSETS IN A SIGN

// KEYGEN into slot 0 and a key imported into slot 3, then a SIGN with verify
// after sign on slot 0 with the upset aimed at the phase. The SIGN must end
// FAULT with zero output bytes and no signature byte left, with the cause
// bit, its slot erased and slot 3 kept, its working memory cleared, and the
// ring must go on.
void sign_phase(Env& env, Upset kind, Phase phase, const std::string& what) {
  if (kind == Upset::kWatchdog) env.wall_limit = std::max(env.wall_limit, kWatchdogWall);
  Bench b(env);
  b.keygen(0, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 5);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);

  Bench::SignRun run = b.post_sign(0, Status::kFault, env.seed * 10 + 6, "SIGN with " + what);
  Landmarks marks(env, run);
  Injector upset(env, kind, [&] { return phase_start(marks, phase); });
  env.hooks.push_back([&] {
    marks.poll();
    upset.poll();
  });
  env.doorbell();
  try {
    env.drain();
  } catch (...) {
    env.hooks.pop_back();
    throw;
  }
  env.hooks.pop_back();
  env.check(upset.fired(), what + ": the upset never landed in " + phase_name(phase));

  expect_cover_phase(env, phase, what);
  expect_no_signature(env, run, what);
  expect_alarm(env, cause_of(kind), what);
  expect_slots(env, 1u << 3, what);
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), what + ": a presign is parked");
  expect_cleared(b, what);
  expect_next_jobs(b, what, kind == Upset::kWatchdog);
}

Register r_state_expand("fault_phase_state_expand_sign", [](Env& env) {
  sign_phase(env, Upset::kState, Phase::kExpand, "a job state bit flipped in the expansion");
});
Register r_state_challenges("fault_phase_state_challenges_sign", [](Env& env) {
  sign_phase(env, Upset::kState, Phase::kChallenges, "a job state bit flipped in the challenges");
});
Register r_state_verify("fault_phase_state_verify_sign", [](Env& env) {
  sign_phase(env, Upset::kState, Phase::kVerify, "a job state bit flipped in verify after sign");
});
Register r_keccak_challenges("fault_phase_keccak_challenges_sign", [](Env& env) {
  sign_phase(env, Upset::kKeccak, Phase::kChallenges, "a shadow Keccak bit flipped in the challenges");
});
Register r_keccak_output("fault_phase_keccak_output_sign", [](Env& env) {
  sign_phase(env, Upset::kKeccak, Phase::kOutput, "a shadow Keccak bit flipped in the output writes");
});
Register r_keccak_verify("fault_phase_keccak_verify_sign", [](Env& env) {
  sign_phase(env, Upset::kKeccak, Phase::kVerify, "a shadow Keccak bit flipped in verify after sign");
});
Register r_count_challenges("fault_phase_parity_challenges_sign", [](Env& env) {
  sign_phase(env, Upset::kCount, Phase::kChallenges, "a scoreboard count bit flipped in the challenges");
});
Register r_watchdog_challenges("fault_phase_watchdog_challenges_sign", [](Env& env) {
  sign_phase(env, Upset::kWatchdog, Phase::kChallenges, "a unit's count raised with its parity in the challenges");
});
Register r_watchdog_output("fault_phase_watchdog_output_sign", [](Env& env) {
  sign_phase(env, Upset::kWatchdog, Phase::kOutput, "a unit's count raised with its parity in the output writes");
});
Register r_watchdog_verify("fault_phase_watchdog_verify_sign", [](Env& env) {
  sign_phase(env, Upset::kWatchdog, Phase::kVerify, "a unit's count raised with its parity in verify after sign");
});

// UPSETS BETWEEN JOBS

// A key in slot 0, a key imported into slot 3 and a PRESIGN of slot 0 parked,
// then the engine idle for longer than the cover points tie an alarm to the
// job before it.
void idle_bench(Bench& b) {
  Env& env = b.env;
  b.keygen(0, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 7);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN"));
  ring_and_drain(env);
  env.check(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED, "no presign parked after the PRESIGN");
  expect_slots(env, 1u | 1u << 3, "before the upset");
  env.run(200);
}

// A fault outside a job from a check other than the key slots': no bus
// request and no completion follows it, every key is kept, the presign is
// discarded and its working memory scrubbed, and the ring goes on.
void expect_outside(Bench& b, size_t reads, size_t writes, size_t completions, uint32_t cause, const std::string& what,
                    bool short_run = false) {
  Env& env = b.env;
  env.check(env.mem.ar_log.size() == reads && env.mem.write_log.size() == writes,
            what + ": the engine went to the bus with no job");
  env.check(env.completions.size() == completions, what + ": a completion was written with no job");
  expect_cover_phase(env, Phase::kIdle, what);
  expect_alarm(env, cause, what);
  expect_slots(env, 1u | 1u << 3, what);
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), what + ": the presign is still parked");
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 200000, what + ": STATUS.IDLE");
  expect_cleared(b, what);
  expect_next_jobs(b, what, short_run);
}

// The job state flipped in two bits while no job is held, two bits from the
// idle code and so no correction: an illegal state outside a job. One bit is
// corrected, as corr_idle_seq_state shows.
Register r_idle_state("fault_idle_state", [](Env& env) {
  Bench b(env);
  idle_bench(b);
  size_t reads = env.mem.ar_log.size(), writes = env.mem.write_log.size(), completions = env.completions.size();
  fault::Signal state(kDut + ".u_seq.state_q");
  std::string before = fault::hex(state.get());
  state.flip(3);
  state.flip(5);
  env.dut()->eval();
  std::printf("[%" PRIu64 "] flipped bits 3 and 5 of %s (was %s) while idle\n", env.cycle, state.name().c_str(),
              before.c_str());
  env.run(400);
  expect_outside(b, reads, writes, completions, CEL_ALARM_ILLEGAL_STATE, "job state upset while idle");
});

// The sponge's lockstep flag set while idle, after a VERIFY left the main and
// shadow states apart. The flag carries parity checked in every cycle, and
// between jobs the parity flag takes an abort of the units with no job, which
// clears the lockstep flag: a corrected upset with no alarm, every key and the
// presign kept.
Register r_idle_lockstep("fault_idle_lockstep", [](Env& env) {
  Bench b(env);
  idle_bench(b);
  SignedMsg s = sign_for(b.ps, b.key, env.seed * 10 + 8, 60);
  env.verify_job(0, 0, s.msg, s.sig, Status::kOk, "VERIFY before the upset");
  ring_and_drain(env);
  env.run(200);
  env.write(CEL_REG_CORR_COUNT, 0);
  const std::string what = "lockstep flag upset while idle";
  size_t reads = env.mem.ar_log.size(), writes = env.mem.write_log.size(), completions = env.completions.size();
  fault::Signal lockstep(kDut + ".u_shake.u_ctrl.lockstep_q");
  lockstep.flip(0);
  env.dut()->eval();
  std::printf("[%" PRIu64 "] flipped %s while idle\n", env.cycle, lockstep.name().c_str());
  env.run(400);
  env.check(env.mem.ar_log.size() == reads && env.mem.write_log.size() == writes,
            what + ": the engine went to the bus with no job");
  env.check(env.completions.size() == completions, what + ": a completion was written with no job");
  env.check(lockstep.zero(), what + ": the lockstep flag is still set");
  expect_no_alarm(env, what);
  expect_slots(env, 1u | 1u << 3, what);
  env.check(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED, what + ": the presign was discarded");
  uint32_t count = env.read(CEL_REG_CORR_COUNT);
  env.check(count == 1, what + ": CORR_COUNT " + std::to_string(count) + ", expected 1");
  expect_next_jobs(b, what);
});

// A load of the bound set discards the parked presign, and the scrub of its
// working memory runs with no job. A count raised with its parity there
// stops the scrub's wait until the watchdog ends it.
Register r_idle_scrub("fault_idle_scrub_watchdog", [](Env& env) {
  env.wall_limit = std::max(env.wall_limit, kWatchdogWall);
  Bench b(env);
  idle_bench(b);
  fault::Signal state(kDut + ".u_seq.state_q");
  uint32_t idle_state = state.get()[0];
  size_t reads = env.mem.ar_log.size(), writes = env.mem.write_log.size(), completions = env.completions.size();
  bool scrub = false;
  Injector upset(env, Upset::kWatchdog, [&] {
    scrub = scrub || state.get()[0] != idle_state;
    return scrub ? env.cycle : 0;
  });
  env.hooks.push_back([&] { upset.poll(); });
  env.stage_set(b.ps);
  env.write(CEL_REG_PS_LOAD, 0);
  env.wait_until([&] { return upset.fired(); }, 20000, "an upset in the scrub");
  env.hooks.pop_back();
  env.wait_until([&] { return env.dut()->alarm_o != 0; }, 80000, "the watchdog in the scrub");
  env.check(env.finish_load(0, &b.ps) == cel::LoadResult::kOk, "reload of set 0");
  expect_outside(b, reads, writes, completions, CEL_ALARM_WATCHDOG, "watchdog in the scrub", true);
});

// The lifecycle input moved from TEST to an invalid value while idle, and back.
Register r_idle_lc("fault_idle_lifecycle_invalid", [](Env& env) {
  Bench b(env);
  idle_bench(b);
  size_t reads = env.mem.ar_log.size(), writes = env.mem.write_log.size(), completions = env.completions.size();
  env.lc_state = 0x00;
  env.run(50);
  env.check(env.mem.ar_log.size() == reads && env.mem.write_log.size() == writes && env.completions.size() == completions,
            "the engine went to the bus after the lifecycle change");
  expect_cover_phase(env, Phase::kIdle, "TEST to an invalid lifecycle while idle");
  expect_alarm(env, CEL_ALARM_LC_CHANGE | CEL_ALARM_LC_INVALID, "TEST to an invalid lifecycle while idle");
  expect_slots(env, 0, "TEST to an invalid lifecycle while idle");
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), "the presign is still parked after the change");
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 20000, "STATUS.IDLE after the scrub");
  expect_cleared(b, "TEST to an invalid lifecycle while idle");
  env.lc_state = CEL_LC_TEST;
  env.run(50);
  expect_alarm(env, CEL_ALARM_LC_CHANGE, "back to TEST");
  set_test_seeds(env, b.seed, b.salt);
  expect_next_jobs(b, "after the invalid lifecycle");
});

}  // namespace
}  // namespace tb

#endif
