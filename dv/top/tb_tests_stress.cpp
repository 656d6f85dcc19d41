#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

// READY PATTERNS

enum class Stall { kNone, kFirst, kLast, kLong, kTrickle, kToggle, kRandom };

const char* stall_name(Stall s) {
  switch (s) {
    case Stall::kNone: return "none";
    case Stall::kFirst: return "first beat";
    case Stall::kLast: return "last beat";
    case Stall::kLong: return "long stretches";
    case Stall::kTrickle: return "trickle";
    case Stall::kToggle: return "toggle";
    case Stall::kRandom: return "random";
  }
  return "?";
}

// Ready pattern of one channel. An offer is new once the one before it was
// taken, and the pattern decides once per new offer how long it is held off.
// On the AW channel every address counts as a first and a last beat.
class Staller {
 public:
  explicit Staller(std::mt19937_64& rng) : rng_(rng) {}
  Stall mode = Stall::kNone;
  unsigned min_wait = 10, max_wait = 300;
  bool hold = false;  // ready low whatever the pattern, for a test that stops the channel
  uint64_t first_low = 0, last_low = 0, low = 0, offers = 0;  // cycles with an offer and ready low

  bool decide(uint64_t cycle, bool valid, bool first, bool last) {
    if (taken_) fresh_ = true;
    taken_ = false;
    if (valid && fresh_) {
      fresh_ = false;
      ++offers;
      unsigned wait = 0;
      if ((mode == Stall::kFirst && first) || (mode == Stall::kLast && last)) wait = span();
      if (mode == Stall::kRandom && rng_() % 100 < 30) wait = 1 + rng_() % 60;
      if (wait) hold_until_ = cycle + wait;
    }
    bool ready = !hold && cycle >= hold_until_;
    if (ready) {
      switch (mode) {
        case Stall::kLong:
          if (cycle >= phase_end_) {
            phase_low_ = !phase_low_;
            phase_end_ = cycle + (phase_low_ ? span() : 1 + rng_() % 40);
          }
          ready = !phase_low_;
          break;
        case Stall::kTrickle: ready = rng_() % 6 == 0; break;
        case Stall::kToggle: ready = (cycle / min_wait) % 2 == 0; break;
        case Stall::kRandom: ready = rng_() % 100 < 75; break;
        default: break;
      }
    }
    if (valid && !ready) {
      ++low;
      first_low += first;
      last_low += last;
    }
    taken_ = valid && ready;
    return ready;
  }

  void clear_counts() { first_low = last_low = low = offers = 0; }

 private:
  std::mt19937_64& rng_;
  bool taken_ = false, fresh_ = true, phase_low_ = false;
  uint64_t hold_until_ = 0, phase_end_ = 0;
  unsigned span() { return min_wait + static_cast<unsigned>(rng_() % (max_wait - min_wait + 1)); }
};

// The W and AW patterns of a test, hooked into the memory model. The gates
// are taken out again when the test ends, also on a time-out, because the
// environment still runs cycles after the test's locals are gone.
struct WritePatterns {
  Env& env;
  Staller w, aw;
  explicit WritePatterns(Env& e) : env(e), w(e.rng), aw(e.rng) { attach(); }
  ~WritePatterns() {
    env.mem.cfg.w_gate = nullptr;
    env.mem.cfg.aw_gate = nullptr;
    env.hooks.clear();
  }
  void attach() {
    env.mem.cfg.w_gate = [this](const BusView& v) { return w.decide(v.cycle, v.w_valid, v.w_first, v.w_last); };
    env.mem.cfg.aw_gate = [this](const BusView& v) { return aw.decide(v.cycle, v.aw_valid, true, true); };
  }
  void set(Stall w_mode, Stall aw_mode) {
    w.mode = w_mode;
    aw.mode = aw_mode;
  }
};

// Completion records (ID 0, two beats) whose second beat waited
size_t split_records(Env& env, size_t log_from) {
  size_t split = 0;
  for (size_t j = log_from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    if (wb.id == 0 && wb.beat_cycle.size() == 2 && wb.beat_cycle[1] > wb.beat_cycle[0] + 1) ++split;
  }
  return split;
}

// Every byte an ID 1 write burst strobes must lie in the output buffer of a
// KEYGEN or SIGN the test posted, which post_keygen and post_sign add while
// a fence is up. The previous listener is put back when the fence goes.
class WriteFence;
WriteFence* active_fence = nullptr;

class WriteFence {
 public:
  explicit WriteFence(Env& env) : env_(env), previous_(env.mem.on_write_done) {
    active_fence = this;
    env.mem.on_write_done = [this](const WriteBurst& wb) {
      if (previous_) previous_(wb);
      if (wb.id != 1) return;
      size_t outside = 0;
      uint64_t first = 0;
      for (size_t b = 0; b < wb.data.size(); ++b) {
        if (!wb.strobe[b]) continue;
        uint64_t a = wb.addr + b;
        bool inside = false;
        for (const auto& range : ranges_) inside |= a >= range.first && a < range.second;
        if (!inside && !outside++) first = a;
      }
      if (outside)
        env_.error("ID 1 write burst at " + hex_addr(wb.addr) + " strobes " + std::to_string(outside) +
                   " bytes outside every output buffer, the first at " + hex_addr(first));
    };
  }
  ~WriteFence() {
    env_.mem.on_write_done = previous_;
    active_fence = nullptr;
  }
  void allow(uint64_t addr, uint64_t len) { ranges_.push_back({addr, addr + len}); }

 private:
  Env& env_;
  std::function<void(const WriteBurst&)> previous_;
  std::vector<std::pair<uint64_t, uint64_t>> ranges_;
};

// FIRMWARE HELPERS

void boot_sets(Env& env, const std::vector<const ParamSet*>& sets, unsigned ring_size) {
  env.boot();
  for (unsigned j = 0; j < sets.size(); ++j)
    env.check(env.load_set(j, *sets[j]) == cel::LoadResult::kOk, "load of " + sets[j]->name + " into set " + std::to_string(j));
  env.ring_setup(ring_size);
}

struct Seeds {
  Bytes seed, salt;  // 64 bytes each, as the test registers hold them
  Bytes root(const ParamSet& ps) const { return Bytes(seed.begin(), seed.begin() + cel::derive(ps).lb); }
  Bytes salt_of(const ParamSet& ps) const { return Bytes(salt.begin(), salt.begin() + 2 * cel::derive(ps).lb); }
  Bytes seed_sk(const ParamSet& ps) const { return Bytes(seed.begin(), seed.begin() + 2 * cel::derive(ps).lb); }
};

// new test seeds, taken by every job from here on; the ring must be empty
Seeds use_seeds(Env& env, uint64_t n) {
  // seeds from even numbers and salts from odd ones, so that no seed of one
  // call equals a salt that a signature of another call carries
  Seeds s{cel::test_bytes(2 * n, 64), cel::test_bytes(2 * n + 1, 64)};
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t word_seed = 0, word_salt = 0;
    for (unsigned b = 0; b < 4; ++b) {
      word_seed |= static_cast<uint32_t>(s.seed[4 * j + b]) << (8 * b);
      word_salt |= static_cast<uint32_t>(s.salt[4 * j + b]) << (8 * b);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), word_seed), "TEST_SEED write in TEST");
    env.check(!env.write(CEL_REG_TEST_SALT(j), word_salt), "TEST_SALT write in TEST");
  }
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);
  return s;
}

struct Buffer {
  uint64_t addr = 0;
  size_t len = 0;
  Bytes before;
};

// an unaligned buffer longer than the output, with its contents kept
Buffer out_buffer(Env& env, size_t bytes) {
  Buffer buf;
  buf.len = bytes + 9 + env.rng() % 24;
  buf.addr = env.alloc(buf.len);
  buf.before = env.mem.read(buf.addr, buf.len);
  return buf;
}

// After a failed SIGN every byte of the buffer is either untouched or zero,
// and every byte the job wrote is zero. The beats named in `lenient` took an
// error response, and their bytes are not checked, because a subordinate that
// answers SLVERR may or may not have stored them.
void check_cleared(Env& env, const Buffer& buf, size_t log_from, const std::string& what,
                   const std::vector<std::pair<uint64_t, uint64_t>>& lenient = {}) {
  Bytes now = env.mem.read(buf.addr, buf.len);
  std::vector<bool> written(buf.len, false);
  for (size_t j = log_from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    for (size_t b = 0; b < wb.data.size(); ++b) {
      uint64_t a = wb.addr + b;
      if (!wb.strobe[b] || a < buf.addr || a >= buf.addr + buf.len) continue;
      bool excused = false;
      for (const auto& range : lenient) excused |= a >= range.first && a < range.second;
      if (!excused) written[a - buf.addr] = true;
    }
  }
  size_t left = 0, unzeroed = 0, wrote = 0, first = buf.len;
  for (size_t j = 0; j < buf.len; ++j) {
    wrote += written[j];
    bool excused = false;
    for (const auto& range : lenient) excused |= buf.addr + j >= range.first && buf.addr + j < range.second;
    if (!excused && now[j] != buf.before[j] && now[j] != 0) {
      ++left;
      first = std::min(first, j);
    }
    if (written[j] && now[j] != 0) {
      ++unzeroed;
      first = std::min(first, j);
    }
  }
  std::printf("%s: %zu buffer bytes written by the job\n", what.c_str(), wrote);
  env.check(left == 0 && unzeroed == 0, what + ": " + std::to_string(left) + " bytes left changed and " +
                                            std::to_string(unzeroed) + " written bytes not zeroed, the first at offset " +
                                            std::to_string(first));
}

struct Posted {
  unsigned index = 0;
  Buffer buf;
  size_t log_from = 0;
};

// KEYGEN checked against the model: the public key, pk_bytes reported, the
// buffer past pk_bytes untouched
Posted post_keygen(Env& env, unsigned set, unsigned slot, const ParamSet& ps, const Key& key, Status status,
                   const std::string& what) {
  Derived d = cel::derive(ps);
  Posted p;
  p.buf = out_buffer(env, d.pk_bytes);
  p.log_from = env.mem.write_log.size();
  if (active_fence) active_fence->allow(p.buf.addr, p.buf.len);
  Job job = plain_job(env, CEL_OP_KEYGEN, set, slot);
  job.pk_addr = p.buf.addr;
  job.pk_len = static_cast<uint32_t>(p.buf.len);
  Expect e = expect_status(status, what, status == Status::kOk ? d.pk_bytes : 0);
  if (status == Status::kOk) {
    Buffer buf = p.buf;
    Bytes pk = key.pk;
    e.check = [&env, buf, pk, what] {
      Bytes now = env.mem.read(buf.addr, buf.len);
      env.check(Bytes(now.begin(), now.begin() + pk.size()) == pk, what + ": public key differs from the model");
      env.check(std::equal(now.begin() + pk.size(), now.end(), buf.before.begin() + pk.size()),
                what + ": bytes past pk_bytes changed");
    };
  }
  p.index = env.post(job, e);
  return p;
}

// SIGN checked against the model: the signature byte for byte with sig_bytes
// reported and the bytes past it untouched, or, for any other status, zero
// output bytes and no signature byte left in the buffer.
Posted post_sign(Env& env, unsigned set, unsigned slot, uint8_t flags, const ParamSet& ps, const Bytes& msg,
                 const Bytes& want, Status status, const std::string& what) {
  Derived d = cel::derive(ps);
  Posted p;
  p.buf = out_buffer(env, d.sig_bytes);
  p.log_from = env.mem.write_log.size();
  if (active_fence) active_fence->allow(p.buf.addr, p.buf.len);
  Job job = plain_job(env, CEL_OP_SIGN, set, slot);
  job.flags = flags;
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = p.buf.addr;
  job.sig_len = static_cast<uint32_t>(p.buf.len);
  Expect e = expect_status(status, what, status == Status::kOk ? d.sig_bytes : 0);
  Buffer buf = p.buf;
  size_t log_from = p.log_from;
  if (status == Status::kOk) {
    e.check = [&env, buf, want, what] {
      Bytes now = env.mem.read(buf.addr, buf.len);
      Bytes got(now.begin(), now.begin() + want.size());
      if (got != want) {
        size_t j = 0;
        while (j < want.size() && got[j] == want[j]) ++j;
        env.error(what + ": signature differs from the model from byte " + std::to_string(j) + " of " +
                  std::to_string(want.size()));
      }
      env.check(std::equal(now.begin() + want.size(), now.end(), buf.before.begin() + want.size()),
                what + ": bytes past sig_bytes changed");
    };
  } else if (status != Status::kBusError) {
    // a bus error's test knows which beat failed and checks the buffer itself
    e.check = [&env, buf, log_from, what] { check_cleared(env, buf, log_from, what); };
  }
  p.index = env.post(job, e);
  return p;
}

Bytes flip_one(Env& env, Bytes sig) {
  sig[env.rng() % sig.size()] ^= static_cast<uint8_t>(1 + env.rng() % 255);
  return sig;
}

// W BACKPRESSURE

// One round under each pattern: KEYGEN on two sets, SIGN with and without
// verify after sign, VERIFY of good and bad signatures and a bad opcode, all
// in one ring. Every output byte is compared with the model, and the
// completions must arrive in ring order.
void top_stress_w_backpressure(Env& env) {
  const ParamSet& ps0 = cel::test_set("tiny-g-f128");
  const ParamSet& ps1 = cel::test_set("tiny-r-t128");
  boot_sets(env, {&ps0, &ps1}, 16);
  WritePatterns pat(env);
  WriteFence write_fence(env);
  struct Round {
    Stall w, aw;
    unsigned min_wait, max_wait;
  };
  const Round rounds[] = {{Stall::kFirst, Stall::kNone, 20, 250},  {Stall::kLast, Stall::kNone, 20, 250},
                          {Stall::kLong, Stall::kNone, 50, 500},   {Stall::kTrickle, Stall::kFirst, 20, 300},
                          {Stall::kRandom, Stall::kLong, 30, 300}, {Stall::kNone, Stall::kFirst, 50, 400},
                          {Stall::kFirst, Stall::kLast, 1, 3},     {Stall::kToggle, Stall::kToggle, 1, 1},
                          {Stall::kToggle, Stall::kNone, 2, 2}};
  uint64_t first_low = 0, last_low = 0;
  size_t log_start = env.mem.write_log.size();
  unsigned r = 0;
  for (const Round& round : rounds) {
    std::string tag = std::string("W ") + stall_name(round.w) + ", AW " + stall_name(round.aw);
    Seeds seeds = use_seeds(env, env.seed * 1000 + 10 * r++);
    pat.set(round.w, round.aw);
    pat.w.min_wait = pat.aw.min_wait = round.min_wait;
    pat.w.max_wait = pat.aw.max_wait = round.max_wait;
    pat.w.clear_counts();
    pat.aw.clear_counts();
    uint64_t start = env.cycle;
    Key k0 = cel::keygen(ps0, seeds.seed_sk(ps0)), k1 = cel::keygen(ps1, seeds.seed_sk(ps1));
    Bytes m0 = cel::test_bytes(env.seed * 1000 + r, 1 + env.rng() % 300);
    Bytes m1 = cel::test_bytes(env.seed * 1000 + 500 + r, env.rng() % 200);
    Bytes s0 = cel::sign(ps0, k0, seeds.root(ps0), seeds.salt_of(ps0), m0);
    Bytes s1 = cel::sign(ps1, k1, seeds.root(ps1), seeds.salt_of(ps1), m1);
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 0), expect_status(Status::kOk, tag + ": ZEROIZE_SLOT 0"));
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 1, 1), expect_status(Status::kOk, tag + ": ZEROIZE_SLOT 1"));
    post_keygen(env, 0, 0, ps0, k0, Status::kOk, tag + ": KEYGEN on " + ps0.name);
    post_keygen(env, 1, 1, ps1, k1, Status::kOk, tag + ": KEYGEN on " + ps1.name);
    post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps0, m0, s0, Status::kOk, tag + ": SIGN with verify after sign");
    post_sign(env, 1, 1, 0, ps1, m1, s1, Status::kOk, tag + ": SIGN");
    post_sign(env, 1, 1, CEL_FLAG_VERIFY_AFTER_SIGN, ps1, m1, s1, Status::kOk, tag + ": SIGN with verify after sign");
    env.verify_job(0, 0, m0, s0, Status::kOk, tag + ": VERIFY of the SIGN's signature");
    env.verify_job(1, 1, m1, flip_one(env, s1), Status::kInvalid, tag + ": VERIFY of a changed signature");
    env.post(plain_job(env, 0x3E, 0, 0), expect_status(Status::kBadJob, tag + ": unknown opcode"));
    post_sign(env, 0, 0, 0, ps0, m0, s0, Status::kOk, tag + ": SIGN after the bad opcode");
    ring_and_drain(env);
    std::printf("%s: %" PRIu64 " cycles, W low with a beat offered %" PRIu64 " cycles (first beat %" PRIu64
                ", last beat %" PRIu64 "), AW low with an address offered %" PRIu64 " cycles\n",
                tag.c_str(), env.cycle - start, pat.w.low, pat.w.first_low, pat.w.last_low, pat.aw.low);
    if (round.w == Stall::kFirst) env.check(pat.w.first_low > 0, tag + ": no first beat was held off");
    if (round.w == Stall::kLast) env.check(pat.w.last_low > 0, tag + ": no last beat was held off");
    if (round.w == Stall::kLong) env.check(pat.w.low > 1000, tag + ": W was not held off for long");
    if (round.aw != Stall::kNone) env.check(pat.aw.low > 0, tag + ": no address was held off");
    first_low += pat.w.first_low;
    last_low += pat.w.last_low;
  }
  size_t split = split_records(env, log_start);
  std::printf("completion records with a wait between their beats: %zu\n", split);
  env.check(split > 0, "no completion record waited between its two beats");
  env.check(first_low > 0 && last_low > 0, "first and last beats were held off");
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(alarm == 0, "ALARM_CAUSE " + hex32(alarm) + " after the backpressure rounds");
}
Register r_w_backpressure("top_stress_w_backpressure", top_stress_w_backpressure);

// RANDOM BUS TIMING

// Expected state of the slots and the presign, following the jobs in ring order
struct SlotModel {
  bool valid = false;
  unsigned set = 0, policy = 0;
  Key key;
};

struct PresignModel {
  bool parked = false;
  unsigned slot = 0, set = 0;
  Seeds seeds;
};

// AW and W readiness comes from the patterns alone
void random_timing(Env& env, AxiConfig& cfg, WritePatterns& pat) {
  cfg.aw_ready_pct = cfg.w_ready_pct = 100;
  cfg.read_latency = 1 + env.rng() % 100;
  cfg.read_jitter = env.rng() % 2 ? env.rng() % 200 : 0;
  cfg.write_latency = 1 + env.rng() % 60;
  cfg.ar_ready_pct = 40 + env.rng() % 61;
  cfg.r_valid_pct = 40 + env.rng() % 61;
  cfg.b_valid_pct = 40 + env.rng() % 61;
  cfg.interleave = env.rng() % 3 != 0;
  static const Stall w_modes[] = {Stall::kNone,    Stall::kFirst,  Stall::kLast,  Stall::kLong,
                                  Stall::kTrickle, Stall::kToggle, Stall::kRandom};
  static const Stall aw_modes[] = {Stall::kNone, Stall::kFirst, Stall::kRandom};
  pat.set(w_modes[env.rng() % 7], aw_modes[env.rng() % 3]);
  pat.w.min_wait = pat.aw.min_wait = 1 + env.rng() % 20;
  if (pat.w.mode == Stall::kToggle) pat.w.min_wait = 1 + env.rng() % 3;
  pat.w.max_wait = pat.aw.max_wait = pat.w.min_wait + env.rng() % 200;
  std::printf("bus: read latency %u + up to %u, write latency %u, AR ready %u%%, R valid %u%%, B valid %u%%, "
              "interleave %d, W %s, AW %s, waits %u to %u\n",
              cfg.read_latency, cfg.read_jitter, cfg.write_latency, cfg.ar_ready_pct, cfg.r_valid_pct, cfg.b_valid_pct,
              cfg.interleave, stall_name(pat.w.mode), stall_name(pat.aw.mode), pat.w.min_wait, pat.w.max_wait);
}

void random_ring(Env& env, uint64_t salt) {
  env.rng.seed(salt * 1000003 + env.seed);
  const ParamSet* sets[] = {&cel::test_set("tiny-r-t128"), &cel::test_set("tiny-g-f128"), &cel::test_set("small-r-f192")};
  const unsigned kSets = 3, kSlots = 8;
  boot_sets(env, {sets[0], sets[1], sets[2]}, 16);
  unsigned slots_built = (env.read(CEL_REG_HWCFG) >> CEL_HWCFG_KEY_SLOTS_SHIFT) & CEL_HWCFG_KEY_SLOTS_MASK;
  env.check(slots_built >= kSlots, "the build has " + std::to_string(slots_built) + " key slots, the test uses 8");
  WritePatterns pat(env);
  struct KeepAr {
    Env& env;
    std::function<void(const ReadBurst&)> saved;
    ~KeepAr() { env.mem.on_ar = saved; }
  } keep_ar{env, env.mem.on_ar};
  ReadFence fence(env);
  WriteFence write_fence(env);
  SlotModel slot[kSlots];
  PresignModel presign;
  static const unsigned ring_sizes[] = {4, 8, 16, 32};
  unsigned counts[8] = {};
  unsigned signs = 0;

  for (unsigned phase = 0; phase < 4; ++phase) {
    Seeds seeds = use_seeds(env, salt * 100 + phase);
    unsigned ring = ring_sizes[env.rng() % 4];
    env.ring_setup(ring);
    random_timing(env, env.mem.cfg, pat);
    std::printf("phase %u: ring of %u\n", phase, ring);
    unsigned left = 16;
    while (left) {
      unsigned batch = std::min<unsigned>(left, 1 + env.rng() % ring);
      unsigned mark = env.posted();
      for (unsigned b = 0; b < batch; ++b, --left) {
        // a full slot is mostly used with its own set
        unsigned x = static_cast<unsigned>(env.rng() % kSlots);
        SlotModel& s = slot[x];
        unsigned set = static_cast<unsigned>(env.rng() % kSets);
        if (s.valid && env.rng() % 4) set = s.set;
        // the larger set is drawn less often, to bound the run time
        if (set == 2 && !s.valid && env.rng() % 2) set = static_cast<unsigned>(env.rng() % 2);
        const ParamSet& ps = *sets[set];
        bool same_set = s.valid && s.set == set;
        bool can_sign = same_set && s.policy == CEL_POLICY_SIGN_VERIFY;
        Bytes msg = cel::test_bytes(env.rng(), env.rng() % 5 == 0 ? 0 : env.rng() % 700);
        std::string what = "phase " + std::to_string(phase) + " " + ps.name + " slot " + std::to_string(x);
        unsigned kind = static_cast<unsigned>(env.rng() % 16);
        // SIGNs only when they can succeed most of the time
        if ((kind >= 4 && kind < 8) && !can_sign && env.rng() % 4) kind = 0;
        if (kind < 3) {
          Key key = cel::keygen(ps, seeds.seed_sk(ps));
          Status st = s.valid ? Status::kKeyPolicy : Status::kOk;
          post_keygen(env, set, x, ps, key, st, what + ": KEYGEN");
          if (!s.valid) s = SlotModel{true, set, CEL_POLICY_SIGN_VERIFY, key};
          presign.parked = false;
          ++counts[0];
        } else if (kind == 3) {
          Key key = key_for(ps, env.rng());
          env.import_pk(set, x, key.pk, s.valid ? Status::kKeyPolicy : Status::kOk, what + ": IMPORT_PK");
          if (!s.valid) s = SlotModel{true, set, CEL_POLICY_VERIFY, key};
          ++counts[1];
        } else if (kind < 7) {
          uint8_t flags = env.rng() % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0;
          Bytes sig = can_sign ? cel::sign(ps, s.key, seeds.root(ps), seeds.salt_of(ps), msg) : Bytes{};
          Posted p = post_sign(env, set, x, flags, ps, msg, sig, can_sign ? Status::kOk : Status::kKeyPolicy,
                               what + (flags ? ": SIGN with verify after sign" : ": SIGN"));
          fence.allow(p.buf.addr, p.buf.len);
          presign.parked = false;
          signs += can_sign;
          ++counts[2];
        } else if (kind == 7) {
          // PRESIGN, then most of the time the SIGN that uses it
          Status st = can_sign ? Status::kOk : Status::kKeyPolicy;
          env.post(plain_job(env, CEL_OP_PRESIGN, set, x), expect_status(st, what + ": PRESIGN"));
          presign = PresignModel{can_sign, x, set, seeds};
          ++counts[3];
          if (b + 1 < batch && env.rng() % 4) {
            ++b;
            --left;
            uint8_t flags = CEL_FLAG_USE_PRESIGN | (env.rng() % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0);
            Bytes sig = can_sign ? cel::sign(ps, s.key, presign.seeds.root(ps), presign.seeds.salt_of(ps), msg) : Bytes{};
            Posted p = post_sign(env, set, x, flags, ps, msg, sig, can_sign ? Status::kOk : Status::kKeyPolicy,
                                 what + ": SIGN with the PRESIGN");
            fence.allow(p.buf.addr, p.buf.len);
            presign.parked = false;
            signs += can_sign;
            ++counts[4];
          }
        } else if (kind < 12) {
          if (!s.valid) {
            SignedMsg sm = sign_for(ps, key_for(ps, 5), env.rng(), msg.size());
            env.verify_job(set, x, sm.msg, sm.sig, Status::kKeyPolicy, what + ": VERIFY on an empty slot");
          } else {
            const ParamSet& key_set = *sets[s.set];
            SignedMsg sm = sign_for(key_set, s.key, env.rng(), msg.size());
            bool bad = env.rng() % 3 == 0;
            if (bad) sm.sig = flip_one(env, sm.sig);
            Status st = same_set ? cel::verify(ps, s.key.pk, sm.msg, sm.sig) : Status::kKeyPolicy;
            env.verify_job(set, x, sm.msg, sm.sig, st, what + (bad ? ": VERIFY of a changed signature" : ": VERIFY"));
          }
          ++counts[5];
        } else if (kind < 14) {
          env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, set, x), expect_status(Status::kOk, what + ": ZEROIZE_SLOT"));
          s = SlotModel{};
          if (presign.parked && presign.slot == x) presign.parked = false;
          ++counts[6];
        } else {
          if (env.rng() % 2) {
            env.post(plain_job(env, 0x40 + env.rng() % 64, set, x), expect_status(Status::kBadJob, what + ": unknown opcode"));
          } else {
            // a SIGN with use presign and no presign bound to the slot
            bool bound = presign.parked && presign.slot == x && presign.set == set;
            Status st = !can_sign ? Status::kKeyPolicy : bound ? Status::kOk : Status::kNoPresign;
            Bytes sig = st == Status::kOk ? cel::sign(ps, s.key, presign.seeds.root(ps), presign.seeds.salt_of(ps), msg)
                                          : Bytes{};
            Posted p = post_sign(env, set, x, CEL_FLAG_USE_PRESIGN, ps, msg, sig, st, what + ": SIGN with use presign");
            fence.allow(p.buf.addr, p.buf.len);
            presign.parked = false;
            signs += st == Status::kOk;
          }
          ++counts[7];
        }
      }
      fence.allow_posted(mark);
      ring_and_drain(env, 1500000);
    }
  }
  std::printf("random ring: %u KEYGEN, %u IMPORT_PK, %u SIGN, %u PRESIGN, %u SIGN after PRESIGN, %u VERIFY, "
              "%u ZEROIZE_SLOT, %u bad opcode or presign jobs, %u signatures made\n",
              counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], counts[7], signs);
  env.check(signs > 0, "no SIGN of the random ring made a signature");
  for (unsigned x = 0; x < kSlots; ++x) {
    env.write(CEL_REG_SLOT_SEL, x);
    uint32_t info = env.read(CEL_REG_SLOT_INFO);
    uint32_t want = slot[x].valid ? CEL_SLOT_INFO_VALID | slot[x].policy << CEL_SLOT_INFO_POLICY_SHIFT : 0;
    uint32_t mask = CEL_SLOT_INFO_VALID | 3u << CEL_SLOT_INFO_POLICY_SHIFT;
    env.check((info & mask) == want, "slot " + std::to_string(x) + ": SLOT_INFO " + hex32(info) + ", expected valid and policy " +
                                          hex32(want));
  }
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(alarm == 0, "ALARM_CAUSE " + hex32(alarm) + " after the random ring");
}
Register r_bus_a("top_stress_bus_a", [](Env& env) { random_ring(env, 11); });
Register r_bus_b("top_stress_bus_b", [](Env& env) { random_ring(env, 22); });
Register r_bus_c("top_stress_bus_c", [](Env& env) { random_ring(env, 33); });

// ERRORS AND ABORTS WITH WRITES IN FLIGHT

// the 8-byte beat holding byte `offset` of a buffer
std::pair<uint64_t, uint64_t> beat_at(const Buffer& buf, size_t offset) {
  uint64_t lo = (buf.addr + offset) & ~7ull;
  return {lo, lo + 8};
}

bool slot_valid(Env& env, unsigned slot) { return (env.read(CEL_REG_SLOT_VALID) >> slot) & 1u; }

void top_stress_write_errors(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  const ParamSet& ps1 = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps, &ps1}, 16);
  WritePatterns pat(env);
  WriteFence write_fence(env);
  Seeds seeds = use_seeds(env, env.seed * 1000 + 7);
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  Key key1 = cel::keygen(ps1, seeds.seed_sk(ps1));
  post_keygen(env, 0, 0, ps, key, Status::kOk, "KEYGEN");
  post_keygen(env, 1, 1, ps1, key1, Status::kOk, "KEYGEN on set 1");
  ring_and_drain(env);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 8, 150);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
  Bytes sig1 = cel::sign(ps1, key1, seeds.root(ps1), seeds.salt_of(ps1), msg);

  // SLVERR or DECERR on one signature beat, with W held off around it
  struct WriteError {
    const char* what;
    Stall w;
    uint8_t flags;
    uint8_t resp;
    size_t offset;  // byte of the signature in the failing beat
  };
  const WriteError cases[] = {
      {"SLVERR in the middle of the signature, W last beats held", Stall::kLast, CEL_FLAG_VERIFY_AFTER_SIGN, 2, d.sig_bytes / 2},
      {"DECERR on the first signature beat, W first beats held", Stall::kFirst, 0, 3, 0},
      {"SLVERR on the last signature beat, W in long stretches", Stall::kLong, CEL_FLAG_VERIFY_AFTER_SIGN, 2, d.sig_bytes - 1},
      {"DECERR in the middle of the signature, W trickling", Stall::kTrickle, 0, 3, d.sig_bytes / 3},
  };
  for (const WriteError& c : cases) {
    std::string what = std::string("SIGN with ") + c.what;
    pat.set(c.w, Stall::kRandom);
    pat.w.min_wait = 20;
    pat.w.max_wait = 300;
    Posted p = post_sign(env, 0, 0, c.flags, ps, msg, {}, Status::kBusError, what);
    auto beat = beat_at(p.buf, c.offset);
    env.mem.errors.push_back({false, beat.first, beat.second, c.resp, 1});
    post_sign(env, 1, 1, 0, ps1, msg, sig1, Status::kOk, "SIGN on set 1 after the " + std::string(c.what));
    ring_and_drain(env);
    env.check(env.mem.errors.back().remaining == 0, what + ": the failing beat was never written");
    env.mem.errors.clear();
    check_cleared(env, p.buf, p.log_from, what, {beat});
    env.check(slot_valid(env, 0), what + ": the slot was erased, but a SIGN that ends BUS_ERROR keeps it");
    post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, sig, Status::kOk, "SIGN after the " + std::string(c.what));
    ring_and_drain(env);
  }

  // KEYGEN with SLVERR on its public key write
  pat.set(Stall::kLong, Stall::kFirst);
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 2), expect_status(Status::kOk, "ZEROIZE_SLOT 2"));
  Posted kg = post_keygen(env, 0, 2, ps, key, Status::kBusError, "KEYGEN with SLVERR on its public key, W in long stretches");
  env.mem.errors.push_back({false, kg.buf.addr, kg.buf.addr + 8, 2, 1});
  ring_and_drain(env);
  env.check(env.mem.errors.back().remaining == 0, "the KEYGEN's failing beat was never written");
  env.mem.errors.clear();
  env.check(!slot_valid(env, 2), "slot 2 holds a key after its KEYGEN ended BUS_ERROR");
  post_keygen(env, 0, 2, ps, key, Status::kOk, "KEYGEN into slot 2 again");
  ring_and_drain(env);

  // Aborts while W is stopped: before the first signature beat is taken and
  // in the middle of a burst. The job ends ABORTED with zero output bytes,
  // every signature byte it wrote is zeroed and its slot is erased.
  for (unsigned beats_first : {0u, 3u, 17u}) {
    std::string what = "SIGN aborted with W stopped after " + std::to_string(beats_first) + " signature beats";
    if (!slot_valid(env, 0)) {
      post_keygen(env, 0, 0, ps, key, Status::kOk, "KEYGEN before the " + what);
      ring_and_drain(env);
    }
    pat.set(Stall::kRandom, Stall::kNone);
    pat.w.min_wait = 1;
    pat.w.max_wait = 20;
    Posted p = post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, {}, Status::kAborted, what);
    post_sign(env, 1, 1, CEL_FLAG_VERIFY_AFTER_SIGN, ps1, msg, sig1, Status::kOk, "SIGN on set 1 after the " + what);
    // count W beats into the victim's buffer and stop W once enough went
    unsigned taken = 0;
    env.hooks.push_back([&env, &taken, &pat, beats_first] {
      Vcel_top_tb* dut = env.dut();
      if (dut->m_axi_wvalid_o && dut->m_axi_wready_i) ++taken;
      if (taken >= beats_first) pat.w.hold = true;
    });
    size_t log_before = env.mem.write_log.size();
    uint64_t aw_seen = 0;
    env.doorbell();
    env.wait_until(
        [&] {
          if (!aw_seen && env.dut()->m_axi_awvalid_o && env.dut()->m_axi_awid_o == 1 && job_running(env, p.index))
            aw_seen = env.cycle;
          return pat.w.hold && env.dut()->m_axi_wvalid_o && aw_seen && env.cycle > aw_seen + 100;
        },
        200000, "W stopped with a signature beat offered");
    env.hooks.pop_back();
    bool running = job_running(env, p.index);
    env.check(running, what + ": the SIGN is not running at the abort");
    unsigned unanswered = env.mem.writes_unanswered(1);
    env.write(CEL_REG_ABORT, p.index & CEL_RING_IDX_MASK);
    env.run(200);
    pat.w.hold = false;
    std::printf("%s: abort with %u write bursts unanswered, %zu bursts logged before it\n", what.c_str(), unanswered,
                env.mem.write_log.size() - log_before);
    env.drain();
    env.run(100);
    env.check(env.mem.writes_unanswered(1) == 0 && env.mem.reads_outstanding() == 0, what + ": bursts left after the abort");
    env.check(!slot_valid(env, 0), what + ": the signing slot is not zeroized");
    uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
    env.check(alarm == 0, what + ": ALARM_CAUSE " + hex32(alarm));
  }

  // KEYGEN aborted with W stopped: ABORTED, no key
  {
    std::string what = "KEYGEN aborted with W stopped";
    env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 3), expect_status(Status::kOk, "ZEROIZE_SLOT 3"));
    Posted p = post_keygen(env, 0, 3, ps, key, Status::kAborted, what);
    env.doorbell();
    // W stops once the KEYGEN runs, which is after the record before it has left the W channel
    env.wait_until([&] { return job_running(env, p.index); }, 200000, "the KEYGEN's start");
    pat.w.hold = true;
    env.wait_until([&] { return env.dut()->m_axi_wvalid_o && job_running(env, p.index); }, 200000,
                   "the KEYGEN's public key beat");
    env.run(150);
    env.write(CEL_REG_ABORT, p.index & CEL_RING_IDX_MASK);
    env.run(100);
    pat.w.hold = false;
    env.drain();
    env.check(!slot_valid(env, 3), what + ": slot 3 holds a key");
  }

  // the slot signs again
  post_keygen(env, 0, 0, ps, key, Status::kOk, "KEYGEN after the aborts");
  post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, sig, Status::kOk, "SIGN after the aborts");
  ring_and_drain(env);

  // SLVERR on a completion write whose second beat waits: the ring stops
  pat.set(Stall::kLast, Stall::kNone);
  pat.w.min_wait = 50;
  pat.w.max_wait = 200;
  size_t log_from = env.mem.write_log.size();
  unsigned index = env.posted();
  uint64_t cpl = env.cpl_base() + 16ull * (index % env.ring_size());
  env.mem.errors.push_back({false, cpl + 8, cpl + 16, 2, 1});
  post_sign(env, 1, 1, 0, ps1, msg, sig1, Status::kOk, "SIGN whose completion write fails on its second beat");
  env.doorbell();
  env.wait_until([&] { return env.pending() == 0; }, 400000, "the failing completion write");
  env.wait_until([&] { return (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR) != 0; }, 3000,
                 "IRQ_STATUS.RING_ERROR after the completion write error");
  env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED, "STATUS.RING_STOPPED after the completion write error");
  env.check(env.cpl_prod() == (index & CEL_RING_IDX_MASK), "CPL_PROD stays at the failed entry");
  env.check(split_records(env, log_from) == 1, "the failing record did not wait between its beats");
  env.mem.errors.clear();
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_RING_ERROR);
  env.consume(env.posted() - env.consumed_count());
  env.ring_setup(16);
  post_sign(env, 1, 1, CEL_FLAG_VERIFY_AFTER_SIGN, ps1, msg, sig1, Status::kOk, "SIGN after RING_RESET");
  ring_and_drain(env);
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(alarm == 0, "ALARM_CAUSE " + hex32(alarm) + " after the bus errors");
}
Register r_write_errors("top_stress_write_errors", top_stress_write_errors);

// ABORT WHILE A COMPLETION RECORD WAITS ON W

// The first beat of a VERIFY's completion record is taken and W then stops,
// so the second beat waits. The SIGN or KEYGEN behind it is aborted while the
// record is still open, the KEYGEN once its public key address is out. The
// drain of the aborted job must not touch the record, which arrives whole
// with its status, and the aborted job ends ABORTED with its bytes zeroed.
void top_stress_abort_record_wait(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  boot_sets(env, {&ps}, 16);
  WritePatterns pat(env);
  WriteFence write_fence(env);
  Seeds seeds = use_seeds(env, env.seed * 1000 + 21);
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  post_keygen(env, 0, 0, ps, key, Status::kOk, "KEYGEN");
  ring_and_drain(env);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 22, 2000);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
  SignedMsg sm = sign_for(ps, key, 2200, 60);
  Bytes sm_sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), sm.msg);

  // W stops after the first beat that follows an ID 0 address
  bool armed = false, record_aw = false, data_aw = false;
  unsigned after_aw = 0;
  env.hooks.push_back([&] {
    Vcel_top_tb* dut = env.dut();
    if (armed && dut->m_axi_awvalid_o && dut->m_axi_awready_i && dut->m_axi_awid_o == 0) record_aw = true;
    if (pat.w.hold && dut->m_axi_awvalid_o && dut->m_axi_awid_o == 1) data_aw = true;
    if (record_aw && dut->m_axi_wvalid_o && dut->m_axi_wready_i && ++after_aw == 1) pat.w.hold = true;
  });

  unsigned started = 0, aborted = 0;
  for (unsigned round = 0; round < 4; ++round) {
    bool keygen = round % 2 == 1;
    std::string what = std::string(keygen ? "KEYGEN" : "SIGN") + " aborted while the record before it waits, round " +
                       std::to_string(round);
    if (!slot_valid(env, 0)) {
      post_keygen(env, 0, 0, ps, key, Status::kOk, "KEYGEN before the " + what);
      ring_and_drain(env);
    }
    if (keygen) {
      env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 1), expect_status(Status::kOk, "ZEROIZE_SLOT 1"));
      ring_and_drain(env);
    }
    env.verify_job(0, 0, sm.msg, sm.sig, Status::kOk, "VERIFY whose record waits, round " + std::to_string(round));
    Posted victim = keygen ? post_keygen(env, 0, 1, ps, key, Status::kAborted, what)
                           : post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, {}, Status::kAborted, what);
    // a KEYGEN round keeps slot 0, and an aborted SIGN erases it
    post_sign(env, 0, 0, 0, ps, sm.msg, keygen ? sm_sig : Bytes{}, keygen ? Status::kOk : Status::kKeyPolicy,
              "SIGN after the " + what);
    armed = true;
    record_aw = data_aw = false;
    after_aw = 0;
    pat.w.hold = false;
    env.doorbell();
    env.wait_until([&] { return pat.w.hold; }, 200000, what + ": the first beat of the VERIFY's record");
    // the next job may start once the record is handed over, but need not
    bool running = false, done = false;
    for (unsigned j = 0; j < 40 && !running; ++j) running = job_running(env, victim.index);
    if (running) {
      ++started;
      // the KEYGEN is aborted once its public key address is out, with its
      // data queued behind the record's beat, the SIGN early in its run
      // or, where the engine holds its address back while W is stopped, after 20,000 cycles
      if (keygen) {
        for (unsigned j = 0; j < 20000 && !data_aw; ++j) env.tick();
        if (!data_aw) std::printf("%s: no public key address while the record's beat was held\n", what.c_str());
      } else {
        env.run(300);
      }
      if (job_running(env, victim.index)) {
        env.write(CEL_REG_ABORT, victim.index & CEL_RING_IDX_MASK);
        ++aborted;
        done = true;
        std::printf("%s: abort written with the record's second beat held\n", what.c_str());
      }
      env.run(200);
    }
    pat.w.hold = false;
    armed = false;
    if (!done) {
      env.wait_until([&] { return job_running(env, victim.index); }, 200000, what + ": the job running");
      env.write(CEL_REG_ABORT, victim.index & CEL_RING_IDX_MASK);
      std::printf("%s: the job did not start while the record waited, aborted after it\n", what.c_str());
    }
    env.drain();
    if (keygen) env.check(!slot_valid(env, 1), what + ": slot 1 holds a key");
    if (!keygen) env.check(!slot_valid(env, 0), what + ": the signing slot is not zeroized");
    uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
    env.check(alarm == 0, what + ": ALARM_CAUSE " + hex32(alarm));
  }
  std::printf("jobs started while the record before them waited: %u of 4, aborted then: %u\n", started, aborted);

  if (!slot_valid(env, 0)) post_keygen(env, 0, 0, ps, key, Status::kOk, "KEYGEN after the aborts");
  post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, sig, Status::kOk, "SIGN after the aborts");
  ring_and_drain(env);
}
Register r_abort_record_wait("top_stress_abort_record_wait", top_stress_abort_record_wait);

// ABORTS ACROSS A JOB

// Cycles from the doorbell to the completion's AW handshake of the jobs posted
uint64_t timed_drain(Env& env) {
  uint64_t start = env.cycle;
  ring_and_drain(env);
  return env.completions.back().aw_cycle - start;
}

// A SIGN with verify after sign, or a VERIFY, is aborted at ten points
// spread over its run, with the W and AW patterns of the round. The jobs
// behind it (a VERIFY, a SIGN on the other set and a VERIFY of a changed
// signature) must come out exactly as the model has them, so no unit may
// keep state from the aborted job.
void top_stress_abort_sweep(Env& env) {
  const ParamSet& ps0 = cel::test_set("tiny-g-f128");
  const ParamSet& ps1 = cel::test_set("tiny-r-t128");
  boot_sets(env, {&ps0, &ps1}, 16);
  WritePatterns pat(env);
  WriteFence write_fence(env);
  Seeds seeds = use_seeds(env, env.seed * 1000 + 31);
  Key key0 = cel::keygen(ps0, seeds.seed_sk(ps0)), key1 = cel::keygen(ps1, seeds.seed_sk(ps1));
  post_keygen(env, 0, 0, ps0, key0, Status::kOk, "KEYGEN on set 0");
  post_keygen(env, 1, 1, ps1, key1, Status::kOk, "KEYGEN on set 1");
  env.import_pk(1, 2, key1.pk, Status::kOk, "IMPORT_PK on set 1");
  env.import_pk(0, 3, key0.pk, Status::kOk, "IMPORT_PK on set 0");
  ring_and_drain(env);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 32, 400);
  Bytes sig0 = cel::sign(ps0, key0, seeds.root(ps0), seeds.salt_of(ps0), msg);
  Bytes sig1 = cel::sign(ps1, key1, seeds.root(ps1), seeds.salt_of(ps1), msg);
  SignedMsg long_msg = sign_for(ps0, key0, 3300, 3000);
  SignedMsg by_key1 = sign_for(ps1, key1, 3400, 90);

  // reference runs under the default bus
  post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps0, msg, sig0, Status::kOk, "reference SIGN");
  uint64_t sign_cycles = timed_drain(env);
  env.verify_job(0, 3, long_msg.msg, long_msg.sig, Status::kOk, "reference VERIFY");
  uint64_t verify_cycles = timed_drain(env);
  std::printf("reference SIGN with verify after sign %" PRIu64 " cycles, VERIFY %" PRIu64 " cycles\n", sign_cycles,
              verify_cycles);

  static const Stall w_modes[] = {Stall::kNone, Stall::kRandom, Stall::kLast, Stall::kToggle, Stall::kFirst};
  unsigned aborted = 0;
  for (unsigned point = 1; point <= 10; ++point) {
    bool verify = point % 3 == 0;
    // points up to 85% of the reference run, so the status is not decided yet
    uint64_t at = (verify ? verify_cycles : sign_cycles) * (point * 85 / 10) / 100;
    std::string what = std::string(verify ? "VERIFY" : "SIGN") + " aborted " + std::to_string(at) + " cycles after the doorbell";
    pat.set(w_modes[point % 5], point % 2 ? Stall::kRandom : Stall::kNone);
    pat.w.min_wait = pat.aw.min_wait = 1 + point;
    pat.w.max_wait = pat.aw.max_wait = 10 + 4 * point;
    if (!verify && !slot_valid(env, 0)) {
      post_keygen(env, 0, 0, ps0, key0, Status::kOk, "KEYGEN before the " + what);
      ring_and_drain(env);
    }
    Posted victim;
    if (verify)
      victim.index = env.verify_job(0, 3, long_msg.msg, long_msg.sig, Status::kAborted, what);
    else
      victim = post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps0, msg, {}, Status::kAborted, what);
    env.verify_job(1, 2, by_key1.msg, by_key1.sig, Status::kOk, "VERIFY after the " + what);
    post_sign(env, 1, 1, point % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0, ps1, msg, sig1, Status::kOk, "SIGN after the " + what);
    env.verify_job(0, 3, long_msg.msg, flip_one(env, long_msg.sig), Status::kInvalid, "changed VERIFY after the " + what);
    uint64_t start = env.cycle;
    env.doorbell();
    env.wait_until([&] { return env.cycle >= start + at; }, at + 10, what);
    env.check(job_running(env, victim.index), what + ": the job is not running at the abort");
    env.write(CEL_REG_ABORT, victim.index & CEL_RING_IDX_MASK);
    ++aborted;
    env.drain();
    if (!verify) env.check(!slot_valid(env, 0), what + ": the signing slot is not zeroized");
    env.check((env.read(CEL_REG_SLOT_VALID) & 0xEu) == 0xEu, what + ": slots 1 to 3 lost a key");
    uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
    env.check(alarm == 0, what + ": ALARM_CAUSE " + hex32(alarm));
  }
  std::printf("aborts: %u\n", aborted);

  if (!slot_valid(env, 0)) post_keygen(env, 0, 0, ps0, key0, Status::kOk, "KEYGEN after the sweep");
  post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps0, msg, sig0, Status::kOk, "SIGN after the sweep");
  ring_and_drain(env);
}
Register r_abort_sweep("top_stress_abort_sweep", top_stress_abort_sweep);

// STRAY RESPONSE BETWEEN THE BEATS OF A RECORD

// W stops after the first beat of a SIGN's completion record, and an R beat
// or B response of ID 1 arrives with nothing outstanding and no other job in
// the ring. The first beat was handed to the DMA long before, so the stray
// stops the ring with RING_ERROR and the record stays as written: OK with
// sig_bytes and the signature in place.
void top_stress_stray_record_wait(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps}, 16);
  WritePatterns pat(env);
  WriteFence write_fence(env);
  Seeds seeds = use_seeds(env, env.seed * 1000 + 51);
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  post_keygen(env, 0, 0, ps, key, Status::kOk, "KEYGEN");
  ring_and_drain(env);
  Bytes msg = cel::test_bytes(env.seed * 1000 + 52, 120);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);

  bool armed = false, record_aw = false;
  unsigned after_aw = 0;
  env.hooks.push_back([&] {
    Vcel_top_tb* dut = env.dut();
    if (armed && dut->m_axi_awvalid_o && dut->m_axi_awready_i && dut->m_axi_awid_o == 0) record_aw = true;
    if (record_aw && dut->m_axi_wvalid_o && dut->m_axi_wready_i && ++after_aw == 1) pat.w.hold = true;
  });

  for (bool read : {false, true}) {
    std::string what = std::string("SIGN whose record meets a stray ") + (read ? "R beat" : "B response") + " between its beats";
    post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, sig, Status::kOk, what);
    armed = true;
    record_aw = false;
    after_aw = 0;
    pat.w.hold = false;
    size_t seen = env.completions.size();
    env.doorbell();
    env.wait_until([&] { return pat.w.hold; }, 200000, what + ": the first beat of the record");
    env.run(40);
    env.check(env.mem.reads_outstanding(1) == 0 && env.mem.writes_unanswered(1) == 0, what + ": ID 1 bursts outstanding");
    if (read)
      env.mem.inject_stray_beat(1);
    else
      env.mem.inject_stray_b(1);
    env.run(2);
    env.wait_until([&] { return read ? !env.mem.r_offered() : !env.mem.b_offered(); }, 3000, what + ": the stray taken");
    env.run(40);
    pat.w.hold = false;
    armed = false;
    env.wait_until([&] { return env.completions.size() > seen; }, 20000, what + ": the record");
    env.wait_until([&] { return (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR) != 0; }, 3000,
                   what + ": IRQ_STATUS.RING_ERROR");
    env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED, what + ": STATUS.RING_STOPPED");
    const Completion& c = env.completions.back();
    std::printf("%s: record status %u with %u output bytes\n", what.c_str(), c.status, c.out_bytes);
    env.check(c.out_bytes == d.sig_bytes, what + ": the record's byte count changed");
    size_t reads = env.mem.ar_log.size();
    env.run(500);
    env.check(env.mem.ar_log.size() == reads, what + ": a stopped ring reads");
    env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_RING_ERROR);
    env.consume(env.posted() - env.consumed_count());
    env.ring_setup(16);
  }
  post_sign(env, 0, 0, 0, ps, msg, sig, Status::kOk, "SIGN after RING_RESET");
  ring_and_drain(env);
}
Register r_stray_record("top_stress_stray_record_wait", top_stress_stray_record_wait);

// RESET WITH W STOPPED

// Reset of the engine and the memory model while W is stopped with a
// signature beat offered, after a few beats of the SIGN went out. After the
// reset the engine loads, makes its key and signs again, byte for byte.
void top_stress_reset_w_stopped(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  WritePatterns pat(env);
  WriteFence write_fence(env);
  for (unsigned round = 0; round < 2; ++round) {
    std::string what = "round " + std::to_string(round);
    boot_sets(env, {&ps}, 16);
    Seeds seeds = use_seeds(env, env.seed * 1000 + 41 + round);
    Key key = cel::keygen(ps, seeds.seed_sk(ps));
    Bytes msg = cel::test_bytes(env.seed * 1000 + 43, 77);
    Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
    pat.set(Stall::kRandom, Stall::kNone);
    pat.w.hold = false;
    post_keygen(env, 0, 0, ps, key, Status::kOk, what + ": KEYGEN");
    post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, sig, Status::kOk, what + ": SIGN");
    ring_and_drain(env);
    if (round == 1) break;

    // the next SIGN is reset with W stopped inside a burst
    post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, ps, msg, sig, Status::kOk, what + ": SIGN cut by the reset");
    unsigned taken = 0;
    env.hooks.push_back([&] {
      Vcel_top_tb* dut = env.dut();
      if (dut->m_axi_wvalid_o && dut->m_axi_wready_i) ++taken;
      if (taken >= 5 + 8 * round) pat.w.hold = true;
    });
    env.doorbell();
    env.wait_until([&] { return pat.w.hold && env.dut()->m_axi_wvalid_o; }, 200000,
                   what + ": W stopped with a signature beat offered");
    env.run(50);
    env.hooks.pop_back();
    env.forget_pending("reset with W stopped");
    pat.w.hold = false;
  }
}
Register r_reset_w("top_stress_reset_w_stopped", top_stress_reset_w_stopped);

// STRAY RESPONSES WHILE AN ADDRESS WAITS

// An R beat or B response of ID 1 while the engine's first ID 1 address of a
// job waits for its ready has nothing outstanding on the bus, so it is a
// stray response and the job ends BUS_ERROR. The address is let through
// afterwards, and the ring goes on.
class StrayWhileWaiting {
 public:
  explicit StrayWhileWaiting(Env& env) : env_(env) {
    env.mem.cfg.ar_gate = [this](const BusView& v) { return !(hold_ar_ && v.ar_valid && v.ar_id == 1); };
    env.mem.cfg.aw_gate = [this](const BusView& v) { return !(hold_aw_ && v.aw_valid && v.aw_id == 1); };
    env.hooks.push_back([this] {
      Vcel_top_tb* dut = env_.dut();
      ar_wait_ = dut->m_axi_arvalid_o && dut->m_axi_arid_o == 1 && !dut->m_axi_arready_i ? ar_wait_ + 1 : 0;
      aw_wait_ = dut->m_axi_awvalid_o && dut->m_axi_awid_o == 1 && !dut->m_axi_awready_i ? aw_wait_ + 1 : 0;
    });
  }
  ~StrayWhileWaiting() {
    env_.mem.cfg.ar_gate = nullptr;
    env_.mem.cfg.aw_gate = nullptr;
    env_.hooks.clear();
  }

  // rings the doorbell with ID 1 addresses held, and sends the stray
  // response once job `index` has one waiting
  void hit(bool read, unsigned index, const std::string& what) {
    hold_ar_ = read;
    hold_aw_ = !read;
    env_.doorbell();
    uint64_t& wait = read ? ar_wait_ : aw_wait_;
    env_.wait_until(
        [&] {
          bool idle = read ? env_.mem.reads_outstanding(1) == 0 : env_.mem.writes_unanswered(1) == 0;
          if (env_.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED) throw Fatal(what + ": the ring stopped");
          return wait > 20 && idle && job_running(env_, index);
        },
        300000, what + ": an ID 1 address waiting with nothing of ID 1 outstanding");
    if (read)
      env_.mem.inject_stray_beat(1);
    else
      env_.mem.inject_stray_b(1);
    env_.run(2);
    env_.wait_until([&] { return read ? !env_.mem.r_offered() : !env_.mem.b_offered(); }, 3000,
                    what + ": the stray response taken");
    env_.check(wait > 0, what + ": the address no longer waits when the stray response is taken");
    env_.run(30);
    hold_ar_ = hold_aw_ = false;
    env_.drain();
    env_.check(!(env_.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR),
               what + ": IRQ_STATUS.RING_ERROR set, though the job held the stray response");
  }

 private:
  Env& env_;
  bool hold_ar_ = false, hold_aw_ = false;
  uint64_t ar_wait_ = 0, aw_wait_ = 0;
};

struct StraySetup {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Seeds seeds;
  Key key;
  Bytes msg;
  Bytes sig;
};

StraySetup stray_setup(Env& env) {
  StraySetup st;
  boot_sets(env, {&st.ps}, 16);
  st.seeds = use_seeds(env, env.seed * 1000 + 3);
  st.key = cel::keygen(st.ps, st.seeds.seed_sk(st.ps));
  post_keygen(env, 0, 0, st.ps, st.key, Status::kOk, "KEYGEN");
  ring_and_drain(env);
  st.msg = cel::test_bytes(4243, 100);
  st.sig = cel::sign(st.ps, st.key, st.seeds.root(st.ps), st.seeds.salt_of(st.ps), st.msg);
  return st;
}

// an R beat while a VERIFY's first data read waits, twice
void top_stress_stray_r_waiting(Env& env) {
  StraySetup st = stray_setup(env);
  StrayWhileWaiting stray(env);
  for (unsigned round = 0; round < 2; ++round) {
    SignedMsg sm = sign_for(st.ps, st.key, 4242 + round, 900);
    std::string what = "VERIFY hit by an R beat while its read address waits, round " + std::to_string(round);
    unsigned v = env.verify_job(0, 0, sm.msg, sm.sig, Status::kBusError, what);
    env.verify_job(0, 0, sm.msg, sm.sig, Status::kOk, "VERIFY after the stray R beat");
    stray.hit(true, v, what);
  }
  post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, st.ps, st.msg, st.sig, Status::kOk, "SIGN after the stray R beats");
  ring_and_drain(env);
}
Register r_stray_r("top_stress_stray_r_waiting", top_stress_stray_r_waiting);

// a B response while a KEYGEN's public key address waits, and while a SIGN's
// first signature address waits
void top_stress_stray_b_waiting(Env& env) {
  StraySetup st = stray_setup(env);
  StrayWhileWaiting stray(env);

  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 1), expect_status(Status::kOk, "ZEROIZE_SLOT 1"));
  Posted kg = post_keygen(env, 0, 1, st.ps, st.key, Status::kBusError, "KEYGEN hit by a B response while its write address waits");
  stray.hit(false, kg.index, "KEYGEN");
  env.check(!slot_valid(env, 1), "slot 1 holds a key after its KEYGEN ended BUS_ERROR");

  Posted sg = post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, st.ps, st.msg, {}, Status::kBusError,
                        "SIGN hit by a B response while its write address waits");
  env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 1), expect_status(Status::kOk, "ZEROIZE_SLOT 1 again"));
  post_keygen(env, 0, 1, st.ps, st.key, Status::kOk, "KEYGEN after the stray B response");
  stray.hit(false, sg.index, "SIGN");
  check_cleared(env, sg.buf, sg.log_from, "SIGN hit by a stray B response");
  env.check(slot_valid(env, 0), "slot 0 was erased by a SIGN that ended BUS_ERROR");

  post_sign(env, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, st.ps, st.msg, st.sig, Status::kOk, "SIGN after the stray B responses");
  ring_and_drain(env);
}
Register r_stray_b("top_stress_stray_b_waiting", top_stress_stray_b_waiting);

}  // namespace
}  // namespace tb
