// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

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

// the running state of a rejection sampler
const uint32_t kSamplerRun = 1;

// BENCH

// The fault bench with a key from the test seeds in slot 0 and another in slot 3.
struct Rig : FaultBench {
  Rig(Env& e, const std::string& set) : FaultBench(e, cel::test_set(set), 53) {
    keygen(0, Status::kOk, "KEYGEN into slot 0");
    env.import_pk(0, 3, other().pk, Status::kOk, "IMPORT_PK into slot 3");
    ring_and_drain(env);
    expect_slots(env, 1u | 1u << 3, "before the job");
  }

  Key other() const { return key_for(ps, env.seed * 10 + 53); }
};

// One flip of one bit, made in the first cycle in which `when` holds. The
// word is chosen at that cycle.
struct Flip {
  std::string target;
  unsigned bit;
  std::function<bool()> when;
  std::function<int()> word = [] { return -1; };
};

// Rings the doorbell for the posted job and makes the flip, which must come.
void run_flip(Env& env, const Flip& f) {
  bool flipped = false;
  run_with(env, [&] {
    if (flipped || !f.when()) return;
    int word = f.word();
    fault::Signal flop(f.target, word);
    std::string before = flop.width() <= 64 ? fault::hex(flop.get()) : "wide";
    flop.flip(f.bit);
    env.dut()->eval();
    flipped = true;
    std::printf("[%" PRIu64 "] flipped bit %u of %s word %d (was %s)\n", env.cycle, f.bit, f.target.c_str(), word,
                before.c_str());
  });
  env.check(flipped, "the flip of " + f.target + " was never made");
}

// the ring runs on: a VERIFY under the key in slot 3 is accepted
void expect_next_verify(Rig& r, const std::string& what) {
  SignedMsg s = sign_for(r.ps, r.other(), r.env.seed * 10 + 54, 51);
  r.env.verify_job(0, 3, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(r.env);
  expect_no_alarm(r.env, what + ": next VERIFY");
}

std::function<bool()> value_is(const std::string& name, uint32_t value) {
  auto signal = std::make_shared<fault::Signal>(name);
  return [signal, value] { return signal->get()[0] == value; };
}

std::function<bool()> value_above(const std::string& name, uint32_t value) {
  auto signal = std::make_shared<fault::Signal>(name);
  return [signal, value] { return signal->get()[0] > value; };
}

std::function<bool()> all_of(std::vector<std::function<bool()>> conds) {
  return [conds] {
    for (const auto& c : conds)
      if (!c()) return false;
    return true;
  };
}

// A SIGN without verify after sign, so that nothing but the flipped storage's
// own check can catch the flip: the SIGN ends with FAULT and `alarm`, leaves
// no signature byte, the signing slot is zeroized as for any fault of a
// SIGN and the slot of the other key keeps it.
void sign_caught(Env& env, const std::string& scope, Flip f, const std::string& what,
                 uint32_t alarm = CEL_ALARM_PARITY) {
  Rig r(env, "tiny-r-t128");
  Job job = r.sign_job(0, 0, cel::test_bytes(env.seed * 10 + 55, 97));
  f.when = all_of({f.when, value_is(kDut + ".u_seq.state_q", kSeqRun)});
  f.target = scope + f.target;
  env.post(job, expect_status(Status::kFault, "SIGN with " + what));
  run_flip(env, f);
  expect_alarm(env, alarm, what);
  expect_no_signature(env, job, what);
  expect_slots(env, 1u << 3, what);
  expect_next_verify(r, what);
}

// SAMPLER

// The newest word of the F_p squeeze FIFO, which the sampler has still to read.
Register r_sample_word("fault_sample_fifo_word_sign", [](Env& env) {
  std::string fifo = kDut + ".u_sample.u_fifo_p.u_words.";
  auto read = std::make_shared<fault::Signal>(fifo + "rd_ptr_q");
  auto level = std::make_shared<fault::Signal>(fifo + "level_q");
  Flip f{"mem_q", 21, value_above(fifo + "level_q", 0)};
  f.word = [read, level] { return static_cast<int>((read->get()[0] + level->get()[0] + 63) % 64); };
  sign_caught(env, fifo, f, "sampler F_p FIFO word still to be read");
});

// The last flag of the newest word in the F_z squeeze FIFO.
Register r_sample_flag("fault_sample_fifo_flag_sign", [](Env& env) {
  std::string fifo = kDut + ".u_sample.u_fifo_z.u_flags.";
  auto read = std::make_shared<fault::Signal>(fifo + "rd_ptr_q");
  auto level = std::make_shared<fault::Signal>(fifo + "level_q");
  Flip f{"mem_q", 0, value_above(fifo + "level_q", 0)};
  f.word = [read, level] { return static_cast<int>((read->get()[0] + level->get()[0] + 63) % 64); };
  sign_caught(env, fifo, f, "sampler F_z FIFO last flag still to be read");
});

// The level of the empty F_p squeeze FIFO, which would offer a stale word.
Register r_sample_level("fault_sample_fifo_level_sign", [](Env& env) {
  std::string fifo = kDut + ".u_sample.u_fifo_p.u_words.";
  auto write = std::make_shared<fault::Signal>(fifo + "wr_ptr_q");
  Flip f{"level_q", 0, all_of({value_is(fifo + "level_q", 0), [write] { return write->get()[0] != 0; }})};
  sign_caught(env, fifo, f, "empty sampler F_p FIFO level bit 0");
});

// A bit of the F_p sampler's bit buffer below its level, while it runs.
Register r_sample_buffer("fault_sample_buffer_sign", [](Env& env) {
  std::string sampler = kDut + ".u_sample.u_sampler_p.";
  Flip f{"buf_q", 3, all_of({value_is(sampler + "state_q", kSamplerRun), value_above(sampler + "level_q", 16)})};
  sign_caught(env, sampler, f, "F_p sampler bit buffer bit 3");
});

// A bit of the chall2 sampler's bit buffer below its level, while it runs.
Register r_sample_chall2("fault_sample_chall2_buffer_sign", [](Env& env) {
  std::string sampler = kDut + ".u_sample.u_sampler_c.";
  Flip f{"buf_q", 1, all_of({value_is(sampler + "state_q", kSamplerRun), value_above(sampler + "level_q", 8)})};
  sign_caught(env, sampler, f, "chall2 sampler bit buffer bit 1");
});

// The F_z command queue's head while a command waits in it.
Register r_sample_cmd("fault_sample_cmd_queue_sign", [](Env& env) {
  std::string queue = kDut + ".u_sample.u_cmd_z.";
  auto read = std::make_shared<fault::Signal>(queue + "rd_ptr_q");
  Flip f{"mem_q", 2, value_above(queue + "level_q", 0)};
  f.word = [read] { return static_cast<int>(read->get()[0]); };
  sign_caught(env, queue, f, "sampler F_z command queue head bit 2");
});


// ARITHMETIC TAKE STAGE

// The take stage's state moved out of TakeIdle between two commands of the
// running SIGN, which would take the previous command again: the state's
// parity fails and cel_arith ends the SIGN with FAULT (SRAM_DED, as its other
// checks).
Register r_arith_take("fault_arith_take_state_sign", [](Env& env) {
  std::string front = kDut + ".u_arith.u_front.";
  auto commands = std::make_shared<unsigned>(0);
  auto state = std::make_shared<fault::Signal>(front + "take_q");
  auto busy = std::make_shared<bool>(false);
  Flip f{"take_q", 1, [=] {
           bool now = state->get()[0] != 0;
           if (*busy && !now) ++*commands;
           *busy = now;
           return !now && *commands >= 3;
         }};
  sign_caught(env, front, f, "take state bit 1 flipped out of TakeIdle", CEL_ALARM_SRAM_DED);
});

// IMPORT_PK

// The held status flipped while the result of an IMPORT_PK that has stored its
// key waits: the decided status is lost, so the import ends with FAULT and its
// slot is zeroized in the clean-up. The other slots keep their keys, and the
// same key imported again verifies.
Register r_import_status("fault_import_status_lost", [](Env& env) {
  Rig r(env, "tiny-r-t128");
  std::string what = "held status bit 0 flipped while the IMPORT_PK result waits";
  Key third = key_for(r.ps, env.seed * 10 + 56);
  env.import_pk(0, 5, third.pk, Status::kFault, "IMPORT_PK with the " + what);
  auto result = in_result(env);
  run_flip(env, Flip{kDut + ".u_seq.u_state.status_code_q", 0, result});
  expect_alarm(env, CEL_ALARM_ILLEGAL_STATE, what);
  expect_slots(env, 1u | 1u << 3, what);
  env.import_pk(0, 5, third.pk, Status::kOk, what + ": IMPORT_PK again");
  ring_and_drain(env);
  SignedMsg s = sign_for(r.ps, third, env.seed * 10 + 57, 51);
  env.verify_job(0, 5, s.msg, s.sig, Status::kOk, what + ": VERIFY under the imported key");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": VERIFY under the imported key");
  expect_slots(env, 1u | 1u << 3 | 1u << 5, what + ": after the second import");
});

// INTERRUPT COALESCING

// Posts `jobs` ZEROIZE_SLOT jobs of the empty slot 9 and waits for their completions.
void zeroize_jobs(Env& env, unsigned jobs, const std::string& what) {
  for (unsigned j = 0; j < jobs; ++j)
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 9), expect_status(Status::kOk, what + ": ZEROIZE_SLOT"));
  ring_and_drain(env);
}

// With COAL_COUNT at 8 and two completions counted, a flip of the coalescing
// state between jobs is a parity error outside a job. The two completions are
// signalled at once on IRQ_STATUS.CPL, the count starts again from zero, every
// key stays (only the key slots' own checks zeroize outside a job), and the
// ring runs on.
void coalescing_upset(Env& env, const std::string& reg, unsigned bit, uint32_t timer, const std::string& what) {
  Rig r(env, "tiny-r-t128");
  std::string jobq = kDut + ".u_jobq.";
  env.write(CEL_REG_COAL_COUNT, 8);
  env.write(CEL_REG_COAL_TIMER, timer);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);
  env.check(!(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_CPL), what + ": IRQ_STATUS.CPL does not clear");
  zeroize_jobs(env, 2, what);
  env.check(!(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_CPL), what + ": IRQ_STATUS.CPL set after 2 of 8 completions");
  env.check(fault::Signal(jobq + "coal_q").get()[0] == 2, what + ": the count does not hold two completions");
  uint32_t slots = env.read(CEL_REG_SLOT_VALID);
  fault::Signal flop(jobq + reg);
  std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s)\n", env.cycle, bit, (jobq + reg).c_str(),
              fault::hex(flop.get()).c_str());
  flop.flip(bit);
  env.dut()->eval();
  env.wait_until([&] { return (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_CPL) != 0; }, 200, what + ": IRQ_STATUS.CPL");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  env.check(fault::Signal(jobq + "coal_q").get()[0] == 0, what + ": the count is not cleared");
  expect_slots(env, slots, what + ": the keys kept");
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);

  // seven completions raise no interrupt, the eighth does
  zeroize_jobs(env, 7, what);
  env.check(!(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_CPL), what + ": IRQ_STATUS.CPL set after 7 of 8 completions");
  zeroize_jobs(env, 1, what);
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_CPL, what + ": IRQ_STATUS.CPL clear after 8 completions");
  expect_no_alarm(env, what + ": after the upset");
}

Register r_coal_count("fault_coal_count_idle", [](Env& env) {
  coalescing_upset(env, "coal_q", 0, 0, "coalescing count bit 0 flipped between jobs");
});

Register r_coal_timer("fault_coal_timer_idle", [](Env& env) {
  coalescing_upset(env, "timer_q", 4, 0xF000, "coalescing timer bit 4 flipped between jobs");
});

}  // namespace
}  // namespace tb

#endif
