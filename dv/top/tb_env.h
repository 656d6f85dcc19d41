#ifndef CEL_TB_ENV_H
#define CEL_TB_ENV_H

#include <chrono>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "cel_model.h"

class Vcel_top_tb;
class VerilatedContext;

namespace tb {

using cel::Bytes;

// Thrown on a fatal check, the watchdog or a wait that runs out.
struct Fatal : std::runtime_error {
  explicit Fatal(const std::string& what) : std::runtime_error(what) {}
};

// HOST MEMORY

// What the engine offers on the address and write data channels in a cycle,
// for the ready gates below
struct BusView {
  uint64_t cycle = 0;
  bool ar_valid = false, aw_valid = false, w_valid = false;
  unsigned ar_id = 0, aw_id = 0;
  bool w_first = false;  // the offered W beat is the first of its burst
  bool w_last = false;
};
using ReadyGate = std::function<bool(const BusView&)>;

struct AxiConfig {
  unsigned read_latency = 20;  // AR handshake to first R beat
  unsigned write_latency = 6;  // last W beat to B response
  unsigned ar_ready_pct = 100;
  unsigned aw_ready_pct = 100;
  unsigned w_ready_pct = 100;
  unsigned r_valid_pct = 100;  // chance a ready beat is offered in a cycle
  unsigned b_valid_pct = 100;
  bool interleave = false;     // R beats of different IDs may interleave
  bool commit_at_b = false;    // write data becomes visible with its B response
  bool hold_cpl_aw = false;    // AWREADY low while the engine offers an ID 0 address (a completion)
  unsigned read_jitter = 0;    // up to this many cycles added to read_latency, drawn per burst
  unsigned w_upsets = 0;       // W payload changes made by injected upsets, accepted while WVALID waits
  // a ready output is high only where its percentage and its gate both allow it
  ReadyGate ar_gate, aw_gate, w_gate;
};

struct ErrorRule {
  bool read;
  uint64_t lo, hi;  // byte addresses [lo, hi)
  uint8_t resp;     // 2 SLVERR, 3 DECERR
  int remaining;    // beats left to hit, -1 without limit
};

struct ReadBurst {
  unsigned id;
  uint64_t addr;
  unsigned len;  // beats - 1
  unsigned next_beat = 0;
  uint64_t ar_cycle;
  uint64_t ready_cycle;
};

struct WriteBurst {
  unsigned id;
  uint64_t addr;
  unsigned len;
  uint64_t aw_cycle;
  uint64_t last_w_cycle = 0;
  uint64_t b_cycle = 0;
  unsigned beats = 0;
  Bytes data;  // (len + 1) * 8 bytes
  std::vector<uint8_t> strobe;
  std::vector<uint64_t> beat_cycle;  // W handshake of each beat
  uint8_t resp = 0;
  bool b_done = false;
};

struct Beat {
  bool valid = false;
  unsigned id = 0;
  uint64_t data = 0;
  uint8_t resp = 0;
  bool last = false;
};

class HostMemory {
 public:
  explicit HostMemory(std::mt19937_64& rng) : rng_(rng) {}
  AxiConfig cfg;
  std::vector<ErrorRule> errors;

  void write(uint64_t addr, const Bytes& data);
  Bytes read(uint64_t addr, size_t len) const;
  uint8_t byte(uint64_t addr) const;
  void reset();  // drops every transfer in flight, keeps the contents

  // handshake logs
  std::vector<ReadBurst> ar_log;
  std::vector<WriteBurst> write_log;  // completed bursts in order of last W beat
  std::vector<std::string> violations;
  std::function<void(const WriteBurst&)> on_write_done;
  std::function<void(const WriteBurst&)> on_aw;
  std::function<void(const ReadBurst&)> on_ar;

  unsigned reads_outstanding() const { return static_cast<unsigned>(reads_.size()); }
  unsigned reads_outstanding(unsigned id) const;
  unsigned writes_unanswered(unsigned id) const;
  size_t max_reads_outstanding = 0;
  // bytes a later write burst carries in place of the engine's data at these
  // addresses, where its strobes are set; tests use it to check the secret scan
  void plant(uint64_t addr, const Bytes& data);
  size_t plants_pending() const { return plants_.size(); }
  // a spurious R beat on the next free cycle, to test the unexpected-ID rule
  void inject_stray_beat(unsigned id) { stray_id_ = static_cast<int>(id); }
  // a spurious B response on the next free cycle
  void inject_stray_b(unsigned id) { stray_b_id_ = static_cast<int>(id); }
  bool b_offered() const { return b_.valid; }
  bool r_offered() const { return r_.valid; }  // an R beat waits for RREADY

  // A subordinate that stops answering. With mid_burst the R channel goes on
  // until a burst has given a beat and has more to give, then offers nothing
  // more; the W channel likewise stops inside a burst. Stray beats injected
  // above still go out, and AR and AW keep their ready rules.
  void stop_reads(bool mid_burst = true);
  void stop_b();
  void stop_w(bool mid_burst = true);
  // answers again, late responses first; reset() also clears every stop
  void resume();
  bool reads_stopped() const { return r_stop_ == Stop::kStopped; }
  bool w_stopped() const { return w_stop_ == Stop::kStopped; }
  bool b_stopped() const { return b_stop_; }
  unsigned r_beats() const { return r_beats_; }  // R beats taken since the model was built
  unsigned b_responses() const { return b_responses_; }  // B responses taken, strays left out
  // the R beat of this byte address carries RLAST and ends its burst early,
  // once; the beats the burst still owed are never sent
  void cut_read_at(uint64_t addr) { cut_at_.insert(addr & ~7ull); }
  size_t cuts_pending() const { return cut_at_.size(); }

  void drive(Vcel_top_tb* dut, uint64_t cycle, bool in_reset);
  void sample(Vcel_top_tb* dut, uint64_t cycle, bool in_reset);

 private:
  std::mt19937_64& rng_;
  std::map<uint64_t, uint8_t> mem_;
  std::map<uint64_t, uint8_t> plants_;
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> aws_;     // AW accepted, waiting for data
  std::deque<WriteBurst> bq_;      // waiting for the B handshake
  Beat r_, b_;
  int r_burst_ = -1;
  int stray_id_ = -1;
  int stray_b_id_ = -1;
  bool b_stray_ = false;
  unsigned w_beats_ = 0;  // W beats taken of the burst in progress
  bool arready_ = false, awready_ = false, wready_ = false;
  // payload held while valid is stalled
  bool ar_stall_ = false, aw_stall_ = false, w_stall_ = false;
  uint64_t ar_hold_[4] = {}, aw_hold_[4] = {}, w_hold_[3] = {};
  struct WBeat {
    uint64_t data;
    uint8_t strb;
    bool last;
    uint64_t cycle;
  };
  std::deque<WBeat> wdata_;
  enum class Stop { kNone, kPending, kStopped };
  Stop r_stop_ = Stop::kNone, w_stop_ = Stop::kNone;
  bool b_stop_ = false;
  bool r_cut_ = false;  // the offered R beat ends its burst early
  std::set<uint64_t> cut_at_;
  unsigned r_beats_ = 0, b_responses_ = 0;

  bool pct(unsigned p) { return p >= 100 || rng_() % 100 < p; }
  uint8_t error_for(bool read, uint64_t addr);
  void check_burst(const char* ch, unsigned id, uint64_t addr, unsigned len, unsigned size, unsigned burst);
  void match_writes(uint64_t cycle);
};

// ENTROPY SOURCE

class Trng {
 public:
  explicit Trng(std::mt19937_64& rng) : rng_(rng) {}
  unsigned valid_pct = 60;
  // A source that stops: after this many more words are offered, valid stays
  // low (a word already offered is still held until taken). -1 never stops.
  long words_left = -1;
  void stop_after(long words) { words_left = words; }
  void stop() { words_left = 0; }
  void resume() { words_left = -1; }
  bool offering() const { return valid_; }
  std::vector<uint32_t> consumed;
  size_t first_since_reset = 0;  // index of the first word accepted after the last reset
  void drive(Vcel_top_tb* dut, bool in_reset);
  void sample(Vcel_top_tb* dut, bool in_reset);
  // bytes the engine took, low byte of each word first, from word `from`
  Bytes bytes_from(size_t from, size_t len) const;

 private:
  std::mt19937_64& rng_;
  bool valid_ = false;
  uint32_t word_ = 0;
};

// JOBS AND COMPLETIONS

struct Job {
  uint8_t op = 0, flags = 0, set = 0, slot = 0;
  uint32_t tag = 0;
  uint64_t msg_addr = 0;
  uint32_t msg_len = 0;
  uint32_t sig_len = 0;
  uint64_t sig_addr = 0;
  uint64_t pk_addr = 0;
  uint32_t pk_len = 0;
  Bytes encode() const;
};

struct Expect {
  unsigned index = 0;  // free-running ring index
  uint32_t tag = 0;
  std::vector<cel::Status> status;  // accepted outcomes
  uint32_t out_bytes = 0;
  bool tag_zero = false;  // descriptor read failed
  bool out_bytes_free = false;  // the test checks the output byte count itself
  unsigned rewrites = 0;  // writes of the record before its last one, logged here and checked by the test
  std::string what;
  std::function<void()> check;  // output bytes, run after the completion
};

struct Completion {
  uint64_t aw_cycle;
  unsigned entry;
  uint32_t tag;
  uint8_t status;
  uint8_t index_byte;
  uint32_t out_bytes;
  uint8_t status_not;  // byte 0x06
  bool reserved_zero;  // bytes 0x07 and 0x0C to 0x0F
};

// With this on, byte 0x06 of every record must be the status complement;
// with it off, zero (release 1.0) is accepted too. +record_complement=0|1
// overrides it for one run.
constexpr bool kRecordComplementDefault = true;
bool record_complement_ok(uint8_t status, uint8_t status_not, bool strict);

// SECRET SCAN

struct SecretHit {
  std::string label;
  uint64_t addr;   // first byte of the match
  uint64_t cycle;  // AW handshake of the burst that completed it
};

// Looks for known secrets in every byte written on the AXI write channel: a
// whole seed or seed-tree node, or any 8-byte run of a packed error vector
// (the whole vector when it is shorter). Matches may span bursts.
class SecretScan {
 public:
  void add(cel::SecretKind kind, const std::string& label, const Bytes& bytes, size_t bursts_seen);
  void burst(const WriteBurst& wb);
  // scans the write log again for secrets added after some of it was scanned
  void replay(const std::vector<WriteBurst>& log);
  // matches of secrets that are still secret: a seed-tree node stops being one
  // once a signature the test made reveals it
  std::vector<SecretHit> take_hits();
  size_t secrets() const { return entries_.size(); }
  // a secret with exactly these bytes is known and still secret
  bool holds(const Bytes& bytes) const {
    if (revealed_.count(bytes)) return false;
    for (const Entry& e : entries_)
      if (e.bytes == bytes) return true;
    return false;
  }

 private:
  struct Entry {
    cel::SecretKind kind;
    std::string label;
    Bytes bytes;
    size_t added_after;  // write bursts scanned before it was known
  };
  struct Found {
    size_t entry;
    uint64_t addr;
    uint64_t cycle;
  };
  std::vector<Entry> entries_;
  std::map<unsigned, std::unordered_map<uint64_t, std::vector<std::pair<size_t, unsigned>>>> index_;  // by run length
  std::set<Bytes> revealed_;
  std::map<uint64_t, uint8_t> written_;
  std::vector<Found> found_;
  std::set<std::pair<size_t, uint64_t>> seen_;

  void scan(const WriteBurst& wb, std::map<uint64_t, uint8_t>& written, bool replay, size_t burst_index);
};

// ENVIRONMENT

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  std::string test;
  uint64_t seed;
  std::mt19937_64 rng;
  HostMemory mem;
  Trng trng;
  uint64_t cycle = 0;
  uint64_t cycle_limit = 2000000;
  // +max_cycles=N and +stop_on_error, given to mutant runs: a cycle watchdog
  // that no test raises, and an end at the first clock edge after an error
  uint64_t cycle_cap = UINT64_MAX;
  bool stop_on_error = false;
  double wall_limit = 110.0;  // seconds, keeps every test inside the suite's two minutes
  void restart_wall_clock() { start_ = std::chrono::steady_clock::now(); }  // a forked run counts its own time
  unsigned errors = 0;
  uint8_t lc_state = 0xA5;

  // clock and reset
  void tick();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& cond, uint64_t timeout, const std::string& what);
  void reset(unsigned cycles = 5, bool with_memory = true);  // engine, and the memory model with it
  bool in_reset() const { return in_reset_; }
  uint64_t reset_release_cycle() const { return release_cycle_; }
  std::vector<std::function<void()>> hooks;  // run every cycle after sampling

  // APB
  uint32_t read(uint32_t addr, bool* slverr = nullptr);
  bool write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);

  // firmware
  void boot();  // reset, wait for STATUS.READY
  cel::LoadResult load_set(unsigned index, const cel::ParamSet& ps, bool check_sizes = true);
  void ring_setup(unsigned size, uint64_t ring_base = 0x1234560000ull, uint64_t cpl_base = 0x1234570000ull);
  unsigned post(const Job& job, Expect expect);  // writes the descriptor, returns its index
  unsigned adopt(const Job& job, Expect expect);  // a job whose descriptor and doorbell are already in place
  void doorbell();
  void consume(unsigned count);  // firmware frees completion entries
  void forget_pending(const std::string& why);  // jobs a ring stop or reset drops
  void stage_set(const cel::ParamSet& ps);
  cel::LoadResult finish_load(unsigned index, const cel::ParamSet* ps);
  void ring_config(unsigned size, uint64_t ring_base, uint64_t cpl_base, bool clear_prod);
  unsigned pending() const { return static_cast<unsigned>(expects_.size()); }
  unsigned cpl_prod();           // CPL_PROD register
  void drain(uint64_t timeout = 1500000);  // waits for every posted job and consumes it
  void wait_completions(unsigned count, uint64_t timeout);
  uint64_t alloc(size_t len, bool unaligned = true);
  uint64_t place(const Bytes& data, bool unaligned = true);

  // job helpers
  unsigned import_pk(unsigned set, unsigned slot, const Bytes& pk, cel::Status expect, const std::string& what);
  unsigned verify_job(unsigned set, unsigned slot, const Bytes& msg, const Bytes& sig, cel::Status expect,
                      const std::string& what, uint32_t sig_len_override = UINT32_MAX);

  // results
  void error(const std::string& what);
  void check(bool ok, const std::string& what) {
    if (!ok) error(what);
  }
  int finish();
  void diagnose();  // bus and register state after a time-out

  // secrets the model reported; finish() fails on every one seen on the write channel
  SecretScan secrets;
  std::vector<SecretHit> secret_hits();  // takes the matches so far, so a self-test can expect them
  void listen_for_secrets(bool on);

  std::vector<Completion> completions;
  bool record_complement = kRecordComplementDefault;
  // checks byte 0x06 of a record against its status, by the rule above
  void check_record_complement(const Completion& c, const std::string& who);
  std::vector<uint64_t> busy_rise;   // cycles where the SHAKE busy probe rose
  std::vector<uint64_t> busy1_rise;  // the same for core 1, empty with one path
  // the first busy rise of either core after `cycle`, or UINT64_MAX
  uint64_t first_busy_rise(uint64_t after) const;
  unsigned paths() const;  // CROSS-ID paths of the build
  bool hold_path0 = false;  // the tree's ready towards core 0's squeeze stream forced low
  bool hold_tree0 = false;  // the tree's sponge commands to core 0 held in the last pair of an odd t
  unsigned posted() const { return prod_; }
  unsigned consumed_count() const { return cons_; }
  uint64_t ring_base() const { return ring_base_; }
  uint64_t cpl_base() const { return cpl_base_; }
  unsigned ring_size() const { return ring_size_; }
  Vcel_top_tb* dut() { return dut_; }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::chrono::steady_clock::time_point start_ = std::chrono::steady_clock::now();
  Vcel_top_tb* dut_ = nullptr;
  bool in_reset_ = false;
  bool stopped_ = false;
  uint64_t release_cycle_ = 0;
  bool busy_last_ = false, busy1_last_ = false;
  uint64_t ring_base_ = 0, cpl_base_ = 0;
  unsigned ring_size_ = 0;
  unsigned prod_ = 0, cons_ = 0;  // free-running job and consumed counts
  uint64_t heap_ = 0x0A00000000ull;
  std::deque<Expect> expects_;
  bool apb_ready_ = false, apb_slverr_ = false;
  uint32_t apb_rdata_ = 0;

  uint32_t apb(bool write, uint32_t addr, uint32_t data, uint8_t strb, bool* slverr);

  void drive_idle_inputs();
  void check_reset_outputs();
  void on_write(const WriteBurst& wb);
};

// TEST REGISTRY

using TestFn = std::function<void(Env&)>;
std::map<std::string, TestFn>& registry();
struct Register {
  Register(const std::string& name, TestFn fn) { registry()[name] = std::move(fn); }
};

std::string hex32(uint32_t v);

}  // namespace tb

#endif
