// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <cinttypes>
#include <cstdio>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Status;

// cycles watched after the flip: the abort, its clean-up and any repeat
const uint64_t kWatch = 3000;

// a SIGN whose signature must match the model byte for byte
void post_sign(FaultBench& b, unsigned slot, uint64_t msg_seed, const std::string& what) {
  Bytes msg = cel::test_bytes(msg_seed, 77);
  Job job = b.sign_job(slot, 0, msg);
  Bytes want = b.model_sig(msg);
  Expect e = expect_status(Status::kOk, what, b.d.sig_bytes);
  uint64_t addr = job.sig_addr;
  Env* envp = &b.env;
  e.check = [envp, addr, want, what] {
    envp->check(envp->mem.read(addr, want.size()) == want, what + ": signature differs from the model");
  };
  b.env.post(job, e);
}

// A Sign-side fault flag of cel_tree flipped while no job runs, which takes
// exactly one abort with no job that clears the flag, and keeps the key. The
// parity flag is a corrected upset, counted with no alarm. The SRAM_DED flag
// is a fault outside a job with its cause, and only a key slot check would
// zeroize the slots. The next SIGN on the same key matches the model.
void idle_flag(Env& env, const std::string& flag, uint32_t cause, bool corrected) {
  std::string what = "tree flag " + flag + " flipped between jobs";
  FaultBench b(env, cel::test_set("tiny-r-t128"), 51);
  b.keygen(0, Status::kOk, "KEYGEN");
  post_sign(b, 0, env.seed * 10 + 1, "SIGN before the upset");
  ring_and_drain(env);
  env.run(200);
  expect_no_alarm(env, what + ": before the upset");
  expect_slots(env, 1u, what + ": before the upset");
  env.write(CEL_REG_CORR_COUNT, 0);

  fault::Signal target(kDut + ".u_tree.u_sign." + flag);
  fault::Signal unit_abort(kDut + ".u_seq.unit_abort_o");
  env.check(target.zero(), what + ": the flag was already set");
  unsigned aborts = 0;
  uint64_t high = 0;
  bool was_high = false;
  env.hooks.push_back([&] {
    bool now = unit_abort.bit(0);
    if (now && !was_high) ++aborts;
    if (now) ++high;
    was_high = now;
  });
  target.flip(0);
  env.dut()->eval();
  std::printf("[%" PRIu64 "] flipped %s\n", env.cycle, target.name().c_str());
  env.run(kWatch);
  env.hooks.pop_back();
  std::printf("%u aborts with no job, unit abort high for %" PRIu64 " cycles\n", aborts, high);
  env.check(aborts == 1, what + ": " + std::to_string(aborts) + " aborts with no job, expected exactly one");
  env.check(high >= 4, what + ": the abort lasted " + std::to_string(high) + " cycles");
  env.check(target.zero(), what + ": the flag is still set after the abort");
  uint32_t count = env.read(CEL_REG_CORR_COUNT);
  if (corrected) {
    expect_no_alarm(env, what);
    env.check(count == 1, what + ": CORR_COUNT " + std::to_string(count) + ", expected 1");
  } else {
    expect_alarm(env, cause, what);
    env.check(count == 0, what + ": CORR_COUNT " + std::to_string(count) + " for a fault");
  }
  expect_slots(env, 1u, what + ": the key is kept");

  post_sign(b, 0, env.seed * 10 + 2, what + ": SIGN after the upset");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": after the next SIGN");
}

Register r_fault_flag("fault_tree_flag_idle",
                      [](Env& env) { idle_flag(env, "fault_q", CEL_ALARM_PARITY, true); });
Register r_ded_flag("fault_tree_ded_flag_idle",
                    [](Env& env) { idle_flag(env, "mem_fault_q", CEL_ALARM_SRAM_DED, false); });

}  // namespace
}  // namespace tb

#endif
