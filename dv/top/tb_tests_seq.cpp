#include <cinttypes>
#include <cstdio>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::ParamSet;
using cel::Status;

// KEYGEN from the TRNG into one slot; returns the public key the engine wrote
Bytes keygen_from_trng(Env& env, unsigned slot, const ParamSet& ps) {
  Derived d = cel::derive(ps);
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot);
  job.pk_addr = env.alloc(d.pk_bytes);
  job.pk_len = d.pk_bytes;
  env.post(job, expect_status(Status::kOk, "KEYGEN into slot " + std::to_string(slot), d.pk_bytes));
  ring_and_drain(env);
  return env.mem.read(job.pk_addr, d.pk_bytes);
}

struct SignRun {
  uint64_t addr = 0;
  size_t len = 0;
  Bytes before;
  Bytes msg;
};

SignRun post_vas_sign(Env& env, unsigned slot, const ParamSet& ps, Status status, const std::string& what) {
  Derived d = cel::derive(ps);
  SignRun run;
  run.msg = cel::test_bytes(env.seed * 100 + slot, 40 + env.rng() % 80);
  run.len = d.sig_bytes + 5;
  run.addr = env.alloc(run.len);
  run.before = env.mem.read(run.addr, run.len);
  Job job = plain_job(env, CEL_OP_SIGN, 0, slot);
  job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
  job.msg_addr = env.place(run.msg);
  job.msg_len = static_cast<uint32_t>(run.msg.size());
  job.sig_addr = run.addr;
  job.sig_len = static_cast<uint32_t>(run.len);
  env.post(job, expect_status(status, what, status == Status::kOk ? d.sig_bytes : 0));
  return run;
}

// A signature byte that host memory changes between the engine's write and
// verify after sign's read-back must end the SIGN with FAULT, zero the written
// bytes, zeroize the slot and set ALARM_CAUSE.VERIFY_REJECT.
void top_sign_reject(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  env.boot();
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
  env.ring_setup(16);
  Bytes pk0 = keygen_from_trng(env, 0, ps);
  Bytes pk1 = keygen_from_trng(env, 1, ps);
  env.write(CEL_REG_ALARM_CAUSE, 0xFFFFFFFFu);
  env.write(CEL_REG_IRQ_STATUS, 0xFFFFFFFFu);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "ALARM_CAUSE clear before the SIGN jobs");

  // the control run: verify after sign accepts and the signature verifies in the model
  SignRun good = post_vas_sign(env, 1, ps, Status::kOk, "SIGN with verify after sign");
  ring_and_drain(env);
  Bytes sig = env.mem.read(good.addr, d.sig_bytes);
  env.check(cel::verify(ps, pk1, good.msg, sig) == Status::kOk, "the model accepts the engine's signature");
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "no alarm cause after an accepted SIGN");

  // the first data write into the signature has one of its bytes flipped in host memory
  SignRun bad = post_vas_sign(env, 0, ps, Status::kFault, "SIGN whose signature changes in host memory");
  uint64_t flipped = 0;
  auto chained = env.mem.on_write_done;
  env.mem.on_write_done = [&env, &flipped, chained, bad, d](const WriteBurst& wb) {
    if (chained) chained(wb);
    if (flipped || wb.id != 1) return;
    for (size_t k = 0; k < wb.strobe.size(); ++k) {
      uint64_t a = wb.addr + k;
      if (!wb.strobe[k] || a < bad.addr || a >= bad.addr + d.sig_bytes) continue;
      env.mem.write(a, Bytes{static_cast<uint8_t>(env.mem.byte(a) ^ 0x01)});
      flipped = a;
      return;
    }
  };
  ring_and_drain(env);
  env.mem.on_write_done = chained;
  env.check(flipped != 0, "a signature byte was flipped after its write");
  std::printf("flipped signature byte at offset %" PRIu64 "\n", flipped - bad.addr);

  Bytes now = env.mem.read(bad.addr, bad.len);
  size_t left = 0;
  for (size_t j = 0; j < bad.len; ++j)
    if (now[j] != 0 && now[j] != bad.before[j]) ++left;
  env.check(left == 0, "rejected SIGN: " + std::to_string(left) + " signature bytes left in memory");
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(cause == CEL_ALARM_VERIFY_REJECT, "ALARM_CAUSE is VERIFY_REJECT alone, read " + hex32(cause));
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_ALARM, "IRQ_STATUS.ALARM after the rejection");
  env.check(env.read(CEL_REG_SLOT_VALID) == (1u << 1), "the rejected SIGN's slot is zeroized, the other kept");

  // the alarm clears, and the ring goes on
  env.write(CEL_REG_ALARM_CAUSE, CEL_ALARM_VERIFY_REJECT);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0, "ALARM_CAUSE clears on a write of one");
  post_vas_sign(env, 0, ps, Status::kKeyPolicy, "SIGN on the zeroized slot");
  SignRun after = post_vas_sign(env, 1, ps, Status::kOk, "SIGN after the rejection");
  ring_and_drain(env);
  sig = env.mem.read(after.addr, d.sig_bytes);
  env.check(cel::verify(ps, pk1, after.msg, sig) == Status::kOk, "the model accepts the signature after the rejection");
  env.check(!pk0.empty(), "slot 0 had a public key");
}
Register r_reject("top_sign_reject", top_sign_reject);

}  // namespace
}  // namespace tb
