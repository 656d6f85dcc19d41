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

// BENCH

struct Rig : FaultBench {
  Rig(Env& e, const ParamSet& set) : FaultBench(e, set, 31) {}
};

// CHECKS

// the ring runs on: a KEYGEN and a VERIFY under the new key, both against the model
void expect_next_jobs(Rig& r, unsigned slot, const std::string& what) {
  r.keygen(slot, Status::kOk, what + ": next KEYGEN");
  SignedMsg s = sign_for(r.ps, r.key, r.env.seed * 10 + 7, 45);
  r.env.verify_job(0, slot, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(r.env);
  expect_no_alarm(r.env, what + ": next jobs");
}

// An action `at` cycles after the status of the job that gate() names is
// decided (cel_seq in JOB_RESULT), and release() `hold` cycles after that.
struct AfterDecision {
  Env& env;
  fault::Signal state{kDut + ".u_seq.state_q"};
  std::function<void()> action, release;
  std::function<bool()> gate = [] { return true; };  // the job whose decision counts is the one held
  uint64_t at, hold;
  uint64_t decided = 0, acted = 0, released = 0;
  AfterDecision(Env& e, uint64_t a, uint64_t h, std::function<void()> act, std::function<void()> rel)
      : env(e), action(std::move(act)), release(std::move(rel)), at(a), hold(h) {}
  void poll() {
    if (!decided) {
      if (state.get()[0] != kSeqResult || !gate()) return;
      decided = env.cycle;
      std::printf("[%" PRIu64 "] status decided\n", env.cycle);
      return;
    }
    if (!acted) {
      if (env.cycle - decided < at) return;
      acted = env.cycle;
      action();
      return;
    }
    if (!released && env.cycle - acted >= hold) {
      released = env.cycle;
      release();
    }
  }
};

// Jobs that end at their start checks, posted one at a time while no
// completion address is taken, until one of them does not start: its
// predecessor's completion then waits in the job queue. Returns how many
// completions the engine takes in before that.
unsigned completions_taken_while_held(Env& env, unsigned slot) {
  env.mem.cfg.hold_cpl_aw = true;
  unsigned started = 0;
  for (unsigned n = 1; n <= 8; ++n) {
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, slot),
             expect_status(Status::kOk, "ZEROIZE_SLOT with completions held"));
    env.doorbell();
    env.run(300);
    unsigned cons = env.read(CEL_REG_RING_CONS) & CEL_RING_IDX_MASK;
    unsigned first = (env.posted() - n) & CEL_RING_IDX_MASK;
    started = (cons - first) & CEL_RING_IDX_MASK;
    if (started < n) break;
  }
  env.mem.cfg.hold_cpl_aw = false;
  env.drain();
  std::printf("with completions held, %u jobs started, so %u completions were taken in\n", started, started - 1);
  env.check(started >= 1 && started <= 7, "jobs started with completions held: " + std::to_string(started));
  return started - 1;
}

// JOB QUEUE HELD FIELDS

// A SIGN with verify after sign. In the first cycle after its status is
// decided in which the job queue holds the SIGN's byte count for the record,
// so its completion waits to be written, one bit of a field held for the
// record is flipped. The job's own entry gets FAULT with zero output bytes (a
// zero tag when the tag was hit), PARITY is set, the fault is one outside a
// job from no key slot check, so every key is kept, the signature written
// before the decision stays in host memory, and the KEYGEN behind the SIGN
// runs.
void held_field(Env& env, const std::string& flop, unsigned bit, bool tag_hit) {
  Rig r(env, cel::test_set("tiny-r-t128"));
  std::string what = "job queue " + flop + " bit " + std::to_string(bit) + " flipped while the SIGN's completion waits";
  r.keygen(0, Status::kOk, "KEYGEN into slot 0");
  Key other = key_for(r.ps, env.seed * 10 + 21);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);
  expect_slots(env, 1u | 1u << 3, "before the SIGN");

  Bytes msg = cel::test_bytes(env.seed * 10 + 22, 130);
  Job job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
  Bytes want = r.model_sig(msg);
  Expect e = expect_status(Status::kFault, "SIGN with a " + what);
  e.tag_zero = tag_hit;
  unsigned index = env.post(job, e);
  r.keygen(1, Status::kOk, "KEYGEN into slot 1 behind the SIGN");

  fault::Signal state(kDut + ".u_seq.state_q");
  fault::Signal bytes(kDut + ".u_jobq.out_bytes_q");
  fault::Signal target(kDut + ".u_jobq." + flop);
  auto mine = running_job(index);
  uint64_t decided = 0, flipped = 0;
  run_with(env, [&] {
    if (flipped) return;
    if (!decided) {
      if (state.get()[0] == kSeqResult && mine()) decided = env.cycle;
      return;
    }
    if (bytes.get()[0] != r.d.sig_bytes || !mine()) return;
    std::string before = fault::hex(target.get());
    target.flip(bit);
    env.dut()->eval();
    flipped = env.cycle;
    std::printf("[%" PRIu64 "] %" PRIu64 " cycles after the decision, AWVALID %d WVALID %d, flipped bit %u of %s "
                "(was %s)\n",
                env.cycle, env.cycle - decided, env.dut()->m_axi_awvalid_o, env.dut()->m_axi_wvalid_o, bit,
                target.name().c_str(), before.c_str());
  });
  env.check(decided != 0, what + ": the SIGN's status was never decided");
  env.check(flipped != 0, what + ": the job queue never held the SIGN's byte count after the decision");
  const Completion* c = completion_of(env, index);
  env.check(c && c->aw_cycle > flipped, what + ": the completion's address was taken before the flip");

  expect_alarm(env, CEL_ALARM_PARITY, what);
  // both keys kept, and slot 1 filled by the KEYGEN behind the SIGN
  expect_slots(env, 1u | 1u << 1 | 1u << 3, what);
  expect_not_parked(env, what);
  env.check(env.mem.read(job.sig_addr, want.size()) == want,
            what + ": the signature written before the decision is not the model's");
  Bytes tail = env.mem.read(job.sig_addr + r.d.sig_bytes, 16);
  env.check(std::all_of(tail.begin(), tail.end(), [](uint8_t x) { return x == 0xEE; }),
            what + ": bytes past sig_bytes written");
  expect_next_jobs(r, 2, what);
}
Register r_held_status("fault_jobq_held_status_sign", [](Env& env) { held_field(env, "status_q", 1, false); });
Register r_held_status_n("fault_jobq_held_status_n_sign", [](Env& env) { held_field(env, "status_n_q", 1, false); });
Register r_held_bytes("fault_jobq_held_out_bytes_sign", [](Env& env) { held_field(env, "out_bytes_q", 9, false); });
Register r_held_tag("fault_jobq_held_tag_sign", [](Env& env) { held_field(env, "tag_q", 17, true); });
Register r_held_index("fault_jobq_held_index_sign", [](Env& env) { held_field(env, "u_run_idx.value_q", 0, false); });

// SHAKE OUTPUT QUEUE

// cycles from the flip to alarm_o: flagged at the next edge, and the alarm is registered
const uint64_t kFlipToAlarm = 3;
// cycles from the flip to the completion's address handshake, the clean-up
// included, far below the watchdog's 65,536
const uint64_t kFlipToCompletion = 4000;

// A SIGN with verify after sign whose run ends in FAULT and PARITY from an
// upset of the SHAKE output queue; checks the ending and the ring after it.
struct QueueRun {
  Rig& r;
  Job job;
  Bytes msg;
  unsigned index = 0;
  explicit QueueRun(Rig& rig) : r(rig) {
    r.keygen(0, Status::kOk, "KEYGEN into slot 0");
    Key other = key_for(r.ps, r.env.seed * 10 + 23);
    r.env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
    ring_and_drain(r.env);
    msg = cel::test_bytes(r.env.seed * 10 + 24, 150);
    job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
  }
  uint64_t flipped = 0, alarmed = 0;
  // every cycle of the SIGN: the flip, then the first cycle of alarm_o
  void watch_alarm() {
    if (flipped && !alarmed && r.env.dut()->alarm_o) alarmed = r.env.cycle;
  }
  void finish(const std::string& what) {
    Env& env = r.env;
    env.check(flipped != 0, what + ": the upset never happened");
    env.check(alarmed && alarmed - flipped <= kFlipToAlarm,
              what + ": alarm_o rose " + (alarmed ? std::to_string(alarmed - flipped) + " cycles" : "never") +
                  " after the flip");
    const Completion* c = completion_of(env, index);
    env.check(c != nullptr, what + ": no completion");
    if (c && flipped) {
      uint64_t took = c->aw_cycle - flipped;
      std::printf("completion address %" PRIu64 " cycles after the flip\n", took);
      env.check(took <= kFlipToCompletion, what + ": the completion came " + std::to_string(took) +
                                               " cycles after the flip, more than " + std::to_string(kFlipToCompletion));
    }
    expect_no_signature(env, job, what);
    expect_alarm(env, CEL_ALARM_PARITY, what);
    expect_slots(env, 1u << 3, what);
    expect_not_parked(env, what);
    expect_cleared(r, what);
    expect_next_jobs(r, 1, what);
  }
};

// The queue level flipped in round 2 of the first loop, from `level` by `bit`.
void level_flip(Env& env, uint32_t level, unsigned bit, const std::string& what) {
  Rig r(env, cel::test_set("tiny-r-t128"));
  QueueRun run(r);
  run.index = env.post(run.job, expect_status(Status::kFault, "SIGN with the " + what));
  fault::Signal queue(kDut + ".u_shake.u_squeeze.queue_level_q");
  auto round2 = in_round(2);
  run_with(env, [&] {
    run.watch_alarm();
    if (run.flipped || !round2(env) || queue.get()[0] != level) return;
    queue.flip(bit);
    env.dut()->eval();
    run.flipped = env.cycle;
    std::printf("[%" PRIu64 "] flipped bit %u of %s at level %u\n", env.cycle, bit, queue.name().c_str(), level);
  });
  run.finish(what);
}
Register r_level_lost("fault_shake_level_lost_sign",
                      [](Env& env) { level_flip(env, 1, 0, "SHAKE output queue level flipped from one beat to none"); });
Register r_level_phantom("fault_shake_level_phantom_sign",
                         [](Env& env) { level_flip(env, 0, 0, "SHAKE output queue level flipped from none to one beat"); });

// A SIGN that fills the SHAKE output queue, with a data bit of the beat
// behind the head flipped while the queue is full.
void queue_fill(Env& env, const ParamSet& ps, unsigned bit) {
  Rig r(env, ps);
  QueueRun run(r);
  std::string what = "data bit " + std::to_string(bit) + " of the beat behind the SHAKE output queue's head";
  run.index =
      env.post(run.job, expect_status(Status::kFault, "SIGN with " + what + " flipped while the queue is full"));
  fault::Signal level(kDut + ".u_shake.u_squeeze.queue_level_q");
  fault::Signal behind(kDut + ".u_shake.u_squeeze.queue_q", 1);
  uint64_t full = 0;
  run_with(env, [&] {
    run.watch_alarm();
    if (run.flipped) return;
    if (level.get()[0] != 2) return;
    // the second time the queue is full, so the first fill is seen to pass cleanly
    if (++full < 2) return;
    std::string before = fault::hex(behind.get());
    behind.flip(bit);
    env.dut()->eval();
    run.flipped = env.cycle;
    std::printf("[%" PRIu64 "] queue full, flipped bit %u of %s (was %s)\n", env.cycle, bit, behind.name().c_str(),
                before.c_str());
  });
  env.check(full >= 2, what + ": the SHAKE output queue was never full");
  run.finish(what);
}

// RSDP with the large sets' p, z and n and eight rounds. Its u' budget of 656
// bytes is more than FIFO P's 512, so in the first loop cel_arith, which takes
// u' more slowly than SHAKE squeezes it at n = 256, backs FIFO P up into the
// SHAKE output queue. A slower AXI read or write channel does not fill the
// queue, since no squeezed byte goes to the bus.
ParamSet wide_set() {
  return cel::make_set("wide-r-t8", cel::Variant::kRsdp, cel::TreeShape::kTruncated, 128, 1019, 509, 4, 256, 128, 0, 8,
                       5);
}

Register r_queue_full("fault_shake_queue_full_sign", [](Env& env) { queue_fill(env, wide_set(), 5); });

// PRESIGN BUS ERROR WHILE ITS COMPLETION WAITS

// A PRESIGN gets a stray R beat after its status is decided, while its
// completion waits to be written: in the first cycles of the wait, or, with
// held_back, while the completions of the jobs before it fill the engine and
// no completion address is taken. It ends with BUS_ERROR and parks nothing,
// so the SIGN with use presign behind it ends NO_PRESIGN. The PRESIGN keeps
// its slot, and its working memory is clear when that SIGN starts. A new
// PRESIGN then gives the model's signature.
void presign_bus_error(Env& env, bool held_back) {
  Rig r(env, cel::test_set("tiny-r-t128"));
  const std::string what = std::string("stray R beat while the PRESIGN's completion waits") +
                           (held_back ? " behind held completions" : "");
  r.keygen(0, Status::kOk, "KEYGEN into slot 0");
  r.keygen(3, Status::kOk, "KEYGEN into slot 3");
  ring_and_drain(env);
  unsigned taken = held_back ? completions_taken_while_held(env, 9) : 0;

  env.mem.cfg.hold_cpl_aw = held_back;
  for (unsigned j = 0; j < taken; ++j)
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 9), expect_status(Status::kOk, "ZEROIZE_SLOT ahead of the PRESIGN"));
  Bytes msg = cel::test_bytes(env.seed * 10 + 25, 90);
  unsigned index =
      env.post(plain_job(env, CEL_OP_PRESIGN, 0, 3), expect_status(Status::kBusError, "PRESIGN with a " + what));
  Job sign = r.sign_job(3, CEL_FLAG_USE_PRESIGN, msg);
  env.post(sign, expect_status(Status::kNoPresign, "SIGN with use presign behind the PRESIGN"));

  fault::Signal active(kDut + ".u_seq.job_active_o");
  size_t dirty_at_decision = 0, dirty_at_start = 0;
  bool was_active = true, started = false, reads_open = false, next_early = false;
  AfterDecision held(
      env, held_back ? 20 : 0, 40,
      [&] {
        reads_open = env.mem.reads_outstanding(1) != 0;
        next_early = started;
        env.mem.inject_stray_beat(1);
        std::printf("[%" PRIu64 "] stray R beat with ID 1\n", env.cycle);
      },
      [&] { env.mem.cfg.hold_cpl_aw = false; });
  held.gate = running_job(index);
  try {
    run_with(
        env,
        [&] {
          bool was_decided = held.decided != 0;
          held.poll();
          if (!was_decided && held.decided) dirty_at_decision = dirty_words(r);
          bool now = active.bit(0);
          if (held.decided && !started && now && !was_active) {
            started = true;
            dirty_at_start = dirty_words(r);
            std::printf("[%" PRIu64 "] next job starts, %zu working words differ from the swept state\n", env.cycle,
                        dirty_at_start);
          }
          was_active = now;
        },
        200000);
  } catch (const Fatal& f) {
    env.error(f.what());
    uint32_t status = env.read(CEL_REG_STATUS), irq = env.read(CEL_REG_IRQ_STATUS);
    env.check(!(status & CEL_STATUS_RING_STOPPED), what + ": the ring stopped, STATUS " + hex32(status) +
                                                       " IRQ_STATUS " + hex32(irq));
    expect_not_parked(env, what);
    expect_slots(env, 1u | 1u << 3, what);
    env.forget_pending("the jobs behind the PRESIGN did not complete");
    return;
  }
  env.check(held.acted != 0, what + ": the PRESIGN's status was never decided");
  env.check(!reads_open, what + ": an ID 1 read was outstanding at the stray beat");
  env.check(!next_early, what + ": the SIGN behind the PRESIGN started before the stray beat, so the PRESIGN's " +
                             "completion no longer waited");
  env.check(dirty_at_decision > 0, what + ": the PRESIGN left nothing in its working memory to clear");
  env.check(started, what + ": the SIGN behind the PRESIGN never showed as running");
  env.check(dirty_at_start == 0, what + ": " + std::to_string(dirty_at_start) +
                                     " words of the e' store and tree memories not cleared when the next job started");
  expect_not_parked(env, what);
  expect_no_alarm(env, what);
  expect_slots(env, 1u | 1u << 3, what);
  expect_no_signature(env, sign, what + ": SIGN with use presign");
  expect_cleared(r, what);

  // the slot presigns and signs again as the model does
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 3), expect_status(Status::kOk, "PRESIGN on slot 3 again"));
  Job again = r.sign_job(3, CEL_FLAG_USE_PRESIGN, msg);
  Bytes want = r.model_sig(msg);
  Expect e = expect_status(Status::kOk, "SIGN with use presign on slot 3", r.d.sig_bytes);
  uint64_t addr = again.sig_addr;
  e.check = [&env, addr, want] {
    env.check(env.mem.read(addr, want.size()) == want, "SIGN from the new presign: signature differs from the model");
  };
  env.post(again, e);
  ring_and_drain(env);
  expect_next_jobs(r, 1, what);
}
Register r_presign_wait("fault_presign_bus_error_wait", [](Env& env) { presign_bus_error(env, false); });
Register r_presign_held("fault_presign_bus_error_held", [](Env& env) { presign_bus_error(env, true); });

}  // namespace
}  // namespace tb

#endif
