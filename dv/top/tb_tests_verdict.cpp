// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <memory>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Field;
using cel::Key;
using cel::Status;

const std::string kWrTrack = kDut + ".u_dma.u_wr_track";

// job queue state JOB_CPL_SEND (D3 code 5)
const uint32_t kJobqCplSend = 0x2D;
// cycles WREADY stays low after the flip
const uint64_t kHoldAfterFlip = 40;

struct Rig : FaultBench {
  Rig(Env& e, const cel::ParamSet& set) : FaultBench(e, set, 37) {}
};

// The W slice's output entry holds the data in its top 64 bits and the
// strobes in the 8 bits below them, whatever check bits follow.
unsigned data_bit(const fault::Signal& entry, unsigned bit) { return entry.width() - 64 + bit; }
unsigned strobe_bit(const fault::Signal& entry, unsigned bit) { return entry.width() - 72 + bit; }

uint64_t field(const fault::Signal& entry, unsigned lsb, unsigned width) {
  std::vector<uint32_t> v = entry.get();
  uint64_t out = 0;
  for (unsigned b = 0; b < width; ++b) {
    unsigned at = lsb + b;
    if (v[at / 32] >> (at % 32) & 1u) out |= 1ull << b;
  }
  return out;
}

// every record written to the entry of job `index`, rewrites included
std::vector<Completion> records_of(Env& env, unsigned index) {
  std::vector<Completion> out;
  for (const Completion& c : env.completions)
    if (c.entry == index % env.ring_size()) out.push_back(c);
  return out;
}

// the ring runs on: a KEYGEN and a VERIFY under the new key, both against the model
void expect_next_jobs(Rig& r, unsigned slot, const std::string& what) {
  r.keygen(slot, Status::kOk, what + ": next KEYGEN");
  SignedMsg s = r.message(r.env.seed * 10 + 9, 60);
  r.env.verify_job(0, slot, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(r.env);
  expect_no_alarm(r.env, what + ": next jobs");
}

// RECORD BEAT IN THE W SLICE
// A VERIFY of a signature with one bit flipped in its first seed node, which
// the model rejects. WREADY is held low from the cycle the job queue starts
// its record until the record's first beat has waited in the W slice's
// output entry, and then one bit of that entry is flipped. The beat leaves
// with zero strobes, so is the rest of the record, and the record is written
// again with FAULT and zero output bytes. No OK ever reaches the entry, the
// check sets PARITY, the status was decided so the fault is one outside a
// job (every slot is zeroized), and the ring runs on.
void record_beat_flip(Env& env, bool strobe, unsigned bit) {
  Rig r(env, cel::test_set("tiny-r-t128"));
  std::string what = std::string("record beat ") + (strobe ? "strobe" : "data") + " bit " + std::to_string(bit) +
                     " flipped in the W slice while WREADY is low";
  r.keygen(0, Status::kOk, "KEYGEN into slot 0");
  ring_and_drain(env);

  SignedMsg s = r.message(env.seed * 10 + 3, 90);
  Bytes bad = s.sig;
  cel::flip_bit(bad, 6 * r.d.lb + 1, 2);
  Status model = cel::verify(r.ps, r.key.pk, s.msg, bad);
  env.check(model == Status::kInvalid, what + ": the model does not reject the mutated signature");
  unsigned index = env.verify_job(0, 0, s.msg, bad, Status::kFault, "VERIFY with a " + what);

  fault::Signal state(kDut + ".u_jobq.state_q");
  fault::Signal run_idx(kDut + ".u_jobq.u_run_idx.value_q");
  fault::Signal out(kWrTrack + ".w_out_q");
  fault::Signal out_valid(kWrTrack + ".w_out_valid_q");
  bool hold = false;
  uint64_t flipped = 0, released = 0;
  uint32_t slots = env.read(CEL_REG_SLOT_VALID);
  env.mem.cfg.w_gate = [&](const BusView&) { return !hold; };
  env.mem.cfg.w_upsets = 1;
  run_with(env, [&] {
    if (released) return;
    if (!hold) {
      if (state.get()[0] == kJobqCplSend && run_idx.get()[0] == (index & CEL_RING_IDX_MASK)) hold = true;
      return;
    }
    if (!flipped) {
      // the first beat: tag, then the status byte
      if (!out_valid.bit(0) || field(out, data_bit(out, 32), 8) != CEL_ST_INVALID) return;
      unsigned at = strobe ? strobe_bit(out, bit) : data_bit(out, bit);
      std::string before = fault::hex(out.get());
      out.flip(at);
      env.dut()->eval();
      flipped = env.cycle;
      std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s), WSTRB now %02x\n", env.cycle, at, out.name().c_str(),
                  before.c_str(), static_cast<unsigned>(env.dut()->m_axi_wstrb_o));
      return;
    }
    if (env.cycle - flipped >= kHoldAfterFlip) {
      hold = false;
      released = env.cycle;
    }
  });
  env.mem.cfg.w_gate = nullptr;
  env.mem.cfg.w_upsets = 0;
  env.check(flipped != 0, what + ": the record's first beat never waited in the W slice");

  for (const Completion& c : records_of(env, index))
    env.check(c.status != CEL_ST_OK, what + ": a record with OK reached the entry");
  const Completion* c = completion_of(env, index);
  env.check(c && c->status == CEL_ST_FAULT, what + ": the entry does not read FAULT");
  env.check(env.cpl_prod() == ((index + 1) & CEL_RING_IDX_MASK), what + ": CPL_PROD does not count the record once");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  // a VERIFY's fault and a fault outside a job leave every key
  expect_slots(env, slots, what + ": the keys kept");
  expect_next_jobs(r, 1, what);
}

Register r_status("fault_w_slice_status_verify", [](Env& env) { record_beat_flip(env, false, 32); });
Register r_strobe("fault_w_slice_strobe_verify", [](Env& env) { record_beat_flip(env, true, 4); });

// DATA BEAT IN THE W SLICE
// A SIGN into a buffer that starts at byte 3 of a beat, with guard bytes of
// 0xEE before and after it. WREADY is held low once the address of the
// signature's first burst is taken, and strobe 0 of its first beat is set
// while the beat waits in the W slice, which would write the byte below the
// buffer. The beat leaves with zero strobes, the SIGN ends with FAULT and
// PARITY, its signature bytes are overwritten, its slot is zeroized and
// nothing outside the buffer is written.
void data_strobe_flip(Env& env) {
  Rig r(env, cel::test_set("tiny-r-t128"));
  std::string what = "strobe 0 of the signature's first beat set in the W slice while WREADY is low";
  r.keygen(0, Status::kOk, "KEYGEN into slot 0");
  Key other = key_for(r.ps, env.seed * 10 + 5);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);

  Bytes msg = cel::test_bytes(env.seed * 10 + 6, 70);
  Job job = r.sign_job(0, 0, msg);
  const uint64_t guard = 16;
  uint64_t base = env.place(Bytes(job.sig_len + 2 * guard, 0xEE), false);
  env.check(base % 8 == 0, what + ": guard region not aligned");
  job.sig_addr = base + guard + 3;
  unsigned index = env.post(job, expect_status(Status::kFault, "SIGN with " + what));

  fault::Signal out(kWrTrack + ".w_out_q");
  fault::Signal out_valid(kWrTrack + ".w_out_valid_q");
  uint64_t first_beat = job.sig_addr & ~7ull;
  bool hold = false;
  uint64_t flipped = 0, released = 0;
  env.mem.cfg.w_gate = [&](const BusView&) { return !hold; };
  env.mem.cfg.w_upsets = 1;
  run_with(env, [&] {
    if (released) return;
    if (!hold) {
      if (env.dut()->m_axi_awvalid_o && env.dut()->m_axi_awready_i && env.dut()->m_axi_awid_o == 1 &&
          env.dut()->m_axi_awaddr_o == first_beat)
        hold = true;
      return;
    }
    if (!flipped) {
      if (!out_valid.bit(0) || field(out, strobe_bit(out, 0), 8) != 0xF8) return;
      std::string before = fault::hex(out.get());
      out.flip(strobe_bit(out, 0));
      env.dut()->eval();
      flipped = env.cycle;
      std::printf("[%" PRIu64 "] set strobe 0 of %s (was %s), WSTRB now %02x\n", env.cycle, out.name().c_str(),
                  before.c_str(), static_cast<unsigned>(env.dut()->m_axi_wstrb_o));
      return;
    }
    if (env.cycle - flipped >= kHoldAfterFlip) {
      hold = false;
      released = env.cycle;
    }
  });
  env.mem.cfg.w_gate = nullptr;
  env.mem.cfg.w_upsets = 0;
  env.check(flipped != 0, what + ": the signature's first beat never waited in the W slice");
  (void)index;

  Bytes below = env.mem.read(base, guard + 3);
  Bytes above = env.mem.read(job.sig_addr + job.sig_len, guard - 3);
  auto untouched = [](const Bytes& b) { return std::all_of(b.begin(), b.end(), [](uint8_t x) { return x == 0xEE; }); };
  env.check(untouched(below), what + ": a byte below the buffer was written");
  env.check(untouched(above), what + ": a byte above the buffer was written");
  expect_no_signature(env, job, what);
  expect_alarm(env, CEL_ALARM_PARITY, what);
  expect_slots(env, 1u << 3, what);
  expect_next_jobs(r, 1, what);
}

Register r_data_strobe("fault_w_slice_data_strobe_sign", [](Env& env) { data_strobe_flip(env); });

// VERDICT FLOPS
// One flip of a flop that carries the verdict of a VERIFY (or of the check
// of verify after sign), at the cycle in which it is the only copy of the
// answer on its way: the tree's compare result while the sequencer takes it,
// the parser's flag while PK_PARSE_END reports it, the sequencer's captured
// answer in the cycle after the capture, and the admission status and coded
// status of a signature of the wrong length. A VERIFY the model rejects ends
// INVALID or FAULT, never OK, and a SIGN with verify after sign ends FAULT.
// Any alarm is cleared, and a KEYGEN and a VERIFY behind it match the model.

// cel_tree_verify's S_COMPARE and S_FINISH
const uint32_t kTreeCompare = 15;
const uint32_t kTreeFinish = 16;
// cel_seq_state's distance-three code of INVALID (D3_CODE[2])
const uint32_t kStatusInvalidCode = 0x19;

enum class Sig { kMutated, kMalformed, kTruncated, kVerifyAfterSign };

struct Aim {
  std::string flop;  // below the design
  unsigned bit;
  std::function<bool()> when;  // true in the cycle to flip in
};

// the cycle after the digest compare (S_COMPARE), while the sequencer waits for it
Aim tree_aim(const std::string& flop) {
  auto state = std::make_shared<fault::Signal>(kDut + ".u_tree.u_verify.state_q");
  auto armed = std::make_shared<fault::Signal>(kDut + ".u_seq.u_cond.u_result.arm_tree_q");
  auto compared = std::make_shared<bool>(false);
  return {".u_tree.u_verify." + flop, 0, [=] {
            uint32_t now = state->get()[0];
            bool fire = *compared && now == kTreeFinish && armed->bit(0);
            *compared = now == kTreeCompare;
            return fire;
          }};
}

// the first cycle in which the parser holds the malformed flag
Aim parse_aim(const std::string& flop) {
  auto invalid = std::make_shared<fault::Signal>(kDut + ".u_pack.u_parse.invalid_q");
  return {".u_pack.u_parse." + flop, 0, [=] { return invalid->bit(0); }};
}

// the cycle after the sequencer took the parser's report (its arm flag falls)
Aim parse_taken(const std::string& flop, unsigned bit) {
  auto armed = std::make_shared<fault::Signal>(kDut + ".u_seq.u_cond.u_result.arm_pack_q");
  auto invalid = std::make_shared<fault::Signal>(kDut + ".u_pack.u_parse.invalid_q");
  auto seen = std::make_shared<bool>(false);
  auto was = std::make_shared<bool>(false);
  return {flop, bit, [=] {
            bool now = armed->bit(0);
            bool fire = *seen && *was && !now;
            if (invalid->bit(0)) *seen = true;
            *was = now;
            return fire;
          }};
}

// the sequencer's copy of an answer, one cycle after `before` held
Aim after(Aim before, const std::string& flop, unsigned bit) {
  auto seen = std::make_shared<bool>(false);
  auto cond = before.when;
  return {flop, bit, [=] {
            if (*seen) return true;
            *seen = cond();
            return false;
          }};
}

Aim value_aim(const std::string& flop, unsigned bit, uint32_t value) {
  auto target = std::make_shared<fault::Signal>(kDut + flop);
  return {flop, bit, [=] { return target->get()[0] == value; }};
}

void verdict_flip(Env& env, Sig kind, Aim aim) {
  Rig r(env, cel::test_set("tiny-r-t128"));
  std::string what = "bit " + std::to_string(aim.bit) + " of " + aim.flop + " flipped";
  r.keygen(0, Status::kOk, "KEYGEN into slot 0");
  ring_and_drain(env);

  unsigned index = 0;
  Job sign;
  if (kind == Sig::kVerifyAfterSign) {
    Bytes msg = cel::test_bytes(env.seed * 10 + 11, 80);
    sign = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
    index = env.post(sign, expect_status(Status::kFault, "SIGN with verify after sign, " + what));
  } else {
    SignedMsg s = r.message(env.seed * 10 + 12, 100);
    Bytes sig = s.sig;
    uint32_t sig_len = static_cast<uint32_t>(sig.size());
    if (kind == Sig::kMutated) {
      std::vector<Field> all = cel::layout(r.ps, sig);
      auto node = std::find_if(all.begin(), all.end(), [](const Field& f) { return f.kind == cel::FieldKind::kSeedNode; });
      env.check(node != all.end(), what + ": no seed node in the signature");
      if (node != all.end()) cel::flip_bit(sig, node->offset + 1, 3);
    } else if (kind == Sig::kMalformed) {
      std::vector<Field> all = cel::layout(r.ps, sig);
      auto v = std::find_if(all.begin(), all.end(), [](const Field& f) { return f.kind == cel::FieldKind::kV; });
      env.check(v != all.end(), what + ": no response in the signature");
      if (v != all.end()) cel::set_element(sig, v->offset, 0, r.d.wz, r.ps.z);
    } else {
      sig.pop_back();
      sig_len = static_cast<uint32_t>(sig.size());
    }
    Status model = cel::verify(r.ps, r.key.pk, s.msg, sig);
    env.check(model == Status::kInvalid, what + ": the model does not reject the signature");
    Job job = plain_job(env, CEL_OP_VERIFY, 0, 0);
    job.msg_addr = env.place(s.msg);
    job.msg_len = static_cast<uint32_t>(s.msg.size());
    job.sig_addr = env.place(sig);
    job.sig_len = sig_len;
    Expect e = expect_status(Status::kInvalid, "VERIFY, " + what);
    e.status.push_back(Status::kFault);
    index = env.post(job, e);
  }
  (void)index;

  fault::Signal target(kDut + aim.flop);
  uint64_t flipped = 0;
  run_with(env, [&] {
    if (flipped || !aim.when()) return;
    std::string before = fault::hex(target.get());
    target.flip(aim.bit);
    env.dut()->eval();
    flipped = env.cycle;
    std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s)\n", env.cycle, aim.bit, target.name().c_str(),
                before.c_str());
  });
  env.check(flipped != 0, what + ": the aimed cycle never came");

  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  std::printf("%s: ALARM_CAUSE %s\n", what.c_str(), hex32(alarm).c_str());
  env.write(CEL_REG_ALARM_CAUSE, alarm);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  if (kind == Sig::kVerifyAfterSign) expect_no_signature(env, sign, what);
  expect_next_jobs(r, 1, what);
}

Register r_tree_equal("fault_verdict_tree_equal_verify",
                      [](Env& env) { verdict_flip(env, Sig::kMutated, tree_aim("equal_q")); });
Register r_tree_equal_n("fault_verdict_tree_equal_n_verify",
                        [](Env& env) { verdict_flip(env, Sig::kMutated, tree_aim("equal_n_q")); });
Register r_seq_equal("fault_verdict_seq_equal_verify", [](Env& env) {
  verdict_flip(env, Sig::kMutated, after(tree_aim("equal_q"), ".u_seq.u_cond.u_result.result_q", 1));
});
Register r_seq_equal_n("fault_verdict_seq_equal_n_verify", [](Env& env) {
  verdict_flip(env, Sig::kMutated, after(tree_aim("equal_q"), ".u_seq.u_cond.u_result.result_n_q", 1));
});
Register r_parse_invalid("fault_verdict_parse_invalid_malformed",
                         [](Env& env) { verdict_flip(env, Sig::kMalformed, parse_aim("invalid_q")); });
Register r_parse_invalid_n("fault_verdict_parse_invalid_n_malformed",
                           [](Env& env) { verdict_flip(env, Sig::kMalformed, parse_aim("invalid_n_q")); });
Register r_seq_invalid("fault_verdict_seq_invalid_malformed", [](Env& env) {
  verdict_flip(env, Sig::kMalformed, parse_taken(".u_seq.u_cond.u_result.result_q", 2));
});
Register r_seq_invalid_n("fault_verdict_seq_invalid_n_malformed", [](Env& env) {
  verdict_flip(env, Sig::kMalformed, parse_taken(".u_seq.u_cond.u_result.result_n_q", 2));
});
Register r_admit("fault_verdict_admit_status_truncated", [](Env& env) {
  verdict_flip(env, Sig::kTruncated, value_aim(".u_seq.u_admit.check_status_q", 0, CEL_ST_INVALID));
});
Register r_seq_status("fault_verdict_seq_status_truncated", [](Env& env) {
  verdict_flip(env, Sig::kTruncated, value_aim(".u_seq.u_state.status_code_q", 0, kStatusInvalidCode));
});
Register r_vas_equal("fault_verdict_tree_equal_vas",
                     [](Env& env) { verdict_flip(env, Sig::kVerifyAfterSign, tree_aim("equal_q")); });
Register r_vas_equal_n("fault_verdict_tree_equal_n_vas",
                       [](Env& env) { verdict_flip(env, Sig::kVerifyAfterSign, tree_aim("equal_n_q")); });

}  // namespace
}  // namespace tb

#endif
