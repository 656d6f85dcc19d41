#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>

#include "Vcel_top_tb.h"
#include "cel_regs.h"
#include "tb_env.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

struct Signed {
  Key key;
  Bytes msg;
  Bytes sig;
};

Signed make_signed(const ParamSet& ps, const Key& key, uint64_t seed, size_t msg_len) {
  Derived d = cel::derive(ps);
  Signed s{key, cel::test_bytes(seed, msg_len), {}};
  s.sig = cel::sign(ps, key, cel::test_bytes(seed + 1, d.lb), cel::test_bytes(seed + 2, 2 * d.lb), s.msg);
  return s;
}

Key make_key(const ParamSet& ps, uint64_t seed) { return cel::keygen(ps, cel::test_bytes(seed, 2 * cel::derive(ps).lb)); }

void flush(Env& env, uint64_t timeout = 1500000) {
  env.doorbell();
  env.drain(timeout);
}

bool running(Env& env, unsigned index) {
  uint32_t r = env.read(CEL_REG_RUNNING);
  return (r & CEL_RUNNING_ACTIVE) && (r & CEL_RUNNING_IDX_MASK) == (index & CEL_RING_IDX_MASK);
}

unsigned gen_of(Env& env, unsigned set) {
  env.write(CEL_REG_PS_SEL, set);
  return env.read(CEL_REG_PS_GEN) & CEL_PS_GEN_MASK;
}

uint32_t slot_info(Env& env, unsigned slot) {
  env.write(CEL_REG_SLOT_SEL, slot);
  return env.read(CEL_REG_SLOT_INFO);
}

Job bare_job(Env& env, uint8_t op, unsigned set, unsigned slot) {
  Job job;
  job.op = op;
  job.set = static_cast<uint8_t>(set);
  job.slot = static_cast<uint8_t>(slot);
  job.tag = static_cast<uint32_t>(env.rng());
  return job;
}

Expect expect(Status s, const std::string& what, uint32_t out_bytes = 0) {
  Expect e;
  e.status = {s};
  e.what = what;
  e.out_bytes = out_bytes;
  return e;
}

void boot_with(Env& env, const ParamSet& ps, unsigned ring_size = 16) {
  env.boot();
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
  env.ring_setup(ring_size);
}

// VERIFY ON THE SMALL SETS

void verify_set(Env& env, const std::string& name) {
  const ParamSet& ps = cel::test_set(name);
  Derived d = cel::derive(ps);
  boot_with(env, ps, 32);
  Key key = make_key(ps, env.seed * 1000 + 1);

  // keys: one good, malformed ones refused
  env.import_pk(0, 2, key.pk, Status::kOk, "IMPORT_PK");
  for (const cel::Mutant& bad : cel::bad_public_keys(ps, key.pk))
    env.import_pk(0, 3, bad.sig, cel::check_public_key(ps, bad.sig), "IMPORT_PK with " + bad.name);
  Bytes short_pk(key.pk.begin(), key.pk.end() - 1);
  env.import_pk(0, 3, short_pk, Status::kBadJob, "IMPORT_PK with pk_len = pk_bytes - 1");
  flush(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u << 2), "SLOT_VALID shows slot 2 alone");
  uint32_t info = slot_info(env, 2);
  env.check((info & CEL_SLOT_INFO_VALID) && ((info >> CEL_SLOT_INFO_POLICY_SHIFT) & 3u) == CEL_POLICY_VERIFY,
            "SLOT_INFO of an imported key: valid with verify policy, read " + hex32(info));

  // valid signatures, an empty message among them
  Signed a = make_signed(ps, key, env.seed * 1000 + 10, 1 + env.rng() % 300);
  Signed empty = make_signed(ps, key, env.seed * 1000 + 20, 0);
  env.verify_job(0, 2, a.msg, a.sig, cel::verify(ps, key.pk, a.msg, a.sig), "valid signature");
  env.verify_job(0, 2, empty.msg, empty.sig, cel::verify(ps, key.pk, empty.msg, empty.sig), "valid signature, empty message");
  Bytes other = a.msg;
  other.push_back(0x5A);
  env.verify_job(0, 2, other, a.sig, cel::verify(ps, key.pk, other, a.sig), "other message");
  flush(env);

  // mutants, in batches that fit the ring
  std::vector<cel::Mutant> mutants = cel::mutants(ps, a.sig, env.seed);
  unsigned in_batch = 0;
  for (const cel::Mutant& mu : mutants) {
    Status want = cel::verify(ps, key.pk, a.msg, mu.sig);
    env.check(want == Status::kInvalid, "model rejects mutant " + mu.name);
    env.verify_job(0, 2, a.msg, mu.sig, want, "mutant: " + mu.name);
    if (++in_batch == 24) {
      flush(env);
      in_batch = 0;
    }
  }
  // sig_len other than sig_bytes with the buffer holding the valid signature
  env.verify_job(0, 2, a.msg, a.sig, Status::kInvalid, "sig_len = sig_bytes + 8", d.sig_bytes + 8);
  env.verify_job(0, 2, a.msg, a.sig, Status::kInvalid, "sig_len = 0", 0);
  flush(env);

  // job checks, then the engine still accepts
  env.verify_job(0, 5, a.msg, a.sig, Status::kKeyPolicy, "VERIFY on an empty slot");
  env.verify_job(1, 2, a.msg, a.sig, Status::kBadJob, "VERIFY on an unloaded set");
  env.verify_job(0, 2, a.msg, a.sig, Status::kOk, "valid signature after the mutants");
  flush(env);
}

Register r_v1("top_verify_tiny_r_t128", [](Env& env) { verify_set(env, "tiny-r-t128"); });
Register r_v2("top_verify_tiny_g_f128", [](Env& env) { verify_set(env, "tiny-g-f128"); });
Register r_v3("top_verify_small_r_f192", [](Env& env) { verify_set(env, "small-r-f192"); });
Register r_v4("top_verify_small_g_t192", [](Env& env) { verify_set(env, "small-g-t192"); });
Register r_v5("top_verify_small_r_t256", [](Env& env) { verify_set(env, "small-r-t256"); });
Register r_v6("top_verify_small_g_f256", [](Env& env) { verify_set(env, "small-g-f256"); });

// RING

void top_ring(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  boot_with(env, ps, 64);
  Key key = make_key(ps, 77);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK");
  flush(env);
  std::vector<Signed> sigs;
  for (unsigned j = 0; j < 4; ++j) sigs.push_back(make_signed(ps, key, 300 + 10 * j, 20 + 50 * j));
  env.mem.cfg.ar_ready_pct = env.mem.cfg.aw_ready_pct = env.mem.cfg.w_ready_pct = 70;
  env.mem.cfg.r_valid_pct = env.mem.cfg.b_valid_pct = 70;
  env.mem.cfg.interleave = true;
  env.write(CEL_REG_COAL_COUNT, 8);
  env.write(CEL_REG_COAL_TIMER, 0);
  env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_CPL);

  auto post_mix = [&](unsigned count, bool back_to_back) {
    for (unsigned j = 0; j < count; ++j) {
      const Signed& s = sigs[j % sigs.size()];
      // eight back-to-back valid jobs, otherwise one in sixteen, the rest cheap
      unsigned kind = (back_to_back && j >= 40 && j < 48) || j % 16 == 0 ? 0 : 1 + j % 3;
      if (kind == 0) {
        env.verify_job(0, 0, s.msg, s.sig, Status::kOk, "valid VERIFY");
      } else if (kind == 1) {
        env.verify_job(0, 0, s.msg, s.sig, Status::kInvalid, "VERIFY with sig_len one short", s.sig.size() - 1);
      } else if (kind == 2) {
        env.post(bare_job(env, 0x3F, 0, 0), expect(Status::kBadJob, "unknown opcode"));
      } else {
        env.verify_job(0, 9, s.msg, s.sig, Status::kKeyPolicy, "VERIFY on an empty slot");
      }
    }
  };

  // a full ring of 64 jobs
  post_mix(64, true);
  env.doorbell();
  env.wait_completions(64, 1500000);
  env.run(50);
  env.check(env.dut()->irq_o, "irq_o high after 64 completions with COAL_COUNT 8");
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_CPL, "IRQ_STATUS.CPL set");
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_CPL);
  env.run(2);
  env.check(!env.dut()->irq_o, "irq_o low after IRQ_STATUS.CPL is cleared");

  // completion ring full: 64 more jobs wait until firmware consumes
  post_mix(64, false);
  env.doorbell();
  size_t seen = env.completions.size();
  env.run(6000);
  env.check(env.completions.size() == seen, "no completion written while the completion ring is full");
  env.check(!(env.read(CEL_REG_RUNNING) & CEL_RUNNING_ACTIVE), "no job runs while the completion ring is full");
  env.check(env.read(CEL_REG_RING_CONS) == ((65) & CEL_RING_IDX_MASK), "RING_CONS stays at 65 while the completion ring is full");
  env.consume(10);
  env.wait_completions(10, 600000);
  env.run(6000);
  env.check(env.completions.size() == seen + 10, "exactly ten jobs run after ten entries are freed, saw " +
                                                     std::to_string(env.completions.size() - seen));
  env.consume(64);
  env.drain();
  env.check(env.cpl_prod() == (129 & CEL_RING_IDX_MASK), "CPL_PROD after 129 jobs");
}
Register r_ring("top_ring", top_ring);

// HAND-OVER BETWEEN BACK-TO-BACK VERIFY JOBS

void top_handover(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  boot_with(env, ps);
  Key key = make_key(ps, 5);
  env.import_pk(0, 1, key.pk, Status::kOk, "IMPORT_PK");
  Signed warm = make_signed(ps, key, 600, 64);
  env.verify_job(0, 1, warm.msg, warm.sig, Status::kOk, "VERIFY filling the matrix cache");
  flush(env);
  size_t first = env.completions.size();
  for (unsigned j = 0; j < 8; ++j) {
    Signed s = make_signed(ps, key, 700 + 10 * j, 32 + 16 * j);
    env.verify_job(0, 1, s.msg, s.sig, Status::kOk, "back-to-back VERIFY");
  }
  flush(env);
  uint64_t worst = 0;
  unsigned measured = 0;
  for (size_t j = first; j + 1 < env.completions.size(); ++j) {
    uint64_t aw = env.completions[j].aw_cycle;
    auto rise = std::upper_bound(env.busy_rise.begin(), env.busy_rise.end(), aw);
    if (rise == env.busy_rise.end() || *rise > env.completions[j + 1].aw_cycle) {
      env.error("no SHAKE busy rise between completion " + std::to_string(j) + " and the next");
      continue;
    }
    uint64_t gap = *rise - aw;
    std::printf("hand-over after job %zu: %" PRIu64 " cycles\n", j, gap);
    worst = std::max(worst, gap);
    ++measured;
  }
  std::printf("hand-over figure: worst %" PRIu64 " cycles over %u hand-overs (limit 300)\n", worst, measured);
  env.check(measured == 7, "seven hand-overs measured");
  env.check(worst <= 300, "hand-over of " + std::to_string(worst) + " cycles exceeds 300");
}
Register r_handover("top_handover", top_handover);

// ABORT WITH READS OUTSTANDING

void top_abort(Env& env) {
  const ParamSet& ps = cel::test_set("small-r-t256");
  boot_with(env, ps);
  Key key = make_key(ps, 9);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK");
  flush(env);
  env.mem.cfg.read_latency = 80;
  env.mem.cfg.interleave = true;
  env.mem.cfg.r_valid_pct = 80;
  Signed big = make_signed(ps, key, 900, 16384);
  Signed small = make_signed(ps, key, 910, 100);
  unsigned victim = env.verify_job(0, 0, big.msg, big.sig, Status::kAborted, "VERIFY aborted with reads outstanding");
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY after the abort");
  unsigned bystander = env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY named by an abort while waiting");
  env.doorbell();
  env.wait_until([&] { return env.mem.reads_outstanding(1) >= 4 && running(env, victim); }, 400000,
                 "four data reads outstanding in the first job");
  env.write(CEL_REG_ABORT, bystander & CEL_RING_IDX_MASK);  // not running: ignored
  unsigned outstanding = env.mem.reads_outstanding();
  env.write(CEL_REG_ABORT, victim & CEL_RING_IDX_MASK);
  std::printf("abort written with %u read bursts outstanding\n", outstanding);
  env.drain();
  env.run(200);
  env.check(env.mem.reads_outstanding() == 0, "every read burst drained after the abort");
  env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE, "STATUS.IDLE once the ring is empty");
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(!alarm, "an abort raises no alarm, ALARM_CAUSE reads " + hex32(alarm));
}
Register r_abort("top_abort", top_abort);

// BUS ERRORS

void top_slverr(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  boot_with(env, ps);
  Key key = make_key(ps, 11);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK");
  flush(env);
  Signed big = make_signed(ps, key, 1100, 4096);
  Signed small = make_signed(ps, key, 1110, 50);

  // SLVERR in the middle of a message read
  Job job = bare_job(env, CEL_OP_VERIFY, 0, 0);
  job.msg_addr = env.place(big.msg);
  job.msg_len = static_cast<uint32_t>(big.msg.size());
  job.sig_addr = env.place(big.sig);
  job.sig_len = static_cast<uint32_t>(big.sig.size());
  uint64_t middle = (job.msg_addr + 2048) & ~7ull;
  env.mem.errors.push_back({true, middle, middle + 8, 2, 1});
  env.post(job, expect(Status::kBusError, "SLVERR in the middle of the message"));
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY after SLVERR");
  flush(env);

  // DECERR on a descriptor read: BUS_ERROR with tag 0
  unsigned index = env.posted();
  uint64_t desc = env.ring_base() + 64ull * (index % env.ring_size());
  env.mem.errors.push_back({true, desc, desc + 64, 3, -1});
  Expect e = expect(Status::kBusError, "DECERR on the descriptor read");
  e.tag_zero = true;
  Job victim = bare_job(env, CEL_OP_VERIFY, 0, 0);
  env.post(victim, e);
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY after the descriptor DECERR");
  flush(env);
  env.mem.errors.back().remaining = 0;

  // DECERR on the signature, SLVERR on a public key
  job = bare_job(env, CEL_OP_VERIFY, 0, 0);
  job.msg_addr = env.place(small.msg);
  job.msg_len = static_cast<uint32_t>(small.msg.size());
  job.sig_addr = env.place(small.sig);
  job.sig_len = static_cast<uint32_t>(small.sig.size());
  env.mem.errors.push_back({true, job.sig_addr + 200, job.sig_addr + 208, 3, 1});
  env.post(job, expect(Status::kBusError, "DECERR on a signature read"));
  Job imp = bare_job(env, CEL_OP_IMPORT_PK, 0, 4);
  imp.pk_addr = env.place(key.pk);
  imp.pk_len = static_cast<uint32_t>(key.pk.size());
  env.mem.errors.push_back({true, imp.pk_addr, imp.pk_addr + 8, 2, 1});
  env.post(imp, expect(Status::kBusError, "SLVERR on a public key read"));
  flush(env);
  env.check(!(env.read(CEL_REG_SLOT_VALID) & (1u << 4)), "slot 4 stays empty after the failed import");
  env.import_pk(0, 4, key.pk, Status::kOk, "IMPORT_PK after the failed one");
  env.verify_job(0, 4, small.msg, small.sig, Status::kOk, "VERIFY with the imported key");
  flush(env);

  // SLVERR on a completion write stops the ring
  index = env.posted();
  uint64_t cpl = env.cpl_base() + 16ull * (index % env.ring_size());
  env.mem.errors.push_back({false, cpl, cpl + 16, 2, 1});
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY whose completion write fails");
  env.doorbell();
  env.wait_until([&] { return env.pending() == 0; }, 400000, "the failing completion write");
  env.wait_until([&] { return (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR) != 0; }, 2000,
                 "IRQ_STATUS.RING_ERROR after the completion write error");
  env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED, "STATUS.RING_STOPPED after the completion write error");
  size_t reads = env.mem.ar_log.size();
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "job posted to a stopped ring");
  env.doorbell();
  env.run(3000);
  env.check(env.mem.ar_log.size() == reads, "a stopped ring fetches nothing");
  env.forget_pending("ring stopped, firmware resets it");
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_RING_ERROR);
  env.ring_setup(16);
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED), "RING_RESET clears the stopped state");
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY after RING_RESET");
  flush(env);
}
Register r_slverr("top_slverr", top_slverr);

// RESET

void top_reset(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  boot_with(env, ps);
  Key key = make_key(ps, 13);
  env.import_pk(0, 1, key.pk, Status::kOk, "IMPORT_PK");
  env.import_pk(0, 2, key.pk, Status::kOk, "IMPORT_PK");
  flush(env);
  Signed big = make_signed(ps, key, 1300, 8192);
  Signed small = make_signed(ps, key, 1310, 64);

  // reset in mid-traffic, then an APB read in the first cycle
  env.mem.cfg.read_latency = 40;
  env.verify_job(0, 1, big.msg, big.sig, Status::kOk, "VERIFY cut by reset");
  env.doorbell();
  env.wait_until([&] { return env.mem.reads_outstanding(1) >= 2; }, 400000, "data reads in flight");
  env.reset();
  bool slverr = true;
  uint32_t id = env.read(CEL_REG_ID, &slverr);
  env.check(id == CEL_ID_VALUE && !slverr, "ID read starting in the first cycle after reset: " + hex32(id));
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_READY) != 0; }, 600000, "STATUS.READY");
  env.check(((env.read(CEL_REG_PS_STATUS) >> CEL_PS_STATUS_LOADED_SHIFT) & CEL_PS_STATUS_LOADED_MASK) == 0,
            "no set loaded after reset");
  env.check(env.read(CEL_REG_SLOT_VALID) == 0, "every slot empty after reset");
  env.check(env.read(CEL_REG_RING_CONS) == 0 && env.cpl_prod() == 0, "ring indices cleared by reset");

  // a load in the first cycle after reset, and one staged during the sweep
  env.reset();
  env.check(!env.write(CEL_REG_PS_LOAD, 0), "PS_LOAD in the first cycle after reset answered with PSLVERR");
  env.check(env.finish_load(0, nullptr) == cel::LoadResult::kNotReady, "load in the first cycle after reset reports NOT_READY");
  env.stage_set(ps);
  if (env.read(CEL_REG_STATUS) & CEL_STATUS_READY) {
    env.error("the sweep ended before a staged load could be tried, so NOT_READY with legal fields was not exercised");
  } else {
    env.write(CEL_REG_PS_LOAD, 0);
    env.check(env.finish_load(0, nullptr) == cel::LoadResult::kNotReady, "staged load during the sweep reports NOT_READY");
  }
  env.check(((env.read(CEL_REG_PS_STATUS) >> CEL_PS_STATUS_LOADED_SHIFT) & CEL_PS_STATUS_LOADED_MASK) == 0,
            "a NOT_READY load leaves the set unloaded");
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_READY) != 0; }, 600000, "STATUS.READY");
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load after the sweep");
  env.ring_setup(16);
  env.import_pk(0, 1, key.pk, Status::kOk, "IMPORT_PK after reset");
  env.verify_job(0, 1, small.msg, small.sig, Status::kOk, "VERIFY with the table built after the sweep");
  flush(env);

  // a doorbell in the first cycle after reset: recorded, fetched only after READY
  const uint64_t ring = 0x2200000000ull, cpl = 0x2200010000ull;
  Job odd = bare_job(env, 0x3F, 0, 0);
  env.mem.write(ring, odd.encode());
  env.reset();
  uint64_t released = env.reset_release_cycle();
  env.write(CEL_REG_RING_PROD, 1);
  env.ring_config(16, ring, cpl, false);
  env.adopt(odd, expect(Status::kBadJob, "unknown opcode rung in the first cycle after reset"));
  uint64_t last_not_ready = env.cycle;
  env.wait_until(
      [&] {
        bool ready = env.read(CEL_REG_STATUS) & CEL_STATUS_READY;
        if (!ready) last_not_ready = env.cycle - 1;  // cycle in which PRDATA was sampled
        return ready;
      },
      600000, "STATUS.READY");
  size_t fetch = env.mem.ar_log.size();
  for (size_t j = 0; j < env.mem.ar_log.size(); ++j)
    if (env.mem.ar_log[j].ar_cycle >= released) {
      fetch = j;
      break;
    }
  env.wait_until([&] { return env.mem.ar_log.size() > fetch; }, 5000, "the descriptor fetch after READY");
  env.check(env.mem.ar_log[fetch].ar_cycle > last_not_ready,
            "no descriptor fetched before STATUS.READY: fetch in cycle " + std::to_string(env.mem.ar_log[fetch].ar_cycle) +
                ", STATUS.READY read as 0 in cycle " + std::to_string(last_not_ready));
  env.check(env.mem.ar_log[fetch].addr == ring, "first read after reset is descriptor 0");
  env.wait_until([&] { return env.pending() == 0; }, 200000, "the completion of the early doorbell");
  // CPL_PROD counts a completion once its write response has arrived
  env.wait_until([&] { return env.cpl_prod() == 1; }, 2000, "CPL_PROD after the early doorbell job");
  env.consume(1);

  // a lifecycle change during a job
  env.ring_setup(16);
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load");
  env.import_pk(0, 1, key.pk, Status::kOk, "IMPORT_PK");
  env.import_pk(0, 2, key.pk, Status::kOk, "IMPORT_PK");
  flush(env);
  unsigned victim = env.verify_job(0, 1, big.msg, big.sig, Status::kFault, "VERIFY during a lifecycle change");
  env.verify_job(0, 2, small.msg, small.sig, Status::kKeyPolicy, "VERIFY after the slots were zeroized");
  env.doorbell();
  env.wait_until([&] { return env.mem.reads_outstanding(1) >= 2 && running(env, victim); }, 400000, "the job's data reads");
  env.lc_state = CEL_LC_PROD;
  env.drain();
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(cause & CEL_ALARM_LC_CHANGE, "ALARM_CAUSE.LC_CHANGE after TEST to PROD, read " + hex32(cause));
  env.check(!(cause & CEL_ALARM_LC_INVALID), "no LC_INVALID for a legal PROD value");
  env.check(env.dut()->alarm_o, "alarm_o high");
  env.check(env.read(CEL_REG_SLOT_VALID) == 0, "every slot zeroized by the lifecycle change");
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_LC_TEST), "STATUS.LC_TEST clear in PROD");
  env.check((env.read(CEL_REG_LC_STATE) & 0xFF) == CEL_LC_PROD, "LC_STATE shows PROD");
  env.check(env.write(CEL_REG_TEST_SEED(0), 1), "TEST_SEED write in PROD answered with PSLVERR");
  env.write(CEL_REG_ALARM_CAUSE, 0xFF);
  env.run(2);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0 && !env.dut()->alarm_o, "ALARM_CAUSE cleared, alarm_o low");
  env.lc_state = 0x00;
  env.run(20);
  cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(cause & CEL_ALARM_LC_INVALID, "ALARM_CAUSE.LC_INVALID for lifecycle value 0x00, read " + hex32(cause));
  env.import_pk(0, 3, key.pk, Status::kOk, "IMPORT_PK after the lifecycle change");
  env.verify_job(0, 3, small.msg, small.sig, Status::kOk, "VERIFY after the lifecycle change");
  flush(env);

  // quiesce, then a reset of the engine alone
  unsigned first = env.verify_job(0, 3, big.msg, big.sig, Status::kOk, "VERIFY running when quiesce is requested");
  env.verify_job(0, 3, small.msg, small.sig, Status::kOk, "VERIFY queued behind quiesce");
  env.verify_job(0, 3, small.msg, small.sig, Status::kOk, "VERIFY queued behind quiesce");
  env.doorbell();
  env.wait_until([&] { return running(env, first); }, 200000, "the first job to run");
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_QUIESCE);
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 800000, "STATUS.IDLE under quiesce");
  env.check(env.mem.reads_outstanding() == 0 && env.mem.writes_unanswered(0) == 0 && env.mem.writes_unanswered(1) == 0,
            "no AXI transfer outstanding when STATUS.IDLE is set");
  unsigned started = env.read(CEL_REG_RING_CONS);
  env.check(env.completions.size() > 0 && env.cpl_prod() == started, "every started job completed before STATUS.IDLE");
  env.forget_pending("jobs not started before the engine-only reset");
  env.reset(5, false);
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_READY) != 0; }, 600000, "STATUS.READY");
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load after the engine-only reset");
  env.ring_setup(16);
  env.import_pk(0, 1, key.pk, Status::kOk, "IMPORT_PK after the engine-only reset");
  env.verify_job(0, 1, small.msg, small.sig, Status::kOk, "VERIFY after the engine-only reset");
  flush(env);
}
Register r_reset("top_reset", top_reset);

// DESIGN-REVIEW CASES

// R1: loading set 1 with other p, z, g while set 0 is used
void top_r1_set_isolation(Env& env) {
  const ParamSet& set0 = cel::test_set("tiny-r-t128");
  const ParamSet& set1 = cel::test_set("tiny-g-f128");
  boot_with(env, set0);
  Key key0 = make_key(set0, 21), key1 = make_key(set1, 22);
  env.import_pk(0, 0, key0.pk, Status::kOk, "IMPORT_PK set 0");
  flush(env);
  unsigned gen0 = gen_of(env, 0);
  Signed big = make_signed(set0, key0, 2100, 16384);
  unsigned long_job = env.verify_job(0, 0, big.msg, big.sig, Status::kOk, "long VERIFY on set 0");
  for (unsigned j = 0; j < 3; ++j) {
    Signed s = make_signed(set0, key0, 2110 + 10 * j, 40);
    env.verify_job(0, 0, s.msg, s.sig, Status::kOk, "VERIFY on set 0 queued behind the loads");
  }
  env.doorbell();
  env.wait_until([&] { return running(env, long_job); }, 200000, "the long set-0 job to run");
  env.check(env.load_set(1, set1) == cel::LoadResult::kOk, "load of set 1 while set 0 runs");
  env.check(env.load_set(0, set0, false) == cel::LoadResult::kSetBusy, "reload of the running set reports SET_BUSY");
  env.check(running(env, long_job), "the long job still ran during both loads");
  env.drain();
  env.check(gen_of(env, 0) == gen0, "SET_BUSY leaves the generation of set 0");

  env.import_pk(1, 1, key1.pk, Status::kOk, "IMPORT_PK set 1");
  Signed s1 = make_signed(set1, key1, 2200, 70);
  Signed s0 = make_signed(set0, key0, 2210, 70);
  env.verify_job(1, 1, s1.msg, s1.sig, Status::kOk, "VERIFY on set 1");
  env.verify_job(0, 0, s0.msg, s0.sig, Status::kOk, "VERIFY on set 0 after set 1 was loaded");
  env.verify_job(1, 1, s0.msg, s0.sig, cel::verify(set1, key1.pk, s0.msg, s0.sig), "set-0 signature against set 1");
  flush(env);
}
Register r_r1("top_r1_set_isolation", top_r1_set_isolation);

// R2: a reload bumps the generation, the old key gets KEY_POLICY, the cache misses
void top_r2_reload(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  ParamSet changed = cel::make_set("tiny-r-t128-k7", ps.variant, ps.tree, ps.lambda, ps.p, ps.z, ps.g, ps.n, 7, 0, ps.t, ps.w);
  boot_with(env, ps);
  Bytes seed_sk = cel::test_bytes(23, 32);
  Key old_key = cel::keygen(ps, seed_sk), new_key = cel::keygen(changed, seed_sk);
  env.check(old_key.seed_pk == new_key.seed_pk, "model: both keys share seed_pk, so a stale cache tag would hit");
  env.import_pk(0, 0, old_key.pk, Status::kOk, "IMPORT_PK");
  Signed s = make_signed(ps, old_key, 2300, 50);
  env.verify_job(0, 0, s.msg, s.sig, Status::kOk, "VERIFY filling the matrix cache");
  flush(env);
  unsigned gen = gen_of(env, 0);

  env.check(env.load_set(0, changed) == cel::LoadResult::kOk, "reload of set 0 with k = 7");
  env.check(gen_of(env, 0) == ((gen + 1) & 0xFF), "generation bumped by the reload");
  env.check(((slot_info(env, 0) >> CEL_SLOT_INFO_GEN_SHIFT) & CEL_SLOT_INFO_GEN_MASK) == gen, "slot 0 keeps the old generation");
  Signed t = make_signed(changed, new_key, 2310, 50);
  env.verify_job(0, 0, s.msg, s.sig, Status::kKeyPolicy, "VERIFY with a key of the old generation");
  env.import_pk(0, 1, new_key.pk, Status::kOk, "IMPORT_PK under the reloaded set");
  env.verify_job(0, 1, t.msg, t.sig, Status::kOk, "VERIFY under the reloaded set (V^T re-expanded)");
  env.verify_job(0, 1, s.msg, s.sig, cel::verify(changed, new_key.pk, s.msg, s.sig), "old-set signature under the new set");
  flush(env);

  env.check(env.load_set(0, changed) == cel::LoadResult::kOk, "identical reload");
  env.verify_job(0, 1, t.msg, t.sig, Status::kKeyPolicy, "VERIFY after an identical reload");
  flush(env);
}
Register r_r2("top_r2_reload", top_r2_reload);

// R12: reset with eight reads outstanding, and a stray R beat
void top_r12_reset_outstanding(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  boot_with(env, ps);
  Key key = make_key(ps, 31);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK");
  flush(env);
  Signed big = make_signed(ps, key, 3100, 16384);
  Signed small = make_signed(ps, key, 3110, 30);
  env.mem.cfg.read_latency = 200;
  env.verify_job(0, 0, big.msg, big.sig, Status::kOk, "VERIFY cut by reset");
  env.doorbell();
  for (unsigned j = 0; j < 6000 && env.mem.reads_outstanding() < 8 && env.pending(); ++j) env.tick();
  if (env.pending() == 0 || env.mem.reads_outstanding() < 8) {
    size_t most = env.mem.max_reads_outstanding;
    env.error("never had eight read bursts outstanding on a 16 KiB message at latency 200, most seen " + std::to_string(most));
    env.wait_until([&] { return env.mem.reads_outstanding() >= std::max<size_t>(1, most) || env.pending() == 0; }, 20000,
                   "the most read bursts seen outstanding");
  }
  std::printf("reset with %u read bursts outstanding\n", env.mem.reads_outstanding());
  env.reset();
  env.mem.cfg.read_latency = 20;
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_READY) != 0; }, 600000, "STATUS.READY");
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load after reset");
  size_t first_read = env.mem.ar_log.size();
  env.ring_setup(16);
  env.import_pk(0, 0, key.pk, Status::kOk, "IMPORT_PK after reset");
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY after reset");
  flush(env);
  env.check(env.mem.ar_log.size() > first_read && env.mem.ar_log[first_read].id == 0 &&
                env.mem.ar_log[first_read].addr == env.ring_base(),
            "first read after reset is the descriptor fetch of index 0");

  // a subordinate that was not reset: an R beat with nothing outstanding
  env.run(100);
  env.mem.inject_stray_beat(0);
  for (unsigned j = 0; j < 5000 && !(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR); ++j) env.tick();
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR,
            std::string("RING_ERROR after an R beat with nothing outstanding; the beat was ") +
                (env.mem.r_offered() ? "never accepted (RREADY low)" : "accepted"));
  env.mem.reset();
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_RING_ERROR);
  env.ring_setup(16);
  env.verify_job(0, 0, small.msg, small.sig, Status::kOk, "VERIFY after RING_RESET");
  flush(env);
}
Register r_r12("top_r12_reset_outstanding", top_r12_reset_outstanding);

// R13: two slots sharing seed_pk with different s
void top_r13_shared_seed_pk(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_with(env, ps);
  Bytes seed_pk = cel::test_bytes(41, 2 * d.lb);
  Key a = cel::keygen_expanded(ps, cel::test_bytes(42, 2 * d.lb), seed_pk);
  Key b = cel::keygen_expanded(ps, cel::test_bytes(43, 2 * d.lb), seed_pk);
  env.check(a.s != b.s, "model: keys differ in s");
  Signed sa = make_signed(ps, a, 4100, 60), sb = make_signed(ps, b, 4110, 60);
  env.import_pk(0, 0, a.pk, Status::kOk, "IMPORT_PK key a");
  env.import_pk(0, 1, b.pk, Status::kOk, "IMPORT_PK key b");
  env.verify_job(0, 0, sa.msg, sa.sig, Status::kOk, "key a, its own signature");
  env.verify_job(0, 1, sb.msg, sb.sig, Status::kOk, "key b after key a (cache hit, other s)");
  env.verify_job(0, 1, sa.msg, sa.sig, cel::verify(ps, b.pk, sa.msg, sa.sig), "key b, signature of a");
  env.verify_job(0, 0, sb.msg, sb.sig, cel::verify(ps, a.pk, sb.msg, sb.sig), "key a, signature of b");
  env.verify_job(0, 0, sa.msg, sa.sig, Status::kOk, "key a again");
  flush(env);

  // a VERIFY aborted early must not leave a tag over a half-built bank
  Key c = make_key(ps, 44);
  Signed sc = make_signed(ps, c, 4200, 8192);
  env.import_pk(0, 2, c.pk, Status::kOk, "IMPORT_PK key c");
  flush(env);
  unsigned early = env.verify_job(0, 2, sc.msg, sc.sig, Status::kAborted, "key c, aborted at its start");
  env.verify_job(0, 2, sc.msg, sc.sig, Status::kOk, "key c after the aborted job");
  env.doorbell();
  env.wait_until([&] { return running(env, early); }, 200000, "the job to start");
  env.write(CEL_REG_ABORT, early & CEL_RING_IDX_MASK);
  env.drain();
}
Register r_r13("top_r13_shared_seed_pk", top_r13_shared_seed_pk);

// KEYGEN, SIGN AND PRESIGN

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
}

void use_test_seeds(Env& env, bool on) {
  uint32_t ctrl = env.read(CEL_REG_CTRL);
  env.write(CEL_REG_CTRL, on ? ctrl | CEL_CTRL_TEST_SEEDS : ctrl & ~CEL_CTRL_TEST_SEEDS);
}

// Written data must hold no secret seed.
void check_no_secret(Env& env, const Bytes& secret, const std::string& what) {
  for (const WriteBurst& wb : env.mem.write_log) {
    if (std::search(wb.data.begin(), wb.data.end(), secret.begin(), secret.begin() + 16) != wb.data.end())
      env.error(what + " seen on the write data channel");
  }
}

unsigned keygen_job(Env& env, unsigned set, unsigned slot, const ParamSet& ps, std::function<Bytes()> seed_sk,
                    const std::string& what) {
  Derived d = cel::derive(ps);
  Job job = bare_job(env, CEL_OP_KEYGEN, set, slot);
  job.pk_addr = env.alloc(d.pk_bytes);
  job.pk_len = d.pk_bytes;
  Expect e = expect(Status::kOk, what, d.pk_bytes);
  uint64_t addr = job.pk_addr;
  e.check = [&env, ps, addr, seed_sk, what] {
    Key key = cel::keygen(ps, seed_sk());
    Bytes got = env.mem.read(addr, key.pk.size());
    env.check(got == key.pk, what + ": public key differs from the model");
    check_no_secret(env, key.seed_sk, what + ": seed_sk");
    check_no_secret(env, key.seed_e, what + ": seed_e");
  };
  return env.post(job, e);
}

unsigned sign_job(Env& env, unsigned set, unsigned slot, uint8_t flags, const ParamSet& ps, const Bytes& msg,
                  std::function<Bytes()> expected, const std::string& what, Status status = Status::kOk) {
  Derived d = cel::derive(ps);
  Job job = bare_job(env, CEL_OP_SIGN, set, slot);
  job.flags = flags;
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = env.alloc(d.sig_bytes + 16);
  job.sig_len = d.sig_bytes + 16;
  Expect e = expect(status, what, status == Status::kOk ? d.sig_bytes : 0);
  uint64_t addr = job.sig_addr;
  if (status == Status::kOk) {
    e.check = [&env, addr, expected, what] {
      Bytes want = expected();
      Bytes got = env.mem.read(addr, want.size());
      if (got != want) {
        size_t j = 0;
        while (j < want.size() && got[j] == want[j]) ++j;
        env.error(what + ": signature differs from the model at byte " + std::to_string(j));
      }
    };
  }
  return env.post(job, e);
}

void top_keygen(Env& env) {
  const ParamSet& ps0 = cel::test_set("tiny-r-t128");
  const ParamSet& ps1 = cel::test_set("small-g-f256");
  boot_with(env, ps0);
  env.check(env.load_set(1, ps1) == cel::LoadResult::kOk, "load of set 1");
  Bytes seed = cel::test_input("keygen.seed"), salt = cel::test_input("keygen.salt");
  set_test_seeds(env, seed, salt);
  use_test_seeds(env, true);
  keygen_job(env, 0, 0, ps0, [=] { return Bytes(seed.begin(), seed.begin() + 32); }, "KEYGEN from test seeds");
  flush(env);
  uint32_t info = slot_info(env, 0);
  env.check((info & 1) && ((info >> CEL_SLOT_INFO_POLICY_SHIFT) & 3u) == CEL_POLICY_SIGN_VERIFY,
            "SLOT_INFO after KEYGEN: valid, sign and verify, read " + hex32(info));

  use_test_seeds(env, false);
  // words are used in arrival order, so the first TRNG job after reset takes
  // the words the entropy buffer accepted first, even during earlier jobs
  size_t from = env.trng.first_since_reset;
  keygen_job(env, 1, 1, ps1, [&env, from] { return env.trng.bytes_from(from, 64); }, "KEYGEN from the TRNG");
  flush(env);
  env.post(bare_job(env, CEL_OP_KEYGEN, 0, 0), expect(Status::kBadJob, "KEYGEN with a short pk buffer"));
  Job full = bare_job(env, CEL_OP_KEYGEN, 0, 0);
  full.pk_addr = env.alloc(64);
  full.pk_len = 64;
  env.post(full, expect(Status::kKeyPolicy, "KEYGEN into a full slot"));
  env.post(bare_job(env, CEL_OP_ZEROIZE_SLOT, 0, 0), expect(Status::kOk, "ZEROIZE_SLOT"));
  flush(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u << 1), "slot 0 erased, slot 1 kept");
}
Register r_keygen("top_keygen", top_keygen);
// A KEYGEN that ends with BUS_ERROR or ABORTED leaves its slot empty and reusable
void top_keygen_cleanup(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  Derived d = cel::derive(ps);
  boot_with(env, ps);
  Bytes seed = cel::test_input("keygen_cleanup.seed"), salt = cel::test_input("keygen_cleanup.salt");
  set_test_seeds(env, seed, salt);
  use_test_seeds(env, true);

  Job failed = bare_job(env, CEL_OP_KEYGEN, 0, 2);
  failed.pk_addr = env.alloc(d.pk_bytes);
  failed.pk_len = d.pk_bytes;
  env.mem.errors.push_back({false, failed.pk_addr, failed.pk_addr + d.pk_bytes, 2, -1});
  env.post(failed, expect(Status::kBusError, "KEYGEN with SLVERR on the public key write"));
  flush(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == 0, "slot 2 empty after the bus error");

  env.mem.cfg.write_latency = 3000;
  Job victim = bare_job(env, CEL_OP_KEYGEN, 0, 2);
  victim.pk_addr = env.alloc(d.pk_bytes);
  victim.pk_len = d.pk_bytes;
  unsigned index = env.post(victim, expect(Status::kAborted, "KEYGEN aborted while its write waits"));
  env.doorbell();
  env.wait_until([&] { return running(env, index) && env.mem.write_log.size() > 0; }, 200000,
                 "the public key write of the KEYGEN");
  env.write(CEL_REG_ABORT, index & CEL_RING_IDX_MASK);
  env.drain();
  env.check(env.read(CEL_REG_SLOT_VALID) == 0, "slot 2 empty after the abort");
  env.mem.cfg.write_latency = 6;

  keygen_job(env, 0, 2, ps, [=] { return Bytes(seed.begin(), seed.begin() + 2 * d.lb); }, "KEYGEN into the same slot");
  flush(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u << 2), "slot 2 valid after the KEYGEN");
  Key key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  Signed s = make_signed(ps, key, 5500, 70);
  env.verify_job(0, 2, s.msg, s.sig, Status::kOk, "VERIFY with the generated slot");
  flush(env);
}
Register r_keygen_cleanup("top_keygen_cleanup", top_keygen_cleanup);


void top_sign(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  Derived d = cel::derive(ps);
  boot_with(env, ps);
  Bytes seed = cel::test_input("sign.seed"), salt = cel::test_input("sign.salt");
  set_test_seeds(env, seed, salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  keygen_job(env, 0, 0, ps, [=] { return key.seed_sk; }, "KEYGEN");
  Bytes msg = cel::test_input("sign.msg");
  Bytes round_seed(seed.begin(), seed.begin() + d.lb), round_salt(salt.begin(), salt.begin() + 2 * d.lb);
  auto expected = [=] { return cel::sign(ps, key, round_seed, round_salt, msg); };
  sign_job(env, 0, 0, 0, ps, msg, expected, "SIGN from test seeds");
  sign_job(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, expected, "SIGN with verify after sign");
  flush(env);
  use_test_seeds(env, false);
  // words are used in arrival order, so the first TRNG job after reset takes
  // the words the entropy buffer accepted first, even during earlier jobs
  size_t from = env.trng.first_since_reset;
  sign_job(env, 0, 0, 0, ps, msg,
           [&env, ps, key, msg, from, d] {
             Bytes rnd = env.trng.bytes_from(from, 3 * d.lb);
             return cel::sign(ps, key, Bytes(rnd.begin(), rnd.begin() + d.lb), Bytes(rnd.begin() + d.lb, rnd.end()), msg);
           },
           "SIGN from the TRNG");
  flush(env);
  Bytes sig = expected();
  env.verify_job(0, 0, msg, sig, Status::kOk, "VERIFY of the engine's signature with the KEYGEN slot");
  Job small = bare_job(env, CEL_OP_SIGN, 0, 0);
  small.sig_addr = env.alloc(d.sig_bytes);
  small.sig_len = d.sig_bytes - 1;
  env.post(small, expect(Status::kBadJob, "SIGN with a short signature buffer"));
  flush(env);
}
Register r_sign("top_sign", top_sign);

// R10: a parked presign survives VERIFY and IMPORT_PK of other slots
void top_r10_presign_parked(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_with(env, ps);
  Bytes seed = cel::test_input("presign_parked.seed"), salt = cel::test_input("presign_parked.salt");
  set_test_seeds(env, seed, salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  keygen_job(env, 0, 0, ps, [=] { return key.seed_sk; }, "KEYGEN");
  Job pre = bare_job(env, CEL_OP_PRESIGN, 0, 0);
  env.post(pre, expect(Status::kOk, "PRESIGN"));
  flush(env);
  uint32_t parked = env.read(CEL_REG_PRESIGN);
  env.check((parked & CEL_PRESIGN_PARKED) && ((parked >> CEL_PRESIGN_SLOT_SHIFT) & CEL_PRESIGN_SLOT_MASK) == 0,
            "PRESIGN register shows a presign parked for slot 0, read " + hex32(parked));

  Key other = make_key(ps, 73);
  Signed s = make_signed(ps, other, 7300, 90);
  env.import_pk(0, 1, other.pk, Status::kOk, "IMPORT_PK of another slot");
  env.verify_job(0, 1, s.msg, s.sig, Status::kOk, "VERIFY of another slot");
  Bytes msg = cel::test_input("presign_parked.msg");
  Bytes round_seed(seed.begin(), seed.begin() + d.lb), round_salt(salt.begin(), salt.begin() + 2 * d.lb);
  sign_job(env, 0, 0, CEL_FLAG_USE_PRESIGN, ps, msg, [=] { return cel::sign(ps, key, round_seed, round_salt, msg); },
           "SIGN with the parked presign");
  sign_job(env, 0, 0, CEL_FLAG_USE_PRESIGN, ps, msg, nullptr, "second SIGN with use presign", Status::kNoPresign);
  flush(env);
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), "presign consumed");
}
Register r_r10("top_r10_presign_parked", top_r10_presign_parked);

// R11: completion only after the data write responses; the next job reads the new data
void top_r11_cpl_order(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_with(env, ps);
  Bytes seed = cel::test_input("cpl_order.seed"), salt = cel::test_input("cpl_order.salt");
  set_test_seeds(env, seed, salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  env.mem.cfg.write_latency = 300;
  env.mem.cfg.commit_at_b = true;

  Job kg = bare_job(env, CEL_OP_KEYGEN, 0, 0);
  kg.pk_addr = env.alloc(d.pk_bytes);
  kg.pk_len = d.pk_bytes;
  env.post(kg, expect(Status::kOk, "KEYGEN with slow write responses", d.pk_bytes));
  Job imp = bare_job(env, CEL_OP_IMPORT_PK, 0, 1);
  imp.pk_addr = kg.pk_addr;
  imp.pk_len = d.pk_bytes;
  env.post(imp, expect(Status::kOk, "IMPORT_PK of the key just written"));
  Signed s = make_signed(ps, key, 8100, 40);
  env.verify_job(0, 1, s.msg, s.sig, Status::kOk, "VERIFY with the imported copy");
  flush(env);

  uint64_t last_b = 0;
  for (const WriteBurst& wb : env.mem.write_log)
    if (wb.id == 1 && wb.addr < kg.pk_addr + d.pk_bytes && wb.addr + wb.data.size() > kg.pk_addr)
      last_b = std::max(last_b, wb.b_cycle);
  env.check(last_b > 0, "KEYGEN wrote the public key");
  for (const ReadBurst& rb : env.mem.ar_log)
    if (rb.id == 1 && rb.addr < kg.pk_addr + d.pk_bytes && rb.addr + 8ull * (rb.len + 1) > kg.pk_addr)
      env.check(rb.ar_cycle > last_b, "IMPORT_PK read the key only after KEYGEN's write responses");
}
Register r_r11("top_r11_cpl_order", top_r11_cpl_order);

}  // namespace
}  // namespace tb

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::string name;
  uint64_t seed = 1;
  for (int j = 1; j < argc; ++j) {
    if (!std::strncmp(argv[j], "+test=", 6)) name = argv[j] + 6;
    if (!std::strncmp(argv[j], "+seed=", 6)) seed = std::strtoull(argv[j] + 6, nullptr, 0);
  }
  double wall = 600.0;
  for (int j = 1; j < argc; ++j)
    if (!std::strncmp(argv[j], "+wall=", 6)) wall = std::strtod(argv[j] + 6, nullptr);
  auto& tests = tb::registry();
  if (!tests.count(name)) {
    std::printf("unknown test '%s'; tests:", name.c_str());
    for (auto& t : tests) std::printf(" %s", t.first.c_str());
    std::printf("\n");
    return 2;
  }
  tb::Env env(name, seed, argc, argv);
  env.wall_limit = wall;
  try {
    tests[name](env);
  } catch (const tb::Fatal& f) {
    env.error(f.what());
    env.diagnose();
  } catch (const std::exception& ex) {
    env.error(std::string("exception: ") + ex.what());
  }
  return env.finish();
}
