// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <memory>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Key;
using cel::Status;

// cel_seq's job state JOB_RUN (D3 code 3)
const uint32_t kSeqRun = 0x1E;

// BENCH

// The fault bench with a key from the test seeds in slot 0 and another in slot 3.
struct Rig : FaultBench {
  Rig(Env& e, const std::string& set) : FaultBench(e, cel::test_set(set), 51) {
    keygen(0, Status::kOk, "KEYGEN into slot 0");
    env.import_pk(0, 3, other().pk, Status::kOk, "IMPORT_PK into slot 3");
    ring_and_drain(env);
    expect_slots(env, 1u | 1u << 3, "before the SIGN");
  }

  Key other() const { return key_for(ps, env.seed * 10 + 43); }

  // a SIGN with verify after sign, as the fault campaign runs it
  Job sign(const Bytes& msg) { return sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg); }
};

// An upset of one bit, made once in the first cycle from `after` cycles past
// the doorbell in which `when` holds.
struct Upset {
  std::string target;
  int word;
  unsigned bit;
  uint64_t after;
  std::function<bool()> when = [] { return true; };
  std::function<int()> pick_word;  // the word chosen at the flip, instead of `word`
};

// Runs one SIGN with the upset and returns the cycle of the flip from the doorbell, 0 if it never came.
uint64_t sign_with(Rig& r, const Upset& u, const Job& job, Expect e) {
  Env& env = r.env;
  env.post(job, e);
  uint64_t start = 0, flipped = 0;
  run_with(env, [&] {
    if (!start) start = env.cycle;
    if (flipped || env.cycle - start < u.after || !u.when()) return;
    int word = u.pick_word ? u.pick_word() : u.word;
    fault::Signal flop(u.target, word);
    std::string before = flop.width() <= 64 ? fault::hex(flop.get()) : "wide";
    flop.flip(u.bit);
    env.dut()->eval();
    flipped = env.cycle - start;
    std::printf("[%" PRIu64 "] %" PRIu64 " cycles after the doorbell, flipped bit %u of %s word %d (was %s)\n",
                env.cycle, flipped, u.bit, u.target.c_str(), word, before.c_str());
  });
  env.check(flipped != 0, "the upset of " + u.target + " was never made");
  return flipped;
}

// the ring runs on: a VERIFY under the key in slot 3 is accepted
void expect_next_verify(Rig& r, const std::string& what) {
  SignedMsg s = sign_for(r.ps, r.other(), r.env.seed * 10 + 44, 51);
  r.env.verify_job(0, 3, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(r.env);
  expect_no_alarm(r.env, what + ": next VERIFY");
}

// An upset of storage that holds nothing: the SIGN ends OK with the model's
// signature byte for byte, no alarm is raised and both slots keep their keys.
void empty_upset(Env& env, const std::string& set, const Upset& u, const std::string& what) {
  Rig r(env, set);
  Bytes msg = cel::test_bytes(env.seed * 10 + 45, 97);
  Job job = r.sign(msg);
  Bytes want = r.model_sig(msg);
  sign_with(r, u, job, expect_status(Status::kOk, "SIGN with " + what, r.d.sig_bytes));
  env.check(env.mem.read(job.sig_addr, want.size()) == want, what + ": signature differs from the model");
  Bytes tail = env.mem.read(job.sig_addr + r.d.sig_bytes, 16);
  env.check(std::all_of(tail.begin(), tail.end(), [](uint8_t x) { return x == 0xEE; }),
            what + ": bytes past sig_bytes written");
  expect_no_alarm(env, what);
  expect_slots(env, 1u | 1u << 3, what);
  expect_next_verify(r, what);
}

// WHEN

std::function<bool()> bit_is(const std::string& name, unsigned bit, bool value) {
  auto signal = std::make_shared<fault::Signal>(name);
  return [signal, bit, value] { return signal->bit(bit) == value; };
}

std::function<bool()> value_is(const std::string& name, uint32_t value) {
  auto signal = std::make_shared<fault::Signal>(name);
  return [signal, value] { return signal->get()[0] == value; };
}

std::function<bool()> all_of(std::vector<std::function<bool()>> conds) {
  return [conds] { return std::all_of(conds.begin(), conds.end(), [](const std::function<bool()>& c) { return c(); }); };
}

// the job runs and the SHAKE unit has finished at least `commands` commands
std::function<bool()> shake_idle_after(unsigned commands) {
  auto phase = std::make_shared<fault::Signal>(kDut + ".u_shake.u_ctrl.phase_q");
  auto state = std::make_shared<fault::Signal>(kDut + ".u_seq.state_q");
  auto seen = std::make_shared<unsigned>(0);
  auto busy = std::make_shared<bool>(false);
  return [=] {
    bool now = phase->get()[0] != 0;
    if (*busy && !now) ++*seen;
    *busy = now;
    return !now && *seen >= commands && state->get()[0] == kSeqRun;
  };
}

// the squeeze part control's full flag, the top field of part_q
unsigned squeeze_full_bit() { return fault::Signal(kDut + ".u_shake.u_squeeze.part_q").width() - 1; }

// SHAKE SQUEEZE BUFFER

// The fault campaign's escape: bit 25 of word 18 of the empty squeeze buffer,
// 9 cycles after the SIGN's doorbell, before the sequencer takes the job.
Register r_squeeze("fault_empty_squeeze_sign", [](Env& env) {
  std::string part = kDut + ".u_shake.u_squeeze.part_q";
  Upset u{kDut + ".u_shake.u_squeeze.buffer_q", 18, 25, 9};
  u.when = bit_is(part, squeeze_full_bit(), false);
  empty_upset(env, "tiny-r-t128", u, "squeeze buffer word 18 bit 25 before the take");
});

// A word already taken from the buffer while the job runs, between two loads.
Register r_squeeze_run("fault_empty_squeeze_run_sign", [](Env& env) {
  std::string squeeze = kDut + ".u_shake.u_squeeze.";
  Upset u{squeeze + "buffer_q", 0, 40, 0};
  u.when = all_of({shake_idle_after(6), bit_is(squeeze + "part_q", squeeze_full_bit(), false)});
  empty_upset(env, "tiny-r-t128", u, "squeeze buffer word 0 bit 40 between commands");
});

// SHAKE ABSORB BUFFER AND COMMAND

Register r_absorb("fault_empty_absorb_sign", [](Env& env) {
  Upset u{kDut + ".u_shake.u_absorb.buffer_q", 3, 17, 0};
  u.when = shake_idle_after(4);
  empty_upset(env, "tiny-r-t128", u, "absorb buffer word 3 bit 17 between commands");
});

// The SHAKE unit's own command register, between two commands. Bit 0 is the
// low bit of the second output length.
Register r_shake_cmd("fault_empty_shake_cmd_sign", [](Env& env) {
  Upset u{kDut + ".u_shake.u_ctrl.cmd_q", -1, 0, 0};
  u.when = shake_idle_after(5);
  empty_upset(env, "tiny-r-t128", u, "SHAKE command register bit 0 between commands");
});

// SEQUENCER COMMAND REGISTER AND CURSOR ADDRESSES

// The sequencer's SHAKE command register while it holds no command.
Register r_seq_cmd("fault_empty_seq_cmd_sign", [](Env& env) {
  std::string reg = kDut + ".u_seq.u_issue.u_shake_reg.";
  Upset u{reg + "data_q", -1, 3, 0};
  u.when = all_of({shake_idle_after(3), bit_is(reg + "valid_q", 0, false)});
  empty_upset(env, "tiny-r-t128", u, "sequencer SHAKE command register bit 3 between commands");
});

// A cursor address step before the sequencer takes the SIGN.
Register r_seq_cursor("fault_empty_seq_cursor_sign", [](Env& env) {
  Upset u{kDut + ".u_seq.u_issue.cursor_addr_q", -1, 12, 9};
  empty_upset(env, "tiny-r-t128", u, "cursor address bit 12 before the take");
});

// SAMPLER FIFO

// A word of the F_p squeeze FIFO that was read and not written since, while
// the FIFO is empty in the middle of the job.
Register r_sample_fifo("fault_empty_sample_fifo_sign", [](Env& env) {
  std::string fifo = kDut + ".u_sample.u_fifo_p.u_words.";
  auto write = std::make_shared<fault::Signal>(fifo + "wr_ptr_q");
  auto moved = [write] { return write->get()[0] != 0; };
  Upset u{fifo + "mem_q", 0, 9, 0};
  u.when = all_of({value_is(fifo + "level_q", 0), moved, value_is(kDut + ".u_seq.state_q", kSeqRun)});
  u.pick_word = [write] { return static_cast<int>((write->get()[0] + 63) % 64); };
  empty_upset(env, "tiny-r-t128", u, "sampler F_p FIFO word behind the write pointer");
});

// GUARDS

// The squeeze buffer's full flag set while the buffer is empty, before the
// take: a parity flag of the SHAKE unit between jobs, which the abort with no
// job clears. It is a corrected upset, counted with no alarm, and the SIGN
// then ends OK with the model's signature and both slots keep their keys.
Register r_guard_full("fault_empty_guard_squeeze_full_sign", [](Env& env) {
  Rig r(env, "tiny-r-t128");
  std::string what = "squeeze full flag set before the take";
  env.write(CEL_REG_CORR_COUNT, 0);
  Bytes msg = cel::test_bytes(env.seed * 10 + 46, 97);
  Job job = r.sign(msg);
  Bytes want = r.model_sig(msg);
  Upset u{kDut + ".u_shake.u_squeeze.part_q", -1, squeeze_full_bit(), 9};
  u.when = bit_is(u.target, u.bit, false);
  sign_with(r, u, job, expect_status(Status::kOk, "SIGN after the " + what, r.d.sig_bytes));
  env.check(env.mem.read(job.sig_addr, want.size()) == want, what + ": signature differs from the model");
  expect_no_alarm(env, what);
  expect_slots(env, 1u | 1u << 3, what);
  uint32_t count = env.read(CEL_REG_CORR_COUNT);
  env.check(count == 1, what + ": CORR_COUNT " + std::to_string(count) + ", expected 1");
  expect_next_verify(r, what);
});

// The SHAKE phase moved out of idle between two commands of the running SIGN:
// a parity error, so the SIGN ends with FAULT and leaves no signature byte.
Register r_guard_phase("fault_empty_guard_shake_phase_sign", [](Env& env) {
  Rig r(env, "tiny-r-t128");
  std::string what = "SHAKE phase bit 1 flipped between commands";
  Job job = r.sign(cel::test_bytes(env.seed * 10 + 47, 97));
  Upset u{kDut + ".u_shake.u_ctrl.phase_q", -1, 1, 0};
  u.when = shake_idle_after(5);
  sign_with(r, u, job, expect_status(Status::kFault, "SIGN with the " + what));
  expect_alarm(env, CEL_ALARM_PARITY, what);
  expect_no_signature(env, job, what);
  expect_next_verify(r, what);
});

// The level of the sequencer's SHAKE command register, the valid half of its
// pair, set between commands of the running SIGN: FAULT with PARITY.
Register r_guard_cmd("fault_empty_guard_seq_cmd_sign", [](Env& env) {
  Rig r(env, "tiny-r-t128");
  std::string what = "valid bit of the sequencer's empty SHAKE command register";
  std::string reg = kDut + ".u_seq.u_issue.u_shake_reg.";
  Job job = r.sign(cel::test_bytes(env.seed * 10 + 48, 97));
  Upset u{reg + "valid_q", -1, 0, 0};
  u.when = all_of({shake_idle_after(3), bit_is(reg + "valid_q", 0, false)});
  sign_with(r, u, job, expect_status(Status::kFault, "SIGN with the " + what + " set"));
  expect_alarm(env, CEL_ALARM_PARITY, what);
  expect_next_verify(r, what);
});

}  // namespace
}  // namespace tb

#endif
