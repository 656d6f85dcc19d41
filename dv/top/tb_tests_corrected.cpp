// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <cinttypes>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Key;
using cel::Status;

const unsigned kOtherSlot = 3;
const uint32_t kSlots = 1u | 1u << kOtherSlot;
// slot 0's policy field, above its generation (8 bits) and set (2 bits for PARAM_SETS = 4)
const unsigned kPolicyLsb = 10;
// set 0's sig_bytes, above the 16-bit pk_bytes at the bottom of its table entry
const unsigned kSigBytesLsb = 16;

// BENCH

// Two keys, slot 0 made by KEYGEN from the test seeds and slot 3 imported,
// and a presign parked for slot 0, so an upset that erases any of them shows.
struct Rig : FaultBench {
  explicit Rig(Env& e) : FaultBench(e, cel::test_set("tiny-r-t128"), 47) {}

  Key other;

  void setup() {
    keygen(0, Status::kOk, "KEYGEN into slot 0");
    other = key_for(ps, env.seed * 10 + 5);
    env.import_pk(0, kOtherSlot, other.pk, Status::kOk, "IMPORT_PK into slot 3");
    env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN on slot 0"));
    ring_and_drain(env);
    expect_no_alarm(env, "before the upset");
    expect_slots(env, kSlots, "before the upset");
    env.check(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED, "no presign parked before the upset");
    env.run(200);
    env.write(CEL_REG_CORR_COUNT, 0);
    env.check(env.read(CEL_REG_CORR_COUNT) == 0, "CORR_COUNT does not clear");
  }

  // the SIGN that takes the parked presign, its signature checked against the model
  void sign_with_presign(uint64_t msg_seed, const std::string& what) {
    Bytes msg = cel::test_bytes(msg_seed, 77);
    Job job = sign_job(0, CEL_FLAG_USE_PRESIGN, msg);
    Bytes want = model_sig(msg);
    Expect e = expect_status(Status::kOk, what, d.sig_bytes);
    Env* envp = &env;
    uint64_t addr = job.sig_addr;
    e.check = [envp, want, addr, what] {
      envp->check(envp->mem.read(addr, want.size()) == want, what + ": signature differs from the model");
    };
    env.post(job, e);
    ring_and_drain(env);
    // a VERIFY of the presigned message, and one under the imported key
    env.verify_job(0, 0, msg, want, Status::kOk, what + ": VERIFY of the presigned message");
    SignedMsg s = sign_for(ps, other, env.seed * 10 + 6, 51);
    env.verify_job(0, kOtherSlot, s.msg, s.sig, Status::kOk, what + ": VERIFY under slot 3");
    ring_and_drain(env);
  }
};

// One flip between jobs that its check corrects: no bus request, no
// completion, no alarm, every key and the presign kept, CORR_COUNT one, and
// the next SIGN (on the parked presign) and VERIFYs match the model.
// `pick` returns the bit to flip from the register's value before the flip.
void corrected_flip(Env& env, const std::string& flop, const std::function<unsigned(const fault::Signal&)>& pick) {
  Rig r(env);
  r.setup();
  const std::string what = flop + " flipped between jobs";
  size_t reads = env.mem.ar_log.size(), writes = env.mem.write_log.size(), completions = env.completions.size();

  fault::Signal target(kDut + flop);
  unsigned bit = pick(target);
  std::string before = fault::hex(target.get());
  target.flip(bit);
  env.dut()->eval();
  std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s)\n", env.cycle, bit, target.name().c_str(), before.c_str());
  env.run(400);

  env.check(env.mem.ar_log.size() == reads && env.mem.write_log.size() == writes,
            what + ": the engine went to the bus with no job");
  env.check(env.completions.size() == completions, what + ": a completion was written with no job");
  expect_no_alarm(env, what);
  expect_slots(env, kSlots, what);
  env.check(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED, what + ": the presign was discarded");
  env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE, what + ": STATUS.IDLE clear");
  uint32_t count = env.read(CEL_REG_CORR_COUNT);
  std::printf("%s: CORR_COUNT %u\n", what.c_str(), count);
  env.check(count == 1, what + ": CORR_COUNT " + std::to_string(count) + ", expected 1");

  r.sign_with_presign(env.seed * 10 + 4, what + ": next SIGN");
  expect_no_alarm(env, what + ": next jobs");
  expect_slots(env, kSlots, what + ": after the next jobs");
  count = env.read(CEL_REG_CORR_COUNT);
  env.check(count == 1, what + ": CORR_COUNT " + std::to_string(count) + " after the next jobs, expected 1");
}

std::function<unsigned(const fault::Signal&)> bit_at(unsigned bit) {
  return [bit](const fault::Signal&) { return bit; };
}

// the lowest bit that reads zero, so the flip sets a bit of an idle value
unsigned lowest_clear(const fault::Signal& s) {
  std::vector<uint32_t> v = s.get();
  for (unsigned b = 0; b < s.width(); ++b)
    if (!(v[b / 32] >> (b % 32) & 1u)) return b;
  return 0;
}

// SEQUENCER

Register r_seq_state("corr_idle_seq_state", [](Env& env) { corrected_flip(env, ".u_seq.state_q", bit_at(3)); });
Register r_cmd_valid("corr_idle_cmd_valid",
                     [](Env& env) { corrected_flip(env, ".u_seq.u_issue.u_shake_reg.valid_q", bit_at(0)); });
Register r_cmd_valid_n("corr_idle_cmd_valid_n",
                       [](Env& env) { corrected_flip(env, ".u_seq.u_issue.u_read_reg.valid_n_q", bit_at(0)); });
Register r_board("corr_idle_board_count", [](Env& env) { corrected_flip(env, ".u_seq.u_board.count_q", bit_at(0)); });
Register r_held_copy("corr_idle_seq_held_copy",
                      [](Env& env) { corrected_flip(env, ".u_seq.u_state.held_q", bit_at(1)); });

// JOB QUEUE

Register r_jobq_state("corr_idle_jobq_state", [](Env& env) { corrected_flip(env, ".u_jobq.state_q", bit_at(4)); });
Register r_jobq_count("corr_idle_jobq_cpl_count",
                      [](Env& env) { corrected_flip(env, ".u_jobq.u_cpl_count.copy_q", bit_at(0)); });
Register r_jobq_fetch("corr_idle_jobq_fetch_count",
                      [](Env& env) { corrected_flip(env, ".u_jobq.u_fetch.u_count.value_q", bit_at(1)); });

// LONG-LIVED STORAGE

Register r_presign_valid("corr_idle_presign_valid",
                         [](Env& env) { corrected_flip(env, ".u_seq.u_admit.u_presign.valid_q", bit_at(1)); });
Register r_presign_binding("corr_idle_presign_binding",
                           [](Env& env) { corrected_flip(env, ".u_seq.u_admit.u_presign.binding_q", bit_at(0)); });
Register r_ctx_valid("corr_idle_shake_ctx_valid",
                     [](Env& env) { corrected_flip(env, ".u_shake.u_ctx.valid_q", lowest_clear); });
Register r_slot_policy("corr_idle_slot_policy",
                       [](Env& env) { corrected_flip(env, ".u_keys.info_q", bit_at(kPolicyLsb)); });
Register r_set_field("corr_idle_param_set",
                     [](Env& env) { corrected_flip(env, ".u_csr.u_sets.table_q", bit_at(kSigBytesLsb)); });

}  // namespace
}  // namespace tb

#endif
