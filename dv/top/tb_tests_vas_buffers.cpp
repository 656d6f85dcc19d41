#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

constexpr unsigned kGuard = 16;  // bytes kept on each side of a buffer
constexpr uint8_t kVas = CEL_FLAG_VERIFY_AFTER_SIGN;

Bytes head(const Bytes& b, size_t len) { return Bytes(b.begin(), b.begin() + len); }

uint64_t word_of(uint64_t addr) { return addr & ~7ull; }

bool overlaps(uint64_t lo, uint64_t hi, uint64_t addr, size_t len) { return lo < addr + len && hi > addr; }

// READ BEATS

// Every ID 1 R beat taken, with the address of its word. The subordinate
// answers one ID in AR order, so each beat belongs to the oldest ID 1 burst
// that still owes beats. The state is shared with the hooks, which outlive
// the monitor when a test ends early.
class ReadBeats {
 public:
  struct Beat {
    uint64_t word;
    uint64_t cycle;
  };

  explicit ReadBeats(Env& env) : state_(std::make_shared<State>()) {
    auto state = state_;
    auto previous = env.mem.on_ar;
    env.mem.on_ar = [state, previous](const ReadBurst& rb) {
      if (previous) previous(rb);
      if (rb.id == 1) state->owed.push_back({rb.addr, rb.len, 0});
    };
    Env* envp = &env;
    env.hooks.push_back([state, envp] {
      Vcel_top_tb* dut = envp->dut();
      if (envp->in_reset() || !dut->m_axi_rvalid_i || !dut->m_axi_rready_o || dut->m_axi_rid_i != 1) return;
      if (state->owed.empty()) return;
      Owed& burst = state->owed.front();
      uint64_t word = burst.addr + 8ull * burst.next++;
      state->beats.push_back({word, envp->cycle});
      if (burst.next > burst.len || dut->m_axi_rlast_i) state->owed.pop_front();
      if (state->on_beat) state->on_beat(word, envp->cycle);
    });
  }

  const std::vector<Beat>& beats() const { return state_->beats; }
  void on_beat(std::function<void(uint64_t, uint64_t)> fn) { state_->on_beat = std::move(fn); }

 private:
  struct Owed {
    uint64_t addr;
    unsigned len;
    unsigned next;
  };
  struct State {
    std::deque<Owed> owed;
    std::vector<Beat> beats;
    std::function<void(uint64_t, uint64_t)> on_beat;
  };
  std::shared_ptr<State> state_;
};

// MEMORY IMAGE

// The bytes a test expects in host memory around its buffers
class Image {
 public:
  void take(Env& env, uint64_t addr, size_t len) { spans_.push_back({addr, env.mem.read(addr, len)}); }
  void put(uint64_t addr, const Bytes& data) {
    for (auto& [base, bytes] : spans_)
      for (size_t j = 0; j < data.size(); ++j)
        if (addr + j >= base && addr + j < base + bytes.size()) bytes[addr + j - base] = data[j];
  }
  // reports how many bytes differ and the first of them
  void compare(Env& env, const std::string& what) const {
    for (const auto& [base, bytes] : spans_) {
      Bytes now = env.mem.read(base, bytes.size());
      size_t differ = 0, first = bytes.size();
      for (size_t j = 0; j < bytes.size(); ++j)
        if (now[j] != bytes[j]) {
          ++differ;
          first = std::min(first, j);
        }
      if (differ)
        env.error(what + ": " + std::to_string(differ) + " bytes differ from the expected image, the first at " +
                  hex_addr(base + first));
    }
  }

 private:
  std::vector<std::pair<uint64_t, Bytes>> spans_;
};

// BENCH

void load_test_seeds(Env& env, const Bytes& seed, const Bytes& salt) {
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t word_seed = 0, word_salt = 0;
    for (unsigned b = 0; b < 4; ++b) {
      word_seed |= static_cast<uint32_t>(seed[4 * j + b]) << (8 * b);
      word_salt |= static_cast<uint32_t>(salt[4 * j + b]) << (8 * b);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), word_seed), "TEST_SEED write in TEST");
    env.check(!env.write(CEL_REG_TEST_SALT(j), word_salt), "TEST_SALT write in TEST");
  }
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);
}

// One set in set 0, the ring set up, test seeds in use and slot 0 holding
// the key that KEYGEN makes from them
struct VasBench {
  Env& env;
  const ParamSet& ps;
  Derived d;
  Bytes seed, salt;
  Key key;

  VasBench(Env& e, const std::string& set_name) : env(e), ps(cel::test_set(set_name)), d(cel::derive(ps)) {
    env.boot();
    env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
    env.ring_setup(16);

    // late write responses, and data seen only with its response, so that an early read-back reads old bytes
    env.mem.cfg.write_latency = 30;
    env.mem.cfg.b_valid_pct = 60;
    env.mem.cfg.w_ready_pct = 80;
    env.mem.cfg.commit_at_b = true;

    seed = cel::test_bytes(env.seed * 100 + 61, 64);
    salt = cel::test_bytes(env.seed * 100 + 62, 64);
    load_test_seeds(env, seed, salt);
    key = cel::keygen(ps, head(seed, 2 * d.lb));
    keygen("KEYGEN into slot 0 from the test seeds");
    std::printf("%s: sig_bytes %u\n", ps.name.c_str(), d.sig_bytes);
  }

  // KEYGEN into an empty slot 0, its public key checked against the model
  void keygen(const std::string& what) {
    Job job = plain_job(env, CEL_OP_KEYGEN, 0, 0);
    job.pk_addr = env.alloc(d.pk_bytes);
    job.pk_len = d.pk_bytes;
    Expect expect = expect_status(Status::kOk, what, d.pk_bytes);
    Env* envp = &env;
    Bytes pk = key.pk;
    uint64_t addr = job.pk_addr;
    expect.check = [envp, pk, addr, what] {
      envp->check(envp->mem.read(addr, pk.size()) == pk, what + ": public key differs from the model");
    };
    env.post(job, expect);
    ring_and_drain(env);
  }

  Bytes sign(const Bytes& msg) const { return cel::sign(ps, key, head(seed, d.lb), head(salt, 2 * d.lb), msg); }

  // room for len bytes at the given offset from an 8-byte boundary, with guard bytes around it
  uint64_t room(size_t len, unsigned offset) { return env.alloc(len + 2 * kGuard + 8, false) + kGuard + offset; }
};

// SIGN CASES

struct SignCase {
  std::string what;
  uint8_t flags = kVas;
  Bytes msg;   // the message as the SIGN reads it first
  Bytes want;  // the model's signature of msg
  uint64_t msg_addr = 0, sig_addr = 0;
  uint32_t sig_len = 0;
  Image image;
  // host change of the message once every word of it has been read once
  Bytes change;
  uint64_t changed_at = 0;
};

// the message at msg_offset from an 8-byte boundary, and the signature over it
SignCase overlap_case(VasBench& b, size_t msg_len, unsigned msg_offset, uint64_t msg_seed) {
  SignCase c;
  c.msg = cel::test_bytes(msg_seed, msg_len);
  c.sig_len = std::max<uint32_t>(b.d.sig_bytes, static_cast<uint32_t>(msg_len));
  c.msg_addr = b.room(c.sig_len, msg_offset);
  c.sig_addr = c.msg_addr;
  b.env.mem.write(c.msg_addr, c.msg);
  c.what = "SIGN over its own " + std::to_string(msg_len) + "-byte message at " + hex_addr(c.msg_addr) +
           ", sig_len " + std::to_string(c.sig_len);
  return c;
}

// the message and a signature buffer of sig_bytes + spare apart, each at its own offset
SignCase separate_case(VasBench& b, size_t msg_len, unsigned msg_offset, unsigned sig_offset, uint32_t spare,
                       uint64_t msg_seed) {
  SignCase c;
  c.msg = cel::test_bytes(msg_seed, msg_len);
  c.sig_len = b.d.sig_bytes + spare;
  c.msg_addr = b.room(msg_len, msg_offset);
  c.sig_addr = b.room(c.sig_len, sig_offset);
  b.env.mem.write(c.msg_addr, c.msg);
  c.what = "SIGN of a " + std::to_string(msg_len) + "-byte message at " + hex_addr(c.msg_addr) +
           " into a separate buffer at " + hex_addr(c.sig_addr) + ", sig_len " + std::to_string(c.sig_len);
  return c;
}

// Every ID 1 transfer of a SIGN with verify after sign: the message read
// once, word by word, before the first signature write, and after it only
// reads of the signature, each once every earlier write has its response.
void check_transfers(VasBench& b, const SignCase& c, bool ended_ok, size_t ar_from, size_t log_from, size_t beats_from,
                     const ReadBeats& beats) {
  Env& env = b.env;
  const std::string& what = c.what;
  uint64_t msg_end = c.msg_addr + c.msg.size();
  uint64_t sig_end = c.sig_addr + b.d.sig_bytes;

  uint64_t first_write = UINT64_MAX;
  std::vector<const WriteBurst*> writes;
  for (size_t j = log_from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    if (wb.id != 1) continue;
    writes.push_back(&wb);
    first_write = std::min(first_write, wb.aw_cycle);
  }
  if (first_write == UINT64_MAX) {
    env.check(!ended_ok, what + ": no signature write seen");
    return;
  }

  // message reads before the first signature write
  std::vector<unsigned> covered(c.msg.size(), 0);
  for (size_t j = ar_from; j < env.mem.ar_log.size(); ++j) {
    const ReadBurst& rb = env.mem.ar_log[j];
    if (rb.id != 1) continue;
    uint64_t lo = rb.addr, hi = rb.addr + 8ull * (rb.len + 1);
    if (rb.ar_cycle >= first_write) continue;
    if (lo < word_of(c.msg_addr) || hi > word_of(msg_end + 7)) {
      env.error(what + ": ID 1 read of " + std::to_string(rb.len + 1) + " beats at " + hex_addr(rb.addr) +
                " before the first signature write lies outside the message");
      continue;
    }
    for (uint64_t a = std::max(lo, c.msg_addr); a < std::min(hi, msg_end); ++a) ++covered[a - c.msg_addr];
  }
  for (size_t j = 0; j < covered.size(); ++j)
    if (covered[j] != 1) {
      env.error(what + ": message byte " + std::to_string(j) + " covered by " + std::to_string(covered[j]) +
                " ID 1 reads before the first signature write, where exactly one is expected");
      break;
    }

  // R beats of the message words: each word once, all before the first signature write
  std::map<uint64_t, unsigned> word_beats;
  for (size_t j = beats_from; j < beats.beats().size(); ++j) {
    const ReadBeats::Beat& beat = beats.beats()[j];
    if (!overlaps(beat.word, beat.word + 8, c.msg_addr, c.msg.size())) continue;
    if (beat.cycle >= first_write && c.msg_addr != c.sig_addr) {
      env.error(what + ": message word " + hex_addr(beat.word) + " read at cycle " + std::to_string(beat.cycle) +
                ", after the first signature write at cycle " + std::to_string(first_write));
      break;
    }
    if (beat.cycle < first_write) ++word_beats[beat.word];
  }
  size_t words = (word_of(msg_end + 7) - word_of(c.msg_addr)) / 8;
  size_t once = std::count_if(word_beats.begin(), word_beats.end(), [](const auto& w) { return w.second == 1; });
  env.check(word_beats.size() == words && once == words,
            what + ": " + std::to_string(once) + " of the message's " + std::to_string(words) +
                " words read by exactly one R beat before the first signature write");

  // after the first signature write: reads of the signature alone, each after every earlier write's response
  std::vector<uint64_t> read_back(b.d.sig_bytes, 0);
  unsigned late_reads = 0;
  for (size_t j = ar_from; j < env.mem.ar_log.size(); ++j) {
    const ReadBurst& rb = env.mem.ar_log[j];
    if (rb.id != 1 || rb.ar_cycle < first_write) continue;
    ++late_reads;
    uint64_t lo = rb.addr, hi = rb.addr + 8ull * (rb.len + 1);
    if (lo < word_of(c.sig_addr) || hi > word_of(sig_end + 7)) {
      bool message = overlaps(lo, hi, c.msg_addr, c.msg.size());
      env.error(what + ": ID 1 read of " + std::to_string(rb.len + 1) + " beats at " + hex_addr(rb.addr) + " at cycle " +
                std::to_string(rb.ar_cycle) + ", after the first signature write, covers " +
                (message ? "message bytes" : "bytes") + " outside the signature");
      continue;
    }
    for (const WriteBurst* wb : writes)
      if (wb->aw_cycle < rb.ar_cycle && (!wb->b_cycle || wb->b_cycle >= rb.ar_cycle)) {
        env.error(what + ": signature read at cycle " + std::to_string(rb.ar_cycle) + " before the response of the " +
                  "write burst at " + hex_addr(wb->addr) + " (AW at cycle " + std::to_string(wb->aw_cycle) + ")");
        break;
      }
    for (uint64_t a = std::max(lo, c.sig_addr); a < std::min(hi, sig_end); ++a) read_back[a - c.sig_addr] = rb.ar_cycle;
  }
  std::printf("%s: %u ID 1 reads after the first signature write at cycle %" PRIu64 "\n", what.c_str(), late_reads,
              first_write);

  // every signature byte but the seed halves, which wait for the verdict, is read back
  for (const cel::Field& f : cel::layout(b.ps, c.want)) {
    if (f.kind == cel::FieldKind::kSeedNode) continue;
    for (size_t j = f.offset; j < f.offset + f.length; ++j)
      if (!read_back[j]) {
        env.error(what + ": signature byte " + std::to_string(j) + " (" + cel::field_name(f.kind) +
                  ") never read back");
        return;
      }
  }
}

// No alarm and slot 0 holding its key. A raised alarm is reported and
// cleared, and a lost key is made again, so each case of a test is judged on
// its own.
void expect_quiet(VasBench& b, const std::string& what) {
  Env& env = b.env;
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  bool alarm = env.dut()->alarm_o;
  bool irq = env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_ALARM;
  if (cause || alarm || irq) {
    env.error(what + ": ALARM_CAUSE " + hex32(cause) + (alarm ? ", alarm_o high" : "") +
              (irq ? ", IRQ_STATUS.ALARM set" : "") + ", expected no alarm");
    env.write(CEL_REG_ALARM_CAUSE, cause);
    env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  }
  uint32_t valid = env.read(CEL_REG_SLOT_VALID);
  env.write(CEL_REG_SLOT_SEL, 0);
  uint32_t info = env.read(CEL_REG_SLOT_INFO);
  uint32_t policy = (info >> CEL_SLOT_INFO_POLICY_SHIFT) & CEL_SLOT_INFO_POLICY_MASK;
  uint32_t set = (info >> CEL_SLOT_INFO_SET_SHIFT) & CEL_SLOT_INFO_SET_MASK;
  if ((valid & 1u) && (info & CEL_SLOT_INFO_VALID) && policy == 3 && set == 0) return;
  env.error(what + ": slot 0 lost its key (SLOT_VALID " + hex32(valid) + ", SLOT_INFO " + hex32(info) + ")");
  if (!(valid & 1u)) b.keygen("KEYGEN into slot 0 again, so that the next case runs");
}

// Runs one SIGN alone and checks its completion, host memory around both
// buffers, its bus transfers with verify after sign, the alarm and slot 0.
void run_sign(VasBench& b, SignCase& c, ReadBeats& beats) {
  Env& env = b.env;
  c.want = b.sign(c.msg);
  env.check(cel::verify(b.ps, b.key.pk, c.msg, c.want) == Status::kOk, c.what + ": the model accepts its signature");
  if (c.sig_addr == c.msg_addr) {
    c.image.take(env, c.msg_addr - kGuard, std::max<size_t>(c.msg.size(), c.sig_len) + 2 * kGuard);
  } else {
    c.image.take(env, c.msg_addr - kGuard, c.msg.size() + 2 * kGuard);
    c.image.take(env, c.sig_addr - kGuard, c.sig_len + 2 * kGuard);
  }
  if (!c.change.empty()) c.image.put(c.msg_addr, c.change);
  c.image.put(c.sig_addr, c.want);

  // the host's change, once every message word has had its R beat
  auto changed_at = std::make_shared<uint64_t>(0);
  if (!c.change.empty()) {
    auto seen = std::make_shared<std::set<uint64_t>>();
    uint64_t msg_addr = c.msg_addr;
    size_t msg_len = c.msg.size();
    size_t words = (word_of(msg_addr + msg_len + 7) - word_of(msg_addr)) / 8;
    Bytes change = c.change;
    Env* envp = &env;
    beats.on_beat([=](uint64_t word, uint64_t cycle) {
      if (*changed_at || !overlaps(word, word + 8, msg_addr, msg_len)) return;
      seen->insert(word);
      if (seen->size() < words) return;
      envp->mem.write(msg_addr, change);
      *changed_at = cycle;
      std::printf("[%" PRIu64 "] host changes the message after its last read beat\n", cycle);
    });
  }

  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.flags = c.flags;
  job.msg_addr = c.msg_addr;
  job.msg_len = static_cast<uint32_t>(c.msg.size());
  job.sig_addr = c.sig_addr;
  job.sig_len = c.sig_len;
  Expect expect = expect_status(Status::kOk, c.what, b.d.sig_bytes);
  Env* envp = &env;
  Image image = c.image;
  std::string what = c.what;
  expect.check = [envp, image, what] { image.compare(*envp, what); };
  size_t ar_from = env.mem.ar_log.size(), log_from = env.mem.write_log.size(), beats_from = beats.beats().size();
  env.post(job, expect);
  ring_and_drain(env);
  beats.on_beat(nullptr);
  c.changed_at = *changed_at;

  if (!c.change.empty()) {
    env.check(c.changed_at != 0, c.what + ": the message was never read in full, so the host never changed it");
    for (size_t j = ar_from; j < env.mem.ar_log.size(); ++j) {
      const ReadBurst& rb = env.mem.ar_log[j];
      if (rb.id == 1 && overlaps(rb.addr, rb.addr + 8ull * (rb.len + 1), c.sig_addr, b.d.sig_bytes))
        env.check(rb.ar_cycle > c.changed_at, c.what + ": the signature was read back before the host's change");
    }
  }
  bool ended_ok = !env.completions.empty() && env.completions.back().status == static_cast<uint8_t>(Status::kOk);
  if (c.flags & kVas) check_transfers(b, c, ended_ok, ar_from, log_from, beats_from, beats);
  expect_quiet(b, c.what);
}

// a VERIFY of the last signature and a plain SIGN under slot 0, both byte-exact
void key_still_works(VasBench& b, const SignCase& last, ReadBeats& beats) {
  b.env.verify_job(0, 0, last.msg, last.want, Status::kOk, "VERIFY of the signature of the " + last.what);
  ring_and_drain(b.env);
  SignCase after = separate_case(b, 93, 3, 6, 11, b.env.seed * 100 + 69);
  after.flags = 0;
  after.what = "later SIGN under slot 0: " + after.what;
  run_sign(b, after, beats);
}

// TESTS

struct Placement {
  size_t msg_len;  // 0 for 40 bytes past sig_bytes and the offset, so the buffer runs on past the signature
  unsigned offset;
};

// A SIGN with verify after sign whose signature buffer starts on its own
// message, so the signature overwrites the message it signs.
void vas_overlap(Env& env, const std::string& set_name, const std::vector<Placement>& placements) {
  VasBench b(env, set_name);
  ReadBeats beats(env);
  SignCase last;
  uint64_t msg_seed = env.seed * 100 + 63;

  // without the check first, a reference for the cases below
  SignCase plain = overlap_case(b, b.d.sig_bytes + 21, 4, msg_seed++);
  plain.flags = 0;
  plain.what += " without verify after sign";
  run_sign(b, plain, beats);

  for (const Placement& p : placements) {
    size_t len = p.msg_len ? p.msg_len : b.d.sig_bytes + 40 + p.offset;
    SignCase c = overlap_case(b, len, p.offset, msg_seed++);
    run_sign(b, c, beats);
    last = c;
  }
  key_still_works(b, last, beats);
}

// A 600-byte message and a signature buffer apart from it
void vas_separate(Env& env, const std::string& set_name) {
  VasBench b(env, set_name);
  ReadBeats beats(env);
  SignCase c = separate_case(b, 600, 5, 2, 13, env.seed * 100 + 64);
  run_sign(b, c, beats);
  key_still_works(b, c, beats);
}

// The host rewrites the message once the SIGN has read it, before the
// signature is read back. The SIGN signs the message it read.
void vas_changed(Env& env, const std::string& set_name) {
  VasBench b(env, set_name);
  ReadBeats beats(env);
  SignCase c = separate_case(b, 411, 7, 1, 5, env.seed * 100 + 65);
  c.change = cel::test_bytes(env.seed * 100 + 66, c.msg.size());
  run_sign(b, c, beats);
  key_still_works(b, c, beats);
}

// PRESIGN, then a SIGN with verify after sign and use presign over its own message
void vas_presign_overlap(Env& env, const std::string& set_name) {
  VasBench b(env, set_name);
  ReadBeats beats(env);
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN on slot 0"));
  ring_and_drain(env);
  uint32_t parked = env.read(CEL_REG_PRESIGN);
  env.check((parked & CEL_PRESIGN_PARKED) && ((parked >> CEL_PRESIGN_SLOT_SHIFT) & CEL_PRESIGN_SLOT_MASK) == 0,
            "PRESIGN register " + hex32(parked) + ", expected a presign parked for slot 0");
  SignCase c = overlap_case(b, 457, 6, env.seed * 100 + 67);
  c.flags = kVas | CEL_FLAG_USE_PRESIGN;
  c.what += " with the parked presign";
  run_sign(b, c, beats);
  parked = env.read(CEL_REG_PRESIGN);
  env.check(!(parked & CEL_PRESIGN_PARKED), "PRESIGN register " + hex32(parked) + " after the SIGN, expected consumed");
  key_still_works(b, c, beats);
}

// odd and even lengths from 200 to 700 bytes at each offset from a word, and one past sig_bytes
const std::vector<Placement> kSweep = {{200, 0}, {333, 3}, {517, 7}, {700, 1}, {0, 5}};
const std::vector<Placement> kShort = {{401, 5}, {0, 3}};

Register r_overlap_r("top_vas_overlap_small_r_f192", [](Env& env) { vas_overlap(env, "small-r-f192", kSweep); });
Register r_overlap_gt("top_vas_overlap_small_g_t192", [](Env& env) { vas_overlap(env, "small-g-t192", kShort); });
Register r_overlap_gf("top_vas_overlap_tiny_g_f128", [](Env& env) { vas_overlap(env, "tiny-g-f128", kShort); });
Register r_separate_r("top_vas_separate_small_r_f192", [](Env& env) { vas_separate(env, "small-r-f192"); });
Register r_separate_gt("top_vas_separate_small_g_t192", [](Env& env) { vas_separate(env, "small-g-t192"); });
Register r_separate_gf("top_vas_separate_tiny_g_f128", [](Env& env) { vas_separate(env, "tiny-g-f128"); });
Register r_changed_r("top_vas_changed_small_r_f192", [](Env& env) { vas_changed(env, "small-r-f192"); });
Register r_changed_gt("top_vas_changed_small_g_t192", [](Env& env) { vas_changed(env, "small-g-t192"); });
Register r_changed_gf("top_vas_changed_tiny_g_f128", [](Env& env) { vas_changed(env, "tiny-g-f128"); });
Register r_presign("top_vas_presign_overlap_small_r_f192",
                   [](Env& env) { vas_presign_overlap(env, "small-r-f192"); });

}  // namespace
}  // namespace tb
