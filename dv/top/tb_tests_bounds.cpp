#include <cinttypes>
#include <cstdio>
#include <memory>

#include "Vcel_top_tb.h"
#include "cel_regs.h"
#include "tb_env.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

// HELPERS

Job job_of(Env& env, uint8_t op, unsigned set, unsigned slot) {
  Job job;
  job.op = op;
  job.set = static_cast<uint8_t>(set);
  job.slot = static_cast<uint8_t>(slot);
  job.tag = static_cast<uint32_t>(env.rng());
  return job;
}

Expect expect_of(Status s, const std::string& what, uint32_t out_bytes = 0) {
  Expect e;
  e.status = {s};
  e.what = what;
  e.out_bytes = out_bytes;
  return e;
}

void start(Env& env, const ParamSet& ps) {
  env.boot();
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
  env.ring_setup(16);
}

void run_ring(Env& env) {
  env.doorbell();
  env.drain();
}

void test_seeds(Env& env, const Bytes& seed, const Bytes& salt) {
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

unsigned post_keygen(Env& env, const ParamSet& ps, unsigned slot, std::function<Bytes()> seed_sk,
                     const std::string& what) {
  Derived d = cel::derive(ps);
  Job job = job_of(env, CEL_OP_KEYGEN, 0, slot);
  job.pk_addr = env.alloc(d.pk_bytes);
  job.pk_len = d.pk_bytes;
  Expect e = expect_of(Status::kOk, what, d.pk_bytes);
  uint64_t addr = job.pk_addr;
  Env* envp = &env;
  e.check = [envp, ps, addr, seed_sk, what] {
    Key key = cel::keygen(ps, seed_sk());
    envp->check(envp->mem.read(addr, key.pk.size()) == key.pk, what + ": public key differs from the model");
  };
  return env.post(job, e);
}

unsigned post_sign(Env& env, const ParamSet& ps, unsigned slot, const Bytes& msg, std::function<Bytes()> expected,
                   const std::string& what, Status status = Status::kOk) {
  Derived d = cel::derive(ps);
  Job job = job_of(env, CEL_OP_SIGN, 0, slot);
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = env.alloc(d.sig_bytes);
  job.sig_len = d.sig_bytes;
  Expect e = expect_of(status, what, status == Status::kOk ? d.sig_bytes : 0);
  uint64_t addr = job.sig_addr;
  Env* envp = &env;
  if (status == Status::kOk) {
    e.check = [envp, addr, expected, what] {
      Bytes want = expected();
      envp->check(envp->mem.read(addr, want.size()) == want, what + ": signature differs from the model");
    };
  }
  return env.post(job, e);
}

// REGISTERS

// Reset values, the floor on writes below it and a write above it.
void top_bound_regs(Env& env) {
  env.boot();
  for (uint32_t reg : {CEL_REG_BUS_BOUND, CEL_REG_ENT_BOUND}) {
    std::string name = reg == CEL_REG_BUS_BOUND ? "BUS_BOUND" : "ENT_BOUND";
    env.check(env.read(reg) == CEL_BOUND_RESET, name + " reset value " + hex32(env.read(reg)));
    env.write(reg, 0);
    env.check(env.read(reg) == CEL_BOUND_FLOOR, name + " written 0 reads " + hex32(env.read(reg)));
    env.write(reg, CEL_BOUND_FLOOR - 1);
    env.check(env.read(reg) == CEL_BOUND_FLOOR, name + " written below the floor reads " + hex32(env.read(reg)));
    env.write(reg, 0xFF123456u);
    env.check(env.read(reg) == 0x123456u, name + " written 0xFF123456 reads " + hex32(env.read(reg)));
  }
  env.check(env.read(CEL_REG_CORR_COUNT) == 0, "no corrected upset counted by bound writes");
}
Register r_bound_regs("top_bound_regs", top_bound_regs);

// ENTROPY

// A SIGN whose TRNG stops ends with NO_ENTROPY and keeps its key slot. The
// reset empties the entropy buffer with the TRNG stopped, so the SIGN gets no
// word at all. The next SIGN on the slot, from the test seeds, is byte-exact.
void trng_stop_sign(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  Bytes seed = cel::test_bytes(env.seed * 77 + 11, 4 * CEL_TEST_WORDS);
  Bytes salt = cel::test_bytes(env.seed * 77 + 12, 4 * CEL_TEST_WORDS);
  Key key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  env.trng.valid_pct = 0;
  start(env, ps);
  env.write(CEL_REG_ENT_BOUND, 0);
  test_seeds(env, seed, salt);
  post_keygen(env, ps, 3, [seed, d] { return Bytes(seed.begin(), seed.begin() + 2 * d.lb); }, "KEYGEN from the test seeds");
  run_ring(env);

  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) & ~CEL_CTRL_TEST_SEEDS);
  Bytes msg = cel::test_bytes(env.seed * 77 + 13, 60);
  post_sign(env, ps, 3, msg, nullptr, "SIGN with no TRNG word", Status::kNoEntropy);
  run_ring(env);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "alarm after NO_ENTROPY: " + hex32(env.read(CEL_REG_ALARM_CAUSE)));
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u << 3),
            "slots after the SIGN's NO_ENTROPY: " + hex32(env.read(CEL_REG_SLOT_VALID)));

  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);
  Bytes sig = cel::sign(ps, key, Bytes(seed.begin(), seed.begin() + d.lb), Bytes(salt.begin(), salt.begin() + 2 * d.lb),
                        msg);
  post_sign(env, ps, 3, msg, [sig] { return sig; }, "SIGN on the kept slot");
  run_ring(env);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "alarm after the SIGN: " + hex32(env.read(CEL_REG_ALARM_CAUSE)));
}

// The TRNG offers nothing from reset: a KEYGEN from the TRNG ends with
// NO_ENTROPY after ENT_BOUND cycles with its slot empty and no alarm, and the
// ring goes on with an IMPORT_PK. Once the TRNG runs again a KEYGEN takes its
// first words and is byte-exact. Then a SIGN keeps its slot through a
// NO_ENTROPY.
void top_trng_stop(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  env.trng.valid_pct = 0;
  start(env, ps);
  env.write(CEL_REG_ENT_BOUND, 0);

  Job starved = job_of(env, CEL_OP_KEYGEN, 0, 1);
  starved.pk_addr = env.alloc(d.pk_bytes);
  starved.pk_len = d.pk_bytes;
  env.post(starved, expect_of(Status::kNoEntropy, "KEYGEN with no TRNG word"));
  Key other = cel::keygen(ps, cel::test_bytes(env.seed * 77 + 5, 2 * d.lb));
  env.import_pk(0, 2, other.pk, Status::kOk, "IMPORT_PK after the NO_ENTROPY job");
  uint64_t posted_at = env.cycle;
  run_ring(env);
  uint64_t took = env.cycle - posted_at;
  env.check(took >= CEL_BOUND_FLOOR, "the KEYGEN ended after " + std::to_string(took) + " cycles, below ENT_BOUND");
  env.check(took < 4 * CEL_BOUND_FLOOR, "the KEYGEN took " + std::to_string(took) + " cycles, far over ENT_BOUND");
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "alarm after NO_ENTROPY: " + hex32(env.read(CEL_REG_ALARM_CAUSE)));
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u << 2), "slots after NO_ENTROPY: " + hex32(env.read(CEL_REG_SLOT_VALID)));
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED), "ring stopped after NO_ENTROPY");
  env.check(env.trng.consumed.size() == env.trng.first_since_reset, "TRNG words taken while the TRNG was stopped");

  env.trng.valid_pct = 60;
  size_t from = env.trng.first_since_reset;
  post_keygen(env, ps, 1, [&env, from, d] { return env.trng.bytes_from(from, 2 * d.lb); }, "KEYGEN once the TRNG runs");
  run_ring(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == 0x6u, "slots after the KEYGEN: " + hex32(env.read(CEL_REG_SLOT_VALID)));

  trng_stop_sign(env);
}
Register r_trng_stop("top_trng_stop", top_trng_stop);

// BUS STALL

// Removes the hooks a test added, also when a wait throws, since they refer
// to its locals.
struct HookGuard {
  Env& env;
  size_t keep;
  explicit HookGuard(Env& e) : env(e), keep(e.hooks.size()) {}
  ~HookGuard() { env.hooks.resize(keep); }
};

// Waits for the stall after the subordinate stopped at `stopped`, checks
// what the registers show, quiesces, lets the late responses in, and resets
// the engine with its subordinate. A wait that began up to `early` cycles
// before the stop (a write response owed since the last one) may end the
// bound that much sooner.
void stall_and_recover(Env& env, uint64_t stopped, uint64_t early, uint32_t cpl_before, const std::string& what,
                       const std::function<void()>& answer_again) {
  env.wait_until([&] { return (env.read(CEL_REG_ALARM_CAUSE) & CEL_ALARM_BUS_STALL) != 0; },
                 4 * CEL_BOUND_FLOOR, what + ": ALARM_CAUSE.BUS_STALL");
  uint64_t took = env.cycle - stopped;
  env.check(took + early >= CEL_BOUND_FLOOR, what + ": stall after " + std::to_string(took) + " cycles, below BUS_BOUND");
  env.check(took < CEL_BOUND_FLOOR + 200, what + ": stall after " + std::to_string(took) + " cycles");
  env.check(env.read(CEL_REG_ALARM_CAUSE) == CEL_ALARM_BUS_STALL,
            what + ": ALARM_CAUSE " + hex32(env.read(CEL_REG_ALARM_CAUSE)));
  uint32_t irq = env.read(CEL_REG_IRQ_STATUS);
  env.check((irq & CEL_IRQ_RING_ERROR) && (irq & CEL_IRQ_ALARM), what + ": IRQ_STATUS " + hex32(irq));
  uint32_t status = env.read(CEL_REG_STATUS);
  env.check(status & CEL_STATUS_RING_STOPPED, what + ": ring not stopped, STATUS " + hex32(status));
  env.check(status & CEL_STATUS_ABANDONED, what + ": nothing abandoned, STATUS " + hex32(status));
  env.forget_pending(what + ": the bus stalled");

  // quiesce reports idle with the transfers abandoned
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_QUIESCE);
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 200000,
                 what + ": STATUS.IDLE under quiesce");
  status = env.read(CEL_REG_STATUS);
  env.check(status & CEL_STATUS_ABANDONED, what + ": ABANDONED cleared before the subordinate answered");
  env.check(env.read(CEL_REG_CPL_PROD) == cpl_before, what + ": CPL_PROD moved after the stall");

  // a ring reset does not restart a stalled ring
  env.write(CEL_REG_CTRL, CEL_CTRL_QUIESCE | CEL_CTRL_RING_RESET);
  env.run(20);
  env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED, what + ": RING_RESET restarted the stalled ring");

  // the subordinate answers again: late responses are taken and dropped
  size_t writes_before = env.mem.write_log.size();
  answer_again();
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_ABANDONED) == 0; }, 100000,
                 what + ": ABANDONED cleared by the late responses");
  env.check(env.read(CEL_REG_ALARM_CAUSE) == CEL_ALARM_BUS_STALL,
            what + ": ALARM_CAUSE after the late responses " + hex32(env.read(CEL_REG_ALARM_CAUSE)));
  for (size_t j = writes_before; j < env.mem.write_log.size(); ++j)
    env.check(env.mem.write_log[j].id == 1, what + ": a write burst of ID 0 after the stall");

  // joint reset
  env.boot();
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, what + ": ALARM_CAUSE after reset");
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_ABANDONED), what + ": ABANDONED after reset");
}

// A VERIFY whose message reads are cut mid-burst with bursts outstanding.
void top_bus_stall_read(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  start(env, ps);
  env.write(CEL_REG_BUS_BOUND, 0);
  Key key = cel::keygen(ps, cel::test_bytes(env.seed * 91 + 1, 2 * d.lb));
  Bytes msg = cel::test_bytes(env.seed * 91 + 2, 3000);
  Bytes sig = cel::sign(ps, key, cel::test_bytes(env.seed * 91 + 3, d.lb), cel::test_bytes(env.seed * 91 + 4, 2 * d.lb), msg);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK");
  run_ring(env);
  uint32_t cpl_before = env.read(CEL_REG_CPL_PROD);

  env.mem.cfg.read_latency = 80;
  uint64_t stopped = 0;
  Vcel_top_tb* dut = env.dut();
  HookGuard guard(env);
  env.hooks.push_back([&] {
    if (stopped || !dut->m_axi_rvalid_i || !dut->m_axi_rready_o || dut->m_axi_rlast_i || dut->m_axi_rid_i != 1) return;
    if (env.mem.reads_outstanding(1) < 3) return;
    env.mem.cfg.r_valid_pct = 0;
    stopped = env.cycle;
    std::printf("[%" PRIu64 "] R stops with %u data bursts outstanding\n", env.cycle, env.mem.reads_outstanding(1));
  });
  env.verify_job(0, 0, msg, sig, Status::kOk, "VERIFY whose reads stall");
  env.doorbell();
  env.wait_until([&] { return stopped != 0; }, 400000, "R beats of the VERIFY's message");
  stall_and_recover(env, stopped, 0, cpl_before, "read stall", [&] { env.mem.cfg.r_valid_pct = 100; });
  env.hooks.resize(guard.keep);
  env.mem.cfg.read_latency = 20;

  env.load_set(0, ps);
  env.ring_setup(16);
  env.write(CEL_REG_BUS_BOUND, 0);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK after the reset");
  env.verify_job(0, 0, msg, sig, Status::kOk, "VERIFY after the reset");
  run_ring(env);
}
Register r_bus_stall_read("top_bus_stall_read", top_bus_stall_read);

// A SIGN whose signature writes are cut mid-burst, W and B both, with bursts
// outstanding.
void top_bus_stall_write(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  Bytes seed = cel::test_bytes(env.seed * 93 + 1, CEL_TEST_WORDS * 4);
  Bytes salt = cel::test_bytes(env.seed * 93 + 2, CEL_TEST_WORDS * 4);
  Bytes msg = cel::test_bytes(env.seed * 93 + 3, 200);
  Key key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  auto expected = [=] {
    return cel::sign(ps, key, Bytes(seed.begin(), seed.begin() + d.lb), Bytes(salt.begin(), salt.begin() + 2 * d.lb), msg);
  };

  start(env, ps);
  env.write(CEL_REG_BUS_BOUND, 0);
  test_seeds(env, seed, salt);
  post_keygen(env, ps, 0, [=] { return key.seed_sk; }, "KEYGEN");
  run_ring(env);
  uint32_t cpl_before = env.read(CEL_REG_CPL_PROD);

  env.mem.cfg.write_latency = 40;
  uint64_t stopped = 0;
  Vcel_top_tb* dut = env.dut();
  HookGuard guard(env);
  env.hooks.push_back([&] {
    if (stopped || !dut->m_axi_wvalid_o || !dut->m_axi_wready_i || dut->m_axi_wlast_o) return;
    if (env.mem.writes_unanswered(1) < 2) return;
    env.mem.cfg.w_ready_pct = 0;
    env.mem.cfg.b_valid_pct = 0;
    stopped = env.cycle;
    std::printf("[%" PRIu64 "] W and B stop with %u data bursts unanswered\n", env.cycle, env.mem.writes_unanswered(1));
  });
  post_sign(env, ps, 0, msg, expected, "SIGN whose writes stall");
  env.doorbell();
  env.wait_until([&] { return stopped != 0; }, 1500000, "W beats of the SIGN's signature");
  stall_and_recover(env, stopped, 100, cpl_before, "write stall", [&] {
    env.mem.cfg.w_ready_pct = 100;
    env.mem.cfg.b_valid_pct = 100;
  });
  env.hooks.resize(guard.keep);
  env.mem.cfg.write_latency = 6;

  env.load_set(0, ps);
  env.ring_setup(16);
  env.write(CEL_REG_BUS_BOUND, 0);
  test_seeds(env, seed, salt);
  post_keygen(env, ps, 0, [=] { return key.seed_sk; }, "KEYGEN after the reset");
  post_sign(env, ps, 0, msg, expected, "SIGN after the reset");
  run_ring(env);
}
Register r_bus_stall_write("top_bus_stall_write", top_bus_stall_write);

}  // namespace
}  // namespace tb
