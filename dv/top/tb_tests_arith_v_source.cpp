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

const std::string kArith = kDut + ".u_arith.";
const std::string kFront = kArith + "u_front.";

// eight one-hot copies of pass A's v source, SOURCES bits each
const unsigned kSourceCopies = 8;

// BENCH

// The fault bench with a key from the test seeds in slot 0 and another in slot 3.
struct Rig : FaultBench {
  Rig(Env& e, const std::string& set) : FaultBench(e, cel::test_set(set), 71) {
    keygen(0, Status::kOk, "KEYGEN into slot 0");
    env.import_pk(0, 3, other().pk, Status::kOk, "IMPORT_PK into slot 3");
    ring_and_drain(env);
    expect_slots(env, 1u | 1u << 3, "before the upset");
  }

  Key other() const { return key_for(ps, env.seed * 10 + 71); }
};

// V SOURCE COPIES

struct SourceCopies {
  fault::Signal flops{kArith + "a_source_q"};

  unsigned sources() const { return flops.width() / kSourceCopies; }
  uint32_t copy(unsigned k) const {
    std::vector<uint32_t> v = flops.get();
    uint32_t c = 0;
    for (unsigned b = 0; b < sources(); ++b) {
      unsigned i = k * sources() + b;
      c |= ((v[i / 32] >> (i % 32)) & 1u) << b;
    }
    return c;
  }
};

// The first cycle in which the take stage holds the command of arithmetic
// round `round` and the copies have just been loaded for its pass A, seen as
// a change of the copies. A load that leaves them as they were shows no
// change, so the flip then never happens and the test fails.
std::function<bool()> pass_loaded(unsigned round) {
  auto take = std::make_shared<fault::Signal>(kFront + "take_q");
  auto command_round = std::make_shared<fault::Signal>(kFront + "round_q");
  if (round >> command_round->width())
    throw Fatal("round " + std::to_string(round) + " does not fit " + command_round->name());
  auto copies = std::make_shared<SourceCopies>();
  auto last = std::make_shared<std::vector<uint32_t>>(copies->flops.get());
  return [=] {
    std::vector<uint32_t> now = copies->flops.get();
    bool loaded = now != *last;
    *last = now;
    return loaded && take->get()[0] != 0 && command_round->get()[0] == round;
  };
}

// Flips the set bit of copy `k` when `set` holds, else its lowest clear bit.
void flip_copy(Env& env, unsigned k, bool set, const std::string& what) {
  SourceCopies c;
  uint32_t was = c.copy(k);
  unsigned b = 0;
  while (b < c.sources() && ((was >> b) & 1u) != set) ++b;
  if (b >= c.sources())
    throw Fatal(what + ": copy " + std::to_string(k) + " holds no " + (set ? "set" : "clear") + " bit to flip");
  c.flops.flip(k * c.sources() + b);
  env.dut()->eval();
  std::printf("[%" PRIu64 "] %s: flipped bit %u of copy %u of %s (copy was %s, now %s, %u sources)\n", env.cycle,
              what.c_str(), b, k, c.flops.name().c_str(), hex32(was).c_str(), hex32(c.copy(k)).c_str(), c.sources());
}

// CHECKS

// only the completion ring, and the signature buffer of `job` when given, saw
// data writes from write burst `from` on
void expect_writes_within(Env& env, size_t from, const Job* job, const std::string& what) {
  uint64_t ring_end = env.cpl_base() + 16ull * env.ring_size();
  for (size_t j = from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    uint64_t end = wb.addr + 8ull * (wb.len + 1);
    bool in_ring = wb.addr >= env.cpl_base() && end <= ring_end;
    bool in_sig = job && wb.addr >= (job->sig_addr & ~7ull) && end <= ((job->sig_addr + job->sig_len + 7) & ~7ull);
    env.check(in_ring || in_sig, what + ": a write burst to " + hex_addr(wb.addr) + " outside the job's buffers");
  }
}

// ALARM_CAUSE holds SRAM_DED alone, and CORR_COUNT counts nothing
void expect_unit_fault(Env& env, const std::string& what) {
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(cause == CEL_ALARM_SRAM_DED, what + ": ALARM_CAUSE " + hex32(cause) + ", expected SRAM_DED alone");
  expect_alarm(env, CEL_ALARM_SRAM_DED, what);
  uint32_t corrected = env.read(CEL_REG_CORR_COUNT);
  env.check(corrected == 0, what + ": CORR_COUNT " + std::to_string(corrected) + " after an uncorrected upset");
}

// The ring goes on: a SIGN with verify after sign from slot 0, byte-exact
// against the model, and a VERIFY of it under slot 0's key.
void expect_next_sign(Rig& r, const std::string& what) {
  Env& env = r.env;
  Bytes msg = cel::test_bytes(env.seed * 10 + 72, 83);
  Job job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
  Bytes want = r.model_sig(msg);
  Expect e = expect_status(Status::kOk, what + ": next SIGN", r.d.sig_bytes);
  Env* envp = &env;
  uint64_t addr = job.sig_addr;
  uint32_t len = job.sig_len;
  e.check = [envp, addr, len, want, what] {
    Bytes got = envp->mem.read(addr, len);
    envp->check(Bytes(got.begin(), got.begin() + want.size()) == want, what + ": next SIGN differs from the model");
    envp->check(std::all_of(got.begin() + want.size(), got.end(), [](uint8_t x) { return x == 0xEE; }),
                what + ": next SIGN wrote past its signature");
  };
  env.post(job, e);
  env.verify_job(0, 0, msg, want, Status::kOk, what + ": next VERIFY");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": next jobs");
}

// UPSETS IN A JOB

// A SIGN with verify after sign, with the set bit of copy 0 cleared in the
// cycle after the copies are loaded for the AR_COMMIT of round 2, a product
// of v. Copy 0 picks elements 0 to 31, which hold all of v_G on the tiny
// sets. The unit fault ends the SIGN with FAULT and SRAM_DED: zero output
// bytes, no signature byte left, slot 0 zeroized and slot 3 kept, no
// presign, working memory cleared. A KEYGEN into slot 0 and a SIGN after it
// match the model.
Register r_v_source_sign("fault_arith_v_source_sign", [](Env& env) {
  Rig r(env, "tiny-g-f128");
  std::string what = "v source copy flipped in pass A of a SIGN";
  env.write(CEL_REG_CORR_COUNT, 0);
  Job job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, cel::test_bytes(env.seed * 10 + 73, 97));
  env.post(job, expect_status(Status::kFault, "SIGN with the " + what));
  size_t writes = env.mem.write_log.size();
  auto loaded = pass_loaded(2);
  bool flipped = false;
  run_with(env, [&] {
    if (flipped || !loaded()) return;
    flip_copy(env, 0, true, what);
    flipped = true;
  });
  env.check(flipped, what + ": pass A of round 2 never loaded the copies");
  expect_unit_fault(env, what);
  expect_no_signature(env, job, what);
  Bytes tail = env.mem.read(job.sig_addr + r.d.sig_bytes, job.sig_len - r.d.sig_bytes);
  env.check(std::all_of(tail.begin(), tail.end(), [](uint8_t x) { return x == 0xEE; }),
            what + ": a write past the signature");
  expect_writes_within(env, writes, &job, what);
  expect_slots(env, 1u << 3, what);
  expect_not_parked(env, what);
  expect_cleared(r, what);

  r.keygen(0, Status::kOk, what + ": KEYGEN into slot 0 again");
  ring_and_drain(env);
  expect_next_sign(r, what);
});

// A VERIFY of a valid signature under slot 3, with a clear bit of copy 0 set
// in the cycle after the copies are loaded for the AR_VERIFY_ZERO of the
// first unrevealed round from round 1 on, which the model's chall2 names.
// The VERIFY ends with FAULT and SRAM_DED, writes nothing but its
// completion, and both keys stay, as a VERIFY holds no secret. The same
// VERIFY again is accepted and a SIGN after it matches the model.
Register r_v_source_verify("fault_arith_v_source_verify", [](Env& env) {
  Rig r(env, "tiny-g-f128");
  std::string what = "v source copy flipped in pass A of a VERIFY";
  uint64_t s_seed = env.seed * 10 + 74;
  SignedMsg s = sign_for(r.ps, r.other(), s_seed, 150);
  cel::SignTrace trace = cel::sign_trace(r.ps, r.other(), cel::test_bytes(s_seed + 1, r.d.lb),
                                         cel::test_bytes(s_seed + 2, 2 * r.d.lb), s.msg);
  env.check(trace.sig == s.sig, what + ": the model's trace differs from its signature");
  unsigned round = 1;
  while (round < trace.chall2.size() && trace.chall2[round]) ++round;
  if (round >= trace.chall2.size()) throw Fatal(what + ": the signature reveals every round from round 1 on");
  std::printf("%s: round %u is the first unrevealed round from round 1 on\n", what.c_str(), round);

  env.write(CEL_REG_CORR_COUNT, 0);
  env.verify_job(0, 3, s.msg, s.sig, Status::kFault, "VERIFY with the " + what);
  size_t writes = env.mem.write_log.size();
  auto loaded = pass_loaded(round);
  bool flipped = false;
  run_with(env, [&] {
    if (flipped || !loaded()) return;
    flip_copy(env, 0, false, what);
    flipped = true;
  });
  env.check(flipped, what + ": pass A of round " + std::to_string(round) + " never loaded the copies");
  expect_unit_fault(env, what);
  expect_writes_within(env, writes, nullptr, what);
  expect_slots(env, 1u | 1u << 3, what);
  expect_cleared(r, what);

  env.verify_job(0, 3, s.msg, s.sig, Status::kOk, what + ": the same VERIFY again");
  ring_and_drain(env);
  expect_next_sign(r, what);
});

// UPSET BETWEEN JOBS

// One bit of a copy flipped while the engine is idle after a SIGN, the set
// bit of copy 0 and then a clear bit of copy 5, each followed by a SIGN with
// verify after sign and a VERIFY. The copies are compared only while pass A
// runs a product of v and are loaded at its start, so no flip is a fault: no
// alarm, CORR_COUNT stays zero, both keys stay, and every job matches the
// model.
Register r_v_source_idle("fault_arith_v_source_idle", [](Env& env) {
  Rig r(env, "tiny-g-f128");
  std::string what = "v source copy flipped between jobs";
  expect_next_sign(r, what + ": before the upsets");
  env.write(CEL_REG_CORR_COUNT, 0);
  for (auto [k, set] : {std::pair<unsigned, bool>{0, true}, {5, false}}) {
    std::string step = what + " (copy " + std::to_string(k) + ")";
    env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 2000, step + ": STATUS.IDLE");
    flip_copy(env, k, set, step);
    uint32_t upset = SourceCopies().copy(k);
    env.run(200);
    expect_no_alarm(env, step);
    env.check(SourceCopies().copy(k) == upset, step + ": the upset copy changed before the next job");
    expect_next_sign(r, step);
    uint32_t corrected = env.read(CEL_REG_CORR_COUNT);
    env.check(corrected == 0, step + ": CORR_COUNT " + std::to_string(corrected));
    expect_slots(env, 1u | 1u << 3, step);
  }
});

}  // namespace
}  // namespace tb

#endif
