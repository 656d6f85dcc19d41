// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <cinttypes>
#include <cstdio>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Status;

const unsigned kBoundBits = 24;
const unsigned kWaits = 7;  // the bus watchdog's counts: AR, AW, W, R by ID, B by ID

// The first `count` bit flips of the single set bit of a bound's copy, one
// flip a cycle from `from` cycles after the take.
struct BoundFlip {
  fault::Signal copies;
  unsigned copy;
  bool fired = false;
  explicit BoundFlip(const std::string& name, unsigned c) : copies(name), copy(c) {}
  void flip_high(Env& env) {
    std::vector<uint32_t> v = copies.get();
    for (int b = kBoundBits - 1; b >= 0; --b) {
      unsigned at = copy * kBoundBits + static_cast<unsigned>(b);
      if ((v[at / 32] >> (at % 32)) & 1u) {
        copies.flip(at);
        env.dut()->eval();
        fired = true;
        std::printf("[%" PRIu64 "] flipped bit %u of %s toward zero\n", env.cycle, at, copies.name().c_str());
        return;
      }
    }
  }
};

// BUS_BOUND at its floor and ENT_BOUND at reset each lose their one set bit
// in one copy while a KEYGEN and a SIGN run. Each copy is repaired and
// counted once, no stall or alarm follows and both jobs match the model.
void bound_toward_zero(Env& env) {
  FaultBench b(env, cel::test_set("tiny-r-t128"), 61);
  env.write(CEL_REG_BUS_BOUND, 0);
  uint32_t count_before = env.read(CEL_REG_CORR_COUNT);
  std::string what = "bounds flipped toward zero";
  b.keygen(0, Status::kOk, "KEYGEN while " + what);
  Bytes msg = cel::test_bytes(env.seed * 100 + 62, 300);
  Job sign = b.sign_job(0, 0, msg);
  Bytes want = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                         Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), msg);
  Expect e = expect_status(Status::kOk, "SIGN while " + what, b.d.sig_bytes);
  uint64_t addr = sign.sig_addr;
  Env* envp = &env;
  e.check = [envp, addr, want, what] {
    envp->check(envp->mem.read(addr, want.size()) == want, "SIGN while " + what + ": signature differs from the model");
  };
  env.post(sign, e);

  BoundFlip bus(kDut + ".u_csr.u_bus_bound.copy_q", 0);
  BoundFlip ent(kDut + ".u_csr.u_ent_bound.copy_q", 2);
  auto taken = after_take(40);
  uint64_t bus_at = 0;
  run_with(env, [&] {
    if (!bus.fired && taken(env)) {
      bus.flip_high(env);
      bus_at = env.cycle;
    } else if (bus.fired && !ent.fired && env.cycle >= bus_at + 10) {
      ent.flip_high(env);
    }
  });
  env.check(bus.fired && ent.fired, what + ": a flip did not happen");
  expect_no_alarm(env, what);
  env.check(env.read(CEL_REG_BUS_BOUND) == CEL_BOUND_FLOOR, what + ": BUS_BOUND reads " + hex32(env.read(CEL_REG_BUS_BOUND)));
  env.check(env.read(CEL_REG_ENT_BOUND) == CEL_BOUND_RESET, what + ": ENT_BOUND reads " + hex32(env.read(CEL_REG_ENT_BOUND)));
  uint32_t counted = env.read(CEL_REG_CORR_COUNT) - count_before;
  env.check(counted == 2, what + ": " + std::to_string(counted) + " corrected upsets counted, want 2");
  env.check(!(env.read(CEL_REG_STATUS) & (CEL_STATUS_RING_STOPPED | CEL_STATUS_ABANDONED)), what + ": ring stopped");
}
Register r_toward_zero("fault_bound_toward_zero", bound_toward_zero);

// A wait count of the bus watchdog jumps past the bound while a data read is
// owed, and a copy of the stall flag is set. The parity restarts the count
// and the vote keeps the stall clear, so the VERIFY ends OK.
void watch_count_flip(Env& env) {
  FaultBench b(env, cel::test_set("tiny-r-t128"), 63);
  env.write(CEL_REG_BUS_BOUND, 0);
  std::string what = "bus wait count and stall copy flipped";
  b.keygen(0, Status::kOk, "KEYGEN");
  run_with(env, [] {});
  Bytes msg = cel::test_bytes(env.seed * 100 + 64, 2000);
  Bytes sig = cel::sign(b.ps, b.key, cel::test_bytes(env.seed * 100 + 65, b.d.lb),
                        cel::test_bytes(env.seed * 100 + 66, 2 * b.d.lb), msg);
  env.mem.cfg.read_latency = 80;
  env.verify_job(0, 0, msg, sig, Status::kOk, "VERIFY while the " + what);

  fault::Signal counts(kDut + ".u_dma.u_watch.count_q");
  fault::Signal stall(kDut + ".u_dma.u_watch.stall_q");
  env.check(counts.width() == kWaits * kBoundBits, what + ": the wait counts are " + std::to_string(counts.width()) + " bits");
  bool count_flipped = false, stall_flipped = false;
  run_with(env, [&] {
    if (count_flipped) {
      if (!stall_flipped) {
        stall.flip(1);
        env.dut()->eval();
        stall_flipped = true;
        std::printf("[%" PRIu64 "] flipped bit 1 of %s\n", env.cycle, stall.name().c_str());
      }
      return;
    }
    std::vector<uint32_t> v = counts.get();
    for (unsigned w = 0; w < kWaits; ++w) {
      unsigned at = w * kBoundBits;
      uint32_t c = 0;
      for (unsigned bit = 0; bit < kBoundBits; ++bit) c |= ((v[(at + bit) / 32] >> ((at + bit) % 32)) & 1u) << bit;
      if (c < 20) continue;
      counts.flip(at + kBoundBits - 1);
      env.dut()->eval();
      count_flipped = true;
      std::printf("[%" PRIu64 "] flipped the top bit of wait count %u (was %u)\n", env.cycle, w, c);
      return;
    }
  });
  env.mem.cfg.read_latency = 20;
  env.check(count_flipped && stall_flipped, what + ": a flip did not happen");
  expect_no_alarm(env, what);
  env.check(!(env.read(CEL_REG_STATUS) & (CEL_STATUS_RING_STOPPED | CEL_STATUS_ABANDONED)), what + ": ring stopped");
}
Register r_watch_count("fault_bus_wait_count_verify", watch_count_flip);

// DMA COUNT

// A data read's count of bursts on the bus raised while a VERIFY's
// message reads run. The count must carry a check, so the VERIFY should end
// with FAULT and PARITY and the ring go on; today the count has none.
void dma_count_flip(Env& env) {
  FaultBench b(env, cel::test_set("tiny-r-t128"), 71);
  env.write(CEL_REG_BUS_BOUND, 0);
  std::string what = "a DMA read count raised";
  b.keygen(0, Status::kOk, "KEYGEN");
  run_with(env, [] {});
  Bytes msg = cel::test_bytes(env.seed * 100 + 72, 2000);
  Bytes sig = cel::sign(b.ps, b.key, cel::test_bytes(env.seed * 100 + 73, b.d.lb),
                        cel::test_bytes(env.seed * 100 + 74, 2 * b.d.lb), msg);
  env.mem.cfg.read_latency = 80;
  env.verify_job(0, 0, msg, sig, Status::kFault, "VERIFY with " + what);

  // accepted_q is two counts of four bits, ID 0 in the low bits
  fault::Signal accepted(kDut + ".u_dma.u_rd_track.accepted_q");
  bool flipped = false;
  run_with(env, [&] {
    if (flipped) return;
    uint32_t data = (accepted.get()[0] >> 4) & 0xFu;
    if (data == 0 || data > 3) return;
    unsigned bit = data == 1 ? 5 : 6;
    accepted.flip(bit);
    env.dut()->eval();
    flipped = true;
    std::printf("[%" PRIu64 "] raised the data read count from %u\n", env.cycle, data);
  }, 200000);
  env.mem.cfg.read_latency = 20;
  env.check(flipped, what + ": no data read was on the bus");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED), what + ": ring stopped");
}
Register r_dma_count("fault_dma_count_verify", dma_count_flip);

// ENTROPY DESTINATION

// A flip of the random bytes' destination, of the beat offered (KEYGEN's
// seed) or of the request (SIGN's seed), ends the job with FAULT and PARITY
// and its slot empty. The next KEYGEN and SIGN match the model.
void entropy_destination(Env& env, bool offered) {
  FaultBench b(env, cel::test_set("tiny-r-t128"), offered ? 67 : 69);
  std::string what = std::string("flip of the entropy destination of the ") + (offered ? "beat" : "request");
  Bytes msg = cel::test_bytes(env.seed * 100 + 70, 100);
  Bytes want = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                         Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), msg);
  auto sign_ok = [&](const std::string& name) {
    Job sign = b.sign_job(0, 0, msg);
    Expect e = expect_status(Status::kOk, name, b.d.sig_bytes);
    uint64_t addr = sign.sig_addr;
    Env* envp = &env;
    e.check = [envp, addr, want, name] {
      envp->check(envp->mem.read(addr, want.size()) == want, name + ": signature differs from the model");
    };
    env.post(sign, e);
  };
  if (offered) {
    b.keygen(0, Status::kFault, "KEYGEN with a " + what);
  } else {
    b.keygen(0, Status::kOk, "KEYGEN");
    run_with(env, [] {});
    Job sign = b.sign_job(0, 0, msg);
    env.post(sign, expect_status(Status::kFault, "SIGN with a " + what));
  }

  const std::string scope = kDut + ".u_csr.u_entropy.";
  fault::Signal guard(scope + (offered ? "out_valid_q" : "active_q"));
  fault::Signal target(scope + (offered ? "out_dst_q" : "dst_q"));
  bool flipped = false;
  run_with(env, [&] {
    if (flipped || !guard.bit(0)) return;
    target.flip(0);
    env.dut()->eval();
    flipped = true;
    std::printf("[%" PRIu64 "] flipped %s\n", env.cycle, target.name().c_str());
  });
  env.check(flipped, what + ": no random bytes were due");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  expect_slots(env, 0, what);
  b.keygen(0, Status::kOk, "KEYGEN after the " + what);
  sign_ok("SIGN after the " + what);
  run_with(env, [] {});
  expect_no_alarm(env, what + ", jobs after it");
}
Register r_dst_beat("fault_entropy_dst_beat_keygen", [](Env& env) { entropy_destination(env, true); });
Register r_dst_request("fault_entropy_dst_request_sign", [](Env& env) { entropy_destination(env, false); });

// TRNG STAGING VALID

// With the TRNG silent from reset, one copy of the staging register's valid
// is raised. The staged word (zero since reset) must not enter the buffer,
// so a KEYGEN from the TRNG once it runs takes exactly the words the TRNG
// gave and matches the model.
void trng_valid_flip(Env& env) {
  const cel::ParamSet& ps = cel::test_set("tiny-r-t128");
  cel::Derived d = cel::derive(ps);
  env.dut()->contextp()->assertOn(false);
  env.trng.valid_pct = 0;
  env.boot();
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
  env.ring_setup(16);
  std::string what = "a raised TRNG staging valid";

  fault::Signal valid(kDut + ".u_csr.u_entropy.stage_valid_q");
  env.check(!valid.bit(0), what + ": the staging register holds a word with the TRNG silent");
  valid.flip(0);
  env.dut()->eval();
  std::printf("[%" PRIu64 "] flipped %s\n", env.cycle, valid.name().c_str());
  env.run(50);

  env.trng.valid_pct = 60;
  size_t from = env.trng.first_since_reset;
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, 0);
  job.pk_addr = env.alloc(d.pk_bytes);
  job.pk_len = d.pk_bytes;
  Expect e = expect_status(Status::kOk, "KEYGEN from the TRNG after " + what, d.pk_bytes);
  uint64_t addr = job.pk_addr;
  Env* envp = &env;
  e.check = [envp, ps, addr, from, d, what] {
    cel::Key key = cel::keygen(ps, envp->trng.bytes_from(from, 2 * d.lb));
    envp->check(envp->mem.read(addr, key.pk.size()) == key.pk,
                "KEYGEN after " + what + ": public key differs from the model of the TRNG words");
  };
  env.post(job, e);
  run_with(env, [] {});
  expect_no_alarm(env, what);
}
Register r_trng_valid("fault_trng_valid_keygen", trng_valid_flip);

}  // namespace
}  // namespace tb

#endif
