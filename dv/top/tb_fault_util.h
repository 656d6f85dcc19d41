#ifndef CEL_TB_FAULT_UTIL_H
#define CEL_TB_FAULT_UTIL_H

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "cel_fault.h"
#include "tb_util.h"

namespace tb {

inline const std::string kDut = "cel_top_tb.u_dut";

// cel_seq's job state JOB_RESULT (D3 code 6): the status is decided and the
// result waits for the job queue
inline constexpr uint32_t kSeqResult = 0x33;

// a scoreboard count of four bits per unit, with one parity bit per unit
inline constexpr unsigned kCountBits = 4;

// TARGETS

// the macro memories below the scope whose names hold `within`
inline std::vector<fault::Target> macros(const std::string& scope, const std::string& within = "") {
  return fault::find(kDut + scope, [&](const std::string& leaf, const std::string& full) {
    return leaf == "mem" && full.find(within) != std::string::npos;
  });
}

inline std::string bits_text(const std::vector<unsigned>& bits) {
  std::string s;
  for (unsigned b : bits) s += (s.empty() ? "" : ",") + std::to_string(b);
  return s;
}

// the lowest clear bit from `from` up of the first unit with commands outstanding, or none
inline std::vector<unsigned> busy_count_bit(const fault::Signal& count, unsigned from, int* unit) {
  std::vector<uint32_t> v = count.get();
  for (unsigned u = 0; u < count.width() / kCountBits; ++u) {
    unsigned n = (v[u * kCountBits / 32] >> (u * kCountBits % 32)) & 0xFu;
    if (!n) continue;
    for (unsigned b = from; b < kCountBits; ++b)
      if (!((n >> b) & 1u)) {
        *unit = static_cast<int>(u);
        return {u * kCountBits + b};
      }
  }
  return {};
}

// AIMS

// cycles after the first poll, which comes with the doorbell
inline std::function<bool(Env&)> after(uint64_t cycles) {
  auto start = std::make_shared<uint64_t>(0);
  return [start, cycles](Env& env) {
    if (!*start) *start = env.cycle;
    return env.cycle - *start >= cycles;
  };
}

inline std::function<bool(Env&)> in_round(unsigned round) {
  auto signal = std::make_shared<fault::Signal>(kDut + ".u_seq.round_q");
  return [signal, round](Env&) { return signal->get()[0] == round; };
}

// Pass p of a round loop, read from the round register. With two paths a pass runs a round
// pair and the register reads only the pair's even round, so pass p reads round p * PATHS.
inline std::function<bool(Env&)> in_pass(Env& env, unsigned pass) {
  return in_round(pass * env.paths());
}

// true from the cycle in which the sequencer takes a job (valid and ready at
// its job port), delayed by `cycles`
inline std::function<bool(Env&)> after_take(unsigned cycles) {
  auto valid = std::make_shared<fault::Signal>(kDut + ".u_seq.job_valid_i");
  auto ready = std::make_shared<fault::Signal>(kDut + ".u_seq.job_ready_o");
  auto taken = std::make_shared<uint64_t>(0);
  return [=](Env& env) {
    if (!*taken && valid->bit(0) && ready->bit(0)) *taken = env.cycle + 1;
    return *taken && env.cycle + 1 - *taken == cycles;
  };
}

// the sequencer holds a decided status (JOB_RESULT)
inline std::function<bool()> in_result(Env&) {
  auto state = std::make_shared<fault::Signal>(kDut + ".u_seq.state_q");
  return [state] { return state->get()[0] == kSeqResult; };
}

// the job queue's ring index of its held job is `index`
inline std::function<bool()> running_job(unsigned index) {
  auto run = std::make_shared<fault::Signal>(kDut + ".u_jobq.u_run_idx.value_q");
  return [run, index] { return run->get()[0] == (index & CEL_RING_IDX_MASK); };
}

// UPSETS

// Flips bits of the first macro word written after arm(), before any later
// clock edge, so the next read of that word sees the error.
class WriteTrap {
 public:
  WriteTrap(Env& env, const std::vector<fault::Target>& arrays, std::vector<unsigned> bits)
      : env_(env), snapshot_(arrays), bits_(std::move(bits)) {}
  void arm() {
    snapshot_.take();
    armed_ = true;
  }
  void poll() {
    if (!armed_ || fired_) return;
    auto hit = snapshot_.changed();
    if (hit.first < 0) return;
    fault::Signal word(snapshot_.arrays()[hit.first].name, hit.second);
    for (unsigned b : bits_) word.flip(b);
    env_.dut()->eval();
    fired_ = true;
    where_ = word.name();
    std::printf("[%" PRIu64 "] flipped bits %s of %s\n", env_.cycle, bits_text(bits_).c_str(), where_.c_str());
  }
  bool fired() const { return fired_; }

 private:
  Env& env_;
  fault::Snapshot snapshot_;
  std::vector<unsigned> bits_;
  bool armed_ = false, fired_ = false;
  std::string where_;
};

using BitPick = std::function<std::vector<unsigned>(const fault::Signal&)>;

// Flips bits of a flop the first time cond() holds.
class FlopUpset {
 public:
  FlopUpset(Env& env, const std::string& name, BitPick bits, std::function<bool()> cond)
      : env_(env), signal_(name), bits_(std::move(bits)), cond_(std::move(cond)) {}
  void poll() {
    if (fired_ || !cond_()) return;
    std::vector<unsigned> bits = bits_(signal_);
    std::string before = signal_.width() <= 64 ? fault::hex(signal_.get()) : "wide";
    for (unsigned b : bits) signal_.flip(b);
    env_.dut()->eval();
    fired_ = true;
    std::printf("[%" PRIu64 "] flipped bits %s of %s (was %s)\n", env_.cycle, bits_text(bits).c_str(),
                signal_.name().c_str(), before.c_str());
  }
  bool fired() const { return fired_; }

 private:
  Env& env_;
  fault::Signal signal_;
  BitPick bits_;
  std::function<bool()> cond_;
  bool fired_ = false;
};

inline BitPick fixed(std::vector<unsigned> bits) {
  return [bits](const fault::Signal&) { return bits; };
}

// Rings the doorbell for the posted jobs and calls poll every cycle until they complete.
inline void run_with(Env& env, const std::function<void()>& poll, uint64_t timeout = 1500000) {
  env.hooks.push_back(poll);
  env.doorbell();
  try {
    env.drain(timeout);
  } catch (...) {
    env.hooks.pop_back();
    throw;
  }
  env.hooks.pop_back();
}

// BENCH

inline void set_test_seeds(Env& env, const Bytes& seed, const Bytes& salt) {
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

// Boot with the design's assertions off, set 0 loaded, the ring set up, the
// alarm interrupt enabled, test seeds in use and the working memories taken
// after the sweep. Each test file draws its seeds from a tag of its own.
struct FaultBench {
  Env& env;
  cel::ParamSet ps;
  cel::Derived d;
  Bytes seed, salt;
  cel::Key key;  // the key every KEYGEN from the test seeds makes
  std::unique_ptr<fault::Snapshot> working;  // e' store and tree memories after the sweep

  FaultBench(Env& e, const cel::ParamSet& set, uint64_t seed_tag) : env(e), ps(set), d(cel::derive(set)) {
    // an upset breaks the invariants the design's assertions check, on purpose
    env.dut()->contextp()->assertOn(false);
    env.boot();
    env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
    env.ring_setup(16);
    env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_ALARM);
    seed = cel::test_bytes(env.seed * 100 + seed_tag, 64);
    salt = cel::test_bytes(env.seed * 100 + seed_tag + 1, 64);
    set_test_seeds(env, seed, salt);
    key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
    std::vector<fault::Target> memories = macros(".u_mat.u_estore");
    for (auto group : {macros(".u_tree.u_sign.u_seed_mem"), macros(".u_tree.u_sign.u_merkle_mem")})
      memories.insert(memories.end(), group.begin(), group.end());
    working = std::make_unique<fault::Snapshot>(memories);
  }

  // a KEYGEN from the test seeds, its public key checked against the model when it ends OK
  unsigned keygen(unsigned set, unsigned slot, cel::Status want, const std::string& what) {
    Job job = plain_job(env, CEL_OP_KEYGEN, set, slot);
    job.pk_addr = env.alloc(d.pk_bytes);
    job.pk_len = d.pk_bytes;
    Expect e = expect_status(want, what, want == cel::Status::kOk ? d.pk_bytes : 0);
    if (want == cel::Status::kOk) {
      Bytes pk = key.pk;
      uint64_t addr = job.pk_addr;
      Env* envp = &env;
      e.check = [envp, pk, addr, what] {
        envp->check(envp->mem.read(addr, pk.size()) == pk, what + ": public key differs from the model");
      };
    }
    return env.post(job, e);
  }
  unsigned keygen(unsigned slot, cel::Status want, const std::string& what) { return keygen(0, slot, want, what); }

  Bytes sign_seed() const { return Bytes(seed.begin(), seed.begin() + d.lb); }
  Bytes sign_salt() const { return Bytes(salt.begin(), salt.begin() + 2 * d.lb); }
  Bytes model_sig(const Bytes& msg) const { return cel::sign(ps, key, sign_seed(), sign_salt(), msg); }
  SignedMsg message(uint64_t s, size_t len) const { return sign_for(ps, key, s, len); }

  // a SIGN of msg into a buffer of sig_bytes + `spare` bytes of 0xEE
  Job sign_job(unsigned slot, uint8_t flags, const Bytes& msg, uint32_t spare = 16, unsigned set = 0) {
    Job job = plain_job(env, CEL_OP_SIGN, set, slot);
    job.flags = flags;
    job.msg_addr = env.place(msg);
    job.msg_len = static_cast<uint32_t>(msg.size());
    job.sig_len = d.sig_bytes + spare;
    job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
    return job;
  }
};

// CHECKS

inline void expect_alarm(Env& env, uint32_t cause, const std::string& what) {
  uint32_t got = env.read(CEL_REG_ALARM_CAUSE);
  std::printf("%s: ALARM_CAUSE %s\n", what.c_str(), hex32(got).c_str());
  env.check((got & cause) == cause, what + ": ALARM_CAUSE " + hex32(got) + ", expected bit " + hex32(cause));
  env.check(env.dut()->alarm_o, what + ": alarm_o low after the fault");
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_ALARM, what + ": IRQ_STATUS.ALARM clear after the fault");
  env.write(CEL_REG_ALARM_CAUSE, got);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0 && !env.dut()->alarm_o, what + ": the alarm does not clear");
}

inline void expect_no_alarm(Env& env, const std::string& what) {
  uint32_t got = env.read(CEL_REG_ALARM_CAUSE);
  env.check(got == 0 && !env.dut()->alarm_o, what + ": ALARM_CAUSE " + hex32(got) + " without a fault");
}

inline void expect_slots(Env& env, uint32_t mask, const std::string& what) {
  uint32_t valid = env.read(CEL_REG_SLOT_VALID);
  env.check(valid == mask, what + ": SLOT_VALID " + hex32(valid) + ", expected " + hex32(mask));
}

inline void expect_not_parked(Env& env, const std::string& what) {
  uint32_t parked = env.read(CEL_REG_PRESIGN);
  env.check(!(parked & CEL_PRESIGN_PARKED), what + ": PRESIGN register " + hex32(parked) + ", a presign is parked");
}

// no byte of a signature left in a buffer filled with 0xEE: each is zero or untouched
inline void expect_no_signature(Env& env, const Job& job, const std::string& what) {
  Bytes got = env.mem.read(job.sig_addr, job.sig_len);
  size_t left = std::count_if(got.begin(), got.end(), [](uint8_t x) { return x != 0 && x != 0xEE; });
  env.check(left == 0, what + ": " + std::to_string(left) + " signature bytes left in the buffer");
}

// words of the e' store and both tree memories that differ from their swept state
inline size_t dirty_words(FaultBench& b) { return b.working->changes().size(); }

// e, both v buffers, the e' store and both tree memories hold nothing of the job
inline void expect_cleared(FaultBench& b, const std::string& what) {
  Env& env = b.env;
  env.check(fault::Signal(kDut + ".u_mat.e_q").zero(), what + ": e not cleared");
  env.check(fault::Signal(kDut + ".u_mat.v_buf_o").zero(), what + ": v buffers not cleared");
  auto left = b.working->changes();
  if (!left.empty())
    env.error(what + ": " + std::to_string(left.size()) + " words of the e' store and tree memories differ from their " +
              "swept state, first " + b.working->arrays()[left[0].first].name + "[" + std::to_string(left[0].second) +
              "]");
}

// the last completion written to the entry of job `index`
inline const Completion* completion_of(Env& env, unsigned index) {
  for (size_t j = env.completions.size(); j-- > 0;)
    if (env.completions[j].entry == index % env.ring_size()) return &env.completions[j];
  return nullptr;
}

}  // namespace tb

#endif
