#ifndef CEL_TB_UTIL_H
#define CEL_TB_UTIL_H

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <string>
#include <vector>

#include "Vcel_top_tb.h"
#include "cel_regs.h"
#include "tb_env.h"

namespace tb {

inline std::string hex_addr(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "0x%010" PRIx64, v);
  return buf;
}

// TEST FRAME

// Hooks, memory model settings and job checks of a test refer to its locals.
// When a test ends early by an error, the harness still runs cycles for its
// report, so these are put back or dropped as the test's frame goes.
class Restore {
 public:
  explicit Restore(Env& env) : env_(env), hooks_(env.hooks.size()), cfg_(env.mem.cfg), on_ar_(env.mem.on_ar) {}
  ~Restore() {
    if (env_.hooks.size() > hooks_) env_.hooks.erase(env_.hooks.begin() + static_cast<long>(hooks_), env_.hooks.end());
    env_.mem.cfg = cfg_;
    env_.mem.on_ar = on_ar_;
    if (std::uncaught_exceptions()) env_.forget_pending("the test ended early");
  }

 private:
  Env& env_;
  size_t hooks_;
  AxiConfig cfg_;
  std::function<void(const ReadBurst&)> on_ar_;
};

// JOB HELPERS

struct SignedMsg {
  Bytes msg;
  Bytes sig;
};

inline cel::Key key_for(const cel::ParamSet& ps, uint64_t seed) {
  return cel::keygen(ps, cel::test_bytes(seed, 2 * cel::derive(ps).lb));
}

inline SignedMsg sign_for(const cel::ParamSet& ps, const cel::Key& key, uint64_t seed, size_t msg_len) {
  cel::Derived d = cel::derive(ps);
  SignedMsg s{cel::test_bytes(seed, msg_len), {}};
  s.sig = cel::sign(ps, key, cel::test_bytes(seed + 1, d.lb), cel::test_bytes(seed + 2, 2 * d.lb), s.msg);
  return s;
}

inline Expect expect_status(cel::Status s, const std::string& what, uint32_t out_bytes = 0) {
  Expect e;
  e.status = {s};
  e.what = what;
  e.out_bytes = out_bytes;
  return e;
}

inline Job plain_job(Env& env, uint8_t op, unsigned set, unsigned slot) {
  Job job;
  job.op = op;
  job.set = static_cast<uint8_t>(set);
  job.slot = static_cast<uint8_t>(slot);
  job.tag = static_cast<uint32_t>(env.rng());
  return job;
}

inline void ring_and_drain(Env& env, uint64_t timeout = 1500000) {
  env.doorbell();
  env.drain(timeout);
}

inline bool job_running(Env& env, unsigned index) {
  uint32_t r = env.read(CEL_REG_RUNNING);
  return (r & CEL_RUNNING_ACTIVE) && (r & CEL_RUNNING_IDX_MASK) == (index & CEL_RING_IDX_MASK);
}

inline unsigned set_generation(Env& env, unsigned set) {
  env.write(CEL_REG_PS_SEL, set);
  return env.read(CEL_REG_PS_GEN) & CEL_PS_GEN_MASK;
}

inline unsigned loaded_sets(Env& env) {
  return (env.read(CEL_REG_PS_STATUS) >> CEL_PS_STATUS_LOADED_SHIFT) & CEL_PS_STATUS_LOADED_MASK;
}

inline void wait_ready(Env& env) {
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_READY) != 0; }, 600000, "STATUS.READY");
}

// a field of the descriptor of job `index` as it sits in the ring
inline uint64_t desc_field(Env& env, unsigned index, unsigned offset, unsigned bytes) {
  Bytes desc = env.mem.read(env.ring_base() + 64ull * (index % env.ring_size()) + offset, bytes);
  uint64_t v = 0;
  for (unsigned b = 0; b < bytes; ++b) v |= static_cast<uint64_t>(desc[b]) << (8 * b);
  return v;
}

// Every ID 1 read burst must lie inside one of the buffers the test placed, widened to 8-byte words.
class ReadFence {
 public:
  explicit ReadFence(Env& env) : env_(env) {
    auto previous = env.mem.on_ar;
    env.mem.on_ar = [this, previous](const ReadBurst& rb) {
      if (previous) previous(rb);
      if (rb.id != 1) return;
      uint64_t end = rb.addr + 8ull * (rb.len + 1);
      for (const auto& range : ranges_)
        if (rb.addr >= range.first && end <= range.second) return;
      env_.error("ID 1 read burst at " + hex_addr(rb.addr) + " (" + std::to_string(rb.len + 1) +
                 " beats) outside every job buffer");
    };
  }
  void allow(uint64_t addr, size_t len) {
    if (len) ranges_.push_back({addr & ~7ull, (addr + len + 7) & ~7ull});
  }
  // the buffers named by the descriptors of jobs from index `from` up to the last one posted
  void allow_posted(unsigned from) {
    for (unsigned j = from; j < env_.posted(); ++j) {
      auto field = [&](unsigned off, unsigned n) { return desc_field(env_, j, off, n); };
      uint64_t op = field(CEL_DESC_OPCODE, 1);
      if (op == CEL_OP_VERIFY || op == CEL_OP_SIGN) allow(field(CEL_DESC_MSG_ADDR, 8), field(CEL_DESC_MSG_LEN, 4));
      if (op == CEL_OP_VERIFY) allow(field(CEL_DESC_SIG_ADDR, 8), field(CEL_DESC_SIG_LEN, 4));
      if (op == CEL_OP_IMPORT_PK) allow(field(CEL_DESC_PK_ADDR, 8), field(CEL_DESC_PK_LEN, 4));
    }
  }

 private:
  Env& env_;
  std::vector<std::pair<uint64_t, uint64_t>> ranges_;
};

// Bytes of [addr, addr + len) that ID 1 read bursts issued since ar_from covered, and the first gap.
inline bool fully_read(Env& env, size_t ar_from, uint64_t addr, size_t len, uint64_t* gap) {
  std::vector<bool> seen(len, false);
  for (size_t j = ar_from; j < env.mem.ar_log.size(); ++j) {
    const ReadBurst& rb = env.mem.ar_log[j];
    if (rb.id != 1) continue;
    uint64_t lo = rb.addr, hi = rb.addr + 8ull * (rb.len + 1);
    for (uint64_t a = std::max(lo, addr); a < std::min(hi, addr + len); ++a) seen[a - addr] = true;
  }
  for (size_t j = 0; j < len; ++j)
    if (!seen[j]) {
      if (gap) *gap = addr + j;
      return false;
    }
  return true;
}

inline bool any_read(Env& env, size_t ar_from, uint64_t addr, size_t len) {
  for (size_t j = ar_from; j < env.mem.ar_log.size(); ++j) {
    const ReadBurst& rb = env.mem.ar_log[j];
    uint64_t hi = rb.addr + 8ull * (rb.len + 1);
    if (rb.id == 1 && rb.addr < addr + len && hi > addr) return true;
  }
  return false;
}

}  // namespace tb

#endif
