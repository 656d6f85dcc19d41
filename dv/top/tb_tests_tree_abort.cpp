// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <cinttypes>
#include <cstdio>

#include "cel_fault.h"
#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

const std::string kDut = "cel_top_tb.u_dut";

// cycles watched after the flip: the abort, its clean-up and any repeat
const uint64_t kWatch = 3000;

void set_test_seeds(Env& env, const Bytes& seed, const Bytes& salt) {
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t ws = 0, wt = 0;
    for (unsigned b = 0; b < 4; ++b) {
      ws |= static_cast<uint32_t>(seed[4 * j + b]) << (8 * b);
      wt |= static_cast<uint32_t>(salt[4 * j + b]) << (8 * b);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), ws), "TEST_SEED write in TEST");
    env.check(!env.write(CEL_REG_TEST_SALT(j), wt), "TEST_SALT write in TEST");
  }
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);
}

struct TreeRig {
  Env& env;
  ParamSet ps;
  Derived d;
  Bytes seed, salt;
  Key key;

  TreeRig(Env& e, const std::string& set) : env(e), ps(cel::test_set(set)), d(cel::derive(ps)) {
    // an upset breaks the invariants the design's assertions check, on purpose
    env.dut()->contextp()->assertOn(false);
    env.boot();
    env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
    env.ring_setup(16);
    env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_ALARM);
    seed = cel::test_bytes(env.seed * 100 + 41, 64);
    salt = cel::test_bytes(env.seed * 100 + 42, 64);
    set_test_seeds(env, seed, salt);
    key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  }

  void keygen(unsigned slot, const std::string& what) {
    Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot);
    job.pk_addr = env.alloc(d.pk_bytes);
    job.pk_len = d.pk_bytes;
    Expect e = expect_status(Status::kOk, what, d.pk_bytes);
    Bytes pk = key.pk;
    uint64_t addr = job.pk_addr;
    Env* envp = &env;
    e.check = [envp, pk, addr, what] {
      envp->check(envp->mem.read(addr, pk.size()) == pk, what + ": public key differs from the model");
    };
    env.post(job, e);
  }

  // a SIGN whose signature must match the model byte for byte
  void sign(unsigned slot, uint64_t msg_seed, const std::string& what) {
    Bytes msg = cel::test_bytes(msg_seed, 77);
    Job job = plain_job(env, CEL_OP_SIGN, 0, slot);
    job.msg_addr = env.place(msg);
    job.msg_len = static_cast<uint32_t>(msg.size());
    job.sig_len = d.sig_bytes;
    job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
    Bytes want = cel::sign(ps, key, Bytes(seed.begin(), seed.begin() + d.lb),
                           Bytes(salt.begin(), salt.begin() + 2 * d.lb), msg);
    Expect e = expect_status(Status::kOk, what, d.sig_bytes);
    uint64_t addr = job.sig_addr;
    Env* envp = &env;
    e.check = [envp, addr, want, what] {
      envp->check(envp->mem.read(addr, want.size()) == want, what + ": signature differs from the model");
    };
    env.post(job, e);
  }
};

// A Sign-side fault flag of cel_tree flipped while no job runs. The flag is a fault outside a
// job: the alarm with its cause, every slot zeroized and exactly one abort with no job, which
// clears the flag. After a new KEYGEN the next SIGN matches the model.
void idle_flag(Env& env, const std::string& flag, uint32_t cause) {
  std::string what = "tree flag " + flag + " flipped between jobs";
  TreeRig r(env, "tiny-r-t128");
  r.keygen(0, "KEYGEN");
  r.sign(0, env.seed * 10 + 1, "SIGN before the upset");
  ring_and_drain(env);
  env.run(200);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0 && !env.dut()->alarm_o, what + ": alarm before the upset");
  env.check(env.read(CEL_REG_SLOT_VALID) == 1u, what + ": slot 0 not valid before the upset");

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

  uint32_t got = env.read(CEL_REG_ALARM_CAUSE);
  env.check((got & cause) == cause, what + ": ALARM_CAUSE " + hex32(got) + ", expected bit " + hex32(cause));
  env.check(env.dut()->alarm_o, what + ": alarm_o low after the fault");
  env.check(env.read(CEL_REG_SLOT_VALID) == 0, what + ": slots not zeroized by the fault outside a job");
  env.write(CEL_REG_ALARM_CAUSE, got);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0 && !env.dut()->alarm_o, what + ": the alarm does not clear");

  // the slot was zeroized, so the key is made again before the SIGN
  r.keygen(0, what + ": KEYGEN after the fault");
  r.sign(0, env.seed * 10 + 2, what + ": SIGN after the fault");
  ring_and_drain(env);
  uint32_t after = env.read(CEL_REG_ALARM_CAUSE);
  env.check(after == 0 && !env.dut()->alarm_o, what + ": ALARM_CAUSE " + hex32(after) + " after the next SIGN");
}

Register r_fault_flag("fault_tree_flag_idle", [](Env& env) { idle_flag(env, "fault_q", CEL_ALARM_PARITY); });
Register r_ded_flag("fault_tree_ded_flag_idle", [](Env& env) { idle_flag(env, "mem_fault_q", CEL_ALARM_SRAM_DED); });

}  // namespace
}  // namespace tb

#endif
