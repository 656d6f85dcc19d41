#include <cinttypes>
#include <cstdio>
#include <string>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

constexpr uint32_t kBusBound = CEL_BOUND_FLOOR;
constexpr uint64_t kReadyAgain = 200;  // cycles from the first stalled cycle to the ready rising again
constexpr uint64_t kStatusLag = 8;     // cycles a STATUS bit may trail what the ports show
constexpr uint64_t kIdleWait = 40000;  // the held program stopping and clearing its working memory
constexpr uint64_t kQuiet = 2000;      // cycles a stopped ring is watched after a doorbell
constexpr unsigned kMaxReads = 8;
constexpr unsigned kIds = 16;

// SETUP

struct Bench {
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  Derived d = cel::derive(ps);
  Bytes seed, salt;  // test seed registers
  Key key;

  explicit Bench(uint64_t base) {
    seed = cel::test_bytes(base, 4 * CEL_TEST_WORDS);
    salt = cel::test_bytes(base + 1, 4 * CEL_TEST_WORDS);
    key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
  }
  Bytes sign(const Bytes& msg) const {
    return cel::sign(ps, key, Bytes(seed.begin(), seed.begin() + d.lb), Bytes(salt.begin(), salt.begin() + 2 * d.lb),
                     msg);
  }
};

// boots, loads the set, sets up the ring and BUS_BOUND, and makes the key in
// slot 0 from the test seeds
void bring_up(Env& env, const Bench& b) {
  env.boot();
  env.check(env.load_set(0, b.ps) == cel::LoadResult::kOk, "load of " + b.ps.name);
  env.ring_setup(16);
  env.check(!env.write(CEL_REG_BUS_BOUND, kBusBound), "BUS_BOUND write answered with PSLVERR");
  env.check(env.read(CEL_REG_BUS_BOUND) == kBusBound, "BUS_BOUND reads " + hex32(env.read(CEL_REG_BUS_BOUND)));
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t ws = 0, wt = 0;
    for (unsigned k = 0; k < 4; ++k) {
      ws |= static_cast<uint32_t>(b.seed[4 * j + k]) << (8 * k);
      wt |= static_cast<uint32_t>(b.salt[4 * j + k]) << (8 * k);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), ws), "TEST_SEED write in TEST");
    env.check(!env.write(CEL_REG_TEST_SALT(j), wt), "TEST_SALT write in TEST");
  }
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);

  Job job = plain_job(env, CEL_OP_KEYGEN, 0, 0);
  job.pk_addr = env.alloc(b.d.pk_bytes);
  job.pk_len = b.d.pk_bytes;
  Expect e = expect_status(Status::kOk, "KEYGEN from the test seeds", b.d.pk_bytes);
  uint64_t addr = job.pk_addr;
  Bytes pk = b.key.pk;
  e.check = [&env, addr, pk] {
    env.check(env.mem.read(addr, pk.size()) == pk, "KEYGEN: public key differs from the model");
  };
  env.post(job, e);
  ring_and_drain(env);
}

unsigned post_sign(Env& env, const Bench& b, const Bytes& msg, const std::string& what, uint64_t* sig_addr = nullptr) {
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_len = b.d.sig_bytes;
  job.sig_addr = env.alloc(job.sig_len);
  if (sig_addr) *sig_addr = job.sig_addr;
  Expect e = expect_status(Status::kOk, what, b.d.sig_bytes);
  uint64_t addr = job.sig_addr;
  Bytes sig = b.sign(msg);
  e.check = [&env, addr, sig, what] {
    env.check(env.mem.read(addr, sig.size()) == sig, what + ": signature differs from the model");
  };
  return env.post(job, e);
}

unsigned post_verify(Env& env, const Bench& b, const Bytes& msg, const Bytes& sig, const std::string& what) {
  return env.verify_job(0, 0, msg, sig, cel::verify(b.ps, b.key.pk, msg, sig), what);
}

void check_no_alarm(Env& env, const std::string& what) {
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(alarm == 0, what + ": ALARM_CAUSE " + hex32(alarm));
  env.check(!(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR), what + ": IRQ_STATUS.RING_ERROR");
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED), what + ": STATUS.RING_STOPPED");
}

// BUS AT THE PORTS

struct Request {
  unsigned id = 0;
  uint64_t addr = 0;
  unsigned len = 0;
  bool operator==(const Request& o) const { return id == o.id && addr == o.addr && len == o.len; }
};

std::string request_text(const Request& r) {
  return "ID " + std::to_string(r.id) + " at " + hex_addr(r.addr) + ", " + std::to_string(r.len + 1) + " beats";
}

// Follows the wait counts of the Bus stall rules and the bursts owed at the
// ports in every cycle, and from the first stalled cycle by those counts
// checks the rules that hold once the bus is stalled.
class BusWatch {
 public:
  BusWatch(Env& env, const std::string& what) : env_(env), what_(what) {
    ar_.restart = aw_.restart = w_.restart = env.cycle;
    for (unsigned id = 0; id < kIds; ++id) r_[id].restart = b_[id].restart = env.cycle;
  }

  uint64_t stall = 0;       // first stalled cycle, 0 before
  std::string stall_by;     // the count that reached BUS_BOUND first
  uint64_t restart = 0;     // its last restart
  uint64_t alarm_rise = 0;  // first cycle with alarm_o high
  unsigned max_reads = 0;
  uint64_t w_beats = 0, aw_beats = 0;  // W handshakes, and beats of the AW bursts taken
  bool held_ar = false, held_aw = false;  // offered when the stall began and not yet taken
  Request ar_offered, aw_offered;
  uint64_t held_ar_taken = 0, held_aw_taken = 0;
  unsigned new_requests = 0;  // AR or AW requests first offered once stalled

  unsigned reads_owed() const { return sum(r_owed_); }
  unsigned writes_owed() const { return sum(b_owed_); }

  // ABANDONED as the ports show it from the first stalled cycle on: true when
  // its value at `to` has held since `from`
  bool abandoned_held(uint64_t from, uint64_t to, bool* value) const {
    if (!stall || from < stall) return false;
    for (auto change = abandoned_.rbegin(); change != abandoned_.rend(); ++change) {
      if (change->first > to) continue;
      if (change->first > from) return false;
      *value = change->second;
      return true;
    }
    return false;
  }

  void sample() {
    Vcel_top_tb* dut = env_.dut();
    now_ = env_.cycle;
    bool ar = dut->m_axi_arvalid_o && dut->m_axi_arready_i;
    bool aw = dut->m_axi_awvalid_o && dut->m_axi_awready_i;
    bool w = dut->m_axi_wvalid_o && dut->m_axi_wready_i;
    bool r = dut->m_axi_rvalid_i && dut->m_axi_rready_o;
    bool b = dut->m_axi_bvalid_i && dut->m_axi_bready_o;
    Request ar_now{dut->m_axi_arid_o, dut->m_axi_araddr_o, dut->m_axi_arlen_o};
    Request aw_now{dut->m_axi_awid_o, dut->m_axi_awaddr_o, dut->m_axi_awlen_o};
    if (dut->alarm_o && !alarm_rise) alarm_rise = now_;

    // WAIT COUNTS
    count(ar_, dut->m_axi_arvalid_o && !ar, "AR");
    count(aw_, dut->m_axi_awvalid_o && !aw, "AW");
    count(w_, dut->m_axi_wvalid_o && !w, "W");
    for (unsigned id = 0; id < kIds; ++id) {
      bool r_arrives = r && dut->m_axi_rid_i == id;
      count(r_[id], r_owed_[id] && dut->m_axi_rready_o && !r_arrives, "R of ID " + std::to_string(id));
      count(b_[id], b_owed_[id] && !(b && dut->m_axi_bid_i == id), "B of ID " + std::to_string(id));
    }

    // OWED BURSTS
    if (r && dut->m_axi_rlast_i && r_owed_[dut->m_axi_rid_i]) --r_owed_[dut->m_axi_rid_i];
    if (b && b_owed_[dut->m_axi_bid_i]) --b_owed_[dut->m_axi_bid_i];
    if (ar) ++r_owed_[ar_now.id];
    if (aw) {
      ++b_owed_[aw_now.id];
      aw_beats += aw_now.len + 1;
    }
    w_beats += w;
    max_reads = std::max(max_reads, reads_owed());
    if (reads_owed() > kMaxReads && !reads_reported_) {
      reads_reported_ = true;
      env_.error(what_ + ": " + std::to_string(reads_owed()) + " read bursts outstanding at the ports in cycle " +
                 std::to_string(now_) + ", at most " + std::to_string(kMaxReads) + " allowed");
    }

    // ONCE STALLED
    if (stall && now_ == stall) {
      held_ar = ar_waited_;
      held_aw = aw_waited_;
      ar_offered = ar_last_;
      aw_offered = aw_last_;
    }
    if (stall && now_ >= stall) {
      after_stall(dut->m_axi_arvalid_o, ar, ar_now, "AR", held_ar, ar_offered, held_ar_taken, new_ar_);
      after_stall(dut->m_axi_awvalid_o, aw, aw_now, "AW", held_aw, aw_offered, held_aw_taken, new_aw_);
      if ((!dut->m_axi_rready_o || !dut->m_axi_bready_o) && !ready_reported_) {
        ready_reported_ = true;
        env_.error(what_ + ": " + (dut->m_axi_rready_o ? "BREADY" : "RREADY") + " low in cycle " +
                   std::to_string(now_) + " once stalled");
      }
      bool abandoned = reads_owed() || writes_owed() || dut->m_axi_arvalid_o || dut->m_axi_awvalid_o;
      if (abandoned_.empty() || abandoned_.back().second != abandoned) abandoned_.push_back({now_, abandoned});
    }
    ar_waited_ = dut->m_axi_arvalid_o && !ar;
    aw_waited_ = dut->m_axi_awvalid_o && !aw;
    ar_last_ = ar_now;
    aw_last_ = aw_now;
  }

 private:
  struct Count {
    uint64_t restart = 0;
  };
  Env& env_;
  std::string what_;
  uint64_t now_ = 0;
  Count ar_, aw_, w_, r_[kIds], b_[kIds];
  unsigned r_owed_[kIds] = {}, b_owed_[kIds] = {};
  bool ar_waited_ = false, aw_waited_ = false;
  Request ar_last_, aw_last_;
  bool new_ar_ = false, new_aw_ = false;  // a new request is on the channel
  bool reads_reported_ = false, ready_reported_ = false;
  std::vector<std::pair<uint64_t, bool>> abandoned_;

  static unsigned sum(const unsigned (&owed)[kIds]) {
    unsigned n = 0;
    for (unsigned v : owed) n += v;
    return n;
  }

  // A count restarts in every cycle in which it does not count. Counting from
  // cycle t + 1 through t + BUS_BOUND + 1 stalls the bus from the next cycle.
  void count(Count& c, bool waits, const std::string& name) {
    if (!waits) {
      c.restart = now_;
      return;
    }
    if (!stall && now_ - c.restart == kBusBound + 1) {
      stall = now_ + 1;
      stall_by = name;
      restart = c.restart;
    }
  }

  void after_stall(bool valid, bool handshake, const Request& now, const char* channel, bool& held,
                   const Request& offered, uint64_t& taken, bool& reported) {
    if (!valid) {
      reported = false;
      return;
    }
    if (held && now == offered) {
      if (handshake) {
        held = false;
        taken = now_;
      }
      return;
    }
    if (!reported) {
      reported = true;
      ++new_requests;
      env_.error(what_ + ": a new " + channel + " request (" + request_text(now) + ") offered in cycle " +
                 std::to_string(now_) + ", " + std::to_string(now_ - stall) + " cycles into the stall");
    }
    if (handshake) {
      reported = false;
      env_.error(what_ + ": that " + channel + " request taken in cycle " + std::to_string(now_));
    }
  }
};

// STATUS AFTER A STALL

// STATUS read over and over. ABANDONED is compared with the ports wherever
// they have shown one value for kStatusLag cycles up to the read, IDLE once
// set stays set, as no job is taken, and RING_STOPPED stays set.
class StatusWatch {
 public:
  StatusWatch(Env& env, const BusWatch& bus, const std::string& what) : env_(env), bus_(bus), what_(what) {}
  unsigned abandoned_set = 0, abandoned_clear = 0;  // reads compared with the ports
  uint64_t idle_from = 0;                          // first read with IDLE set
  uint32_t last = 0;

  uint32_t read() {
    uint32_t s = env_.read(CEL_REG_STATUS);
    uint64_t at = env_.cycle;
    last = s;
    bool want = false;
    if (bus_.abandoned_held(at - kStatusLag, at, &want)) {
      bool got = (s & CEL_STATUS_ABANDONED) != 0;
      ++(want ? abandoned_set : abandoned_clear);
      if (got != want && !abandoned_reported_) {
        abandoned_reported_ = true;
        env_.error(what_ + ": STATUS.ABANDONED reads " + std::to_string(got) + " in cycle " + std::to_string(at) +
                   ", where the ports have shown " +
                   (want ? "a burst owed or a request offered" : "nothing owed and nothing offered") + " for " +
                   std::to_string(kStatusLag) + " cycles");
      }
    }
    if (!(s & CEL_STATUS_RING_STOPPED) && !stopped_reported_) {
      stopped_reported_ = true;
      env_.error(what_ + ": STATUS " + hex32(s) + " without RING_STOPPED in cycle " + std::to_string(at));
    }
    if (s & CEL_STATUS_IDLE) {
      if (!idle_from) idle_from = at;
    } else if (idle_from && !idle_reported_) {
      idle_reported_ = true;
      env_.error(what_ + ": STATUS.IDLE fell in cycle " + std::to_string(at) + ", set since " +
                 std::to_string(idle_from));
    }
    return s;
  }

  void read_until(uint64_t cycle) {
    while (env_.cycle < cycle) read();
  }

 private:
  Env& env_;
  const BusWatch& bus_;
  std::string what_;
  bool abandoned_reported_ = false, stopped_reported_ = false, idle_reported_ = false;
};

// THE STALL

enum class Side { kRead, kWrite };

// Holds ARREADY low after the first ID 1 AR handshake of a VERIFY, or
// AWREADY low from before a SIGN's first data write, until kReadyAgain cycles
// into the stall. The Bus stall rules are checked at the ports and in the
// registers until the engine and its subordinate are reset together, and the
// job then runs again.
void held_request_stall(Env& env, Side side) {
  Restore restore(env);
  bool read = side == Side::kRead;
  Bench b(env.seed * 1000 + (read ? 810 : 820));
  env.record_complement = true;
  bring_up(env, b);
  std::string what = read ? "VERIFY with ARREADY low after its first data read"
                          : "SIGN with AWREADY low from before its first data write";
  Bytes msg = cel::test_bytes(env.seed * 1000 + (read ? 811 : 821), read ? 3000 : 90);
  Bytes sig = b.sign(msg);
  auto post_job = [&](const std::string& label, uint64_t* sig_addr) {
    return read ? post_verify(env, b, msg, sig, label) : post_sign(env, b, msg, label, sig_addr);
  };

  bool hold = false;
  uint64_t ready_again = UINT64_MAX;
  uint64_t first_read = 0;
  ReadyGate gate = [&](const BusView& v) { return !hold || v.cycle >= ready_again; };
  if (read) {
    env.mem.cfg.ar_gate = gate;
    auto base_on_ar = env.mem.on_ar;
    env.mem.on_ar = [&, base_on_ar](const ReadBurst& rb) {
      if (base_on_ar) base_on_ar(rb);
      if (rb.id == 1 && !first_read) {
        first_read = rb.ar_cycle;
        hold = true;
      }
    };
  } else {
    env.mem.cfg.aw_gate = gate;
    hold = true;
  }

  size_t hooks = env.hooks.size();
  BusWatch bus(env, what);
  env.hooks.push_back([&] { bus.sample(); });
  size_t completions = env.completions.size();
  size_t writes = env.mem.write_log.size();
  uint32_t cpl_prod = env.cpl_prod();
  uint32_t ring_cons = env.read(CEL_REG_RING_CONS);
  uint64_t sig_addr = 0;
  post_job(what, &sig_addr);
  env.doorbell();

  // the stall, on the cycle the counts give
  env.wait_until([&] { return bus.stall != 0 || bus.alarm_rise != 0; }, 1500000, what + ": the stall");
  env.check(bus.stall != 0, what + ": alarm_o rose in cycle " + std::to_string(bus.alarm_rise) +
                                ", before any wait count reached BUS_BOUND");
  if (!bus.stall) return;
  ready_again = bus.stall + kReadyAgain;
  env.wait_until([&] { return bus.alarm_rise != 0 || env.cycle > bus.stall + kStatusLag; }, kStatusLag + 2,
                 what + ": alarm_o");
  std::printf("%s: %s count restarted last in cycle %" PRIu64 ", stalled from cycle %" PRIu64
              ", alarm_o rose in cycle %" PRIu64 "\n",
              what.c_str(), bus.stall_by.c_str(), bus.restart, bus.stall, bus.alarm_rise);
  env.check(bus.stall_by == (read ? "AR" : "AW"), what + ": the " + bus.stall_by + " count reached BUS_BOUND first");
  env.check(bus.alarm_rise == bus.stall + 1, what + ": alarm_o rose in cycle " + std::to_string(bus.alarm_rise) +
                                                 ", expected t + BUS_BOUND + 3 = " + std::to_string(bus.stall + 1));
  env.check(read ? bus.held_ar : bus.held_aw, what + ": no request offered when the stall began");
  if (read ? bus.held_ar : bus.held_aw)
    std::printf("%s: %s offered at the stall: %s\n", what.c_str(), read ? "AR" : "AW",
                request_text(read ? bus.ar_offered : bus.aw_offered).c_str());

  // registers once stalled
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(alarm == CEL_ALARM_BUS_STALL, what + ": ALARM_CAUSE " + hex32(alarm) + ", expected BUS_STALL alone");
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR, what + ": IRQ_STATUS.RING_ERROR not set");
  StatusWatch status(env, bus, what);
  status.read_until(ready_again);

  // the ready rises: the offered request is taken and its late beats or
  // response are taken and dropped, and nothing new goes out
  try {
    env.wait_until(
        [&] {
          status.read();
          return env.mem.reads_outstanding() == 0 && env.mem.writes_unanswered(0) == 0 &&
                 env.mem.writes_unanswered(1) == 0 && !env.dut()->m_axi_arvalid_o && !env.dut()->m_axi_awvalid_o &&
                 env.cycle > ready_again + 4;
        },
        5000, what + ": the subordinate answering every burst once the ready rose");
  } catch (const Fatal& f) {
    env.error(f.what() + (", " + std::to_string(env.mem.reads_outstanding()) + " reads and " +
                          std::to_string(env.mem.writes_unanswered(1)) + " data writes owed"));
  }
  status.read_until(env.cycle + 300);
  env.check(read ? bus.held_ar_taken == ready_again : bus.held_aw_taken == ready_again,
            what + ": the offered request taken in cycle " +
                std::to_string(read ? bus.held_ar_taken : bus.held_aw_taken) + ", the ready rose in cycle " +
                std::to_string(ready_again));
  env.check(bus.w_beats == bus.aw_beats, what + ": W carried " + std::to_string(bus.w_beats) +
                                             " beats for AW bursts of " + std::to_string(bus.aw_beats) + " beats");
  std::printf("%s: %" PRIu64 " W beats, %" PRIu64 " beats of AW bursts, %u read bursts at most\n", what.c_str(),
              bus.w_beats, bus.aw_beats, bus.max_reads);

  // the held job is dropped and IDLE comes once it is no longer held
  env.wait_until([&] { return (status.read() & CEL_STATUS_IDLE) != 0; }, kIdleWait, what + ": STATUS.IDLE");
  status.read_until(env.cycle + 200);
  std::printf("%s: STATUS.IDLE from cycle %" PRIu64 ", ABANDONED compared %u times set and %u times clear\n",
              what.c_str(), status.idle_from, status.abandoned_set, status.abandoned_clear);
  env.check(status.abandoned_set > 0 && status.abandoned_clear > 0,
            what + ": STATUS.ABANDONED was not compared both set and clear");
  env.check(!(status.last & CEL_STATUS_ABANDONED), what + ": STATUS " + hex32(status.last) +
                                                         " with ABANDONED once nothing is owed or offered");
  env.check(env.completions.size() == completions, what + ": a completion record written for the held job");
  env.check(env.cpl_prod() == cpl_prod, what + ": CPL_PROD moved");
  if (!read) {
    for (size_t j = writes; j < env.mem.write_log.size(); ++j) {
      const WriteBurst& wb = env.mem.write_log[j];
      for (size_t k = 0; k < wb.data.size(); ++k) {
        uint64_t addr = wb.addr + k;
        if (!wb.strobe[k]) continue;
        bool inside = addr >= sig_addr && addr < sig_addr + sig.size();
        if (!inside || wb.data[k] != sig[addr - sig_addr]) {
          env.error(what + ": byte written at " + hex_addr(addr) + " is not the model's signature byte there");
          break;
        }
      }
    }
  }

  // no further job is taken, and RING_RESET does not restart the ring
  Bytes other = cel::test_bytes(env.seed * 1000 + 830, 40);
  post_verify(env, b, other, b.sign(other), what + ": a job rung after the stall");
  env.doorbell();
  status.read_until(env.cycle + kQuiet);
  uint32_t flags = env.read(CEL_REG_CTRL) & CEL_CTRL_TEST_SEEDS;
  env.write(CEL_REG_CTRL, flags);
  env.write(CEL_REG_CTRL, flags | CEL_CTRL_RING_RESET);
  env.write(CEL_REG_CTRL, flags | CEL_CTRL_RING_EN);
  env.doorbell();
  status.read_until(env.cycle + kQuiet);
  env.check(env.completions.size() == completions, what + ": a completion after the stall");
  uint32_t cons = env.read(CEL_REG_RING_CONS);
  std::printf("%s: RING_CONS %u before the job, %u after RING_RESET\n", what.c_str(), ring_cons, cons);
  std::printf("%s: %u new requests on AR or AW once stalled\n", what.c_str(), bus.new_requests);
  env.forget_pending("the bus stalled");

  // quiesce reports idle with nothing abandoned
  env.write(CEL_REG_CTRL, flags | CEL_CTRL_QUIESCE);
  uint32_t last = status.read();
  env.check((last & CEL_STATUS_IDLE) && !(last & CEL_STATUS_ABANDONED),
            what + ": STATUS " + hex32(last) + " under quiesce, expected IDLE without ABANDONED");
  env.check(env.read(CEL_REG_ALARM_CAUSE) == CEL_ALARM_BUS_STALL,
            what + ": ALARM_CAUSE " + hex32(env.read(CEL_REG_ALARM_CAUSE)) + " before the reset");

  // reset with the subordinate, then the same job byte for byte
  env.hooks.resize(hooks);
  env.mem.cfg.ar_gate = nullptr;
  env.mem.cfg.aw_gate = nullptr;
  hold = false;
  bring_up(env, b);
  check_no_alarm(env, what + ": after the joint reset");
  post_job(what + ": the job after the joint reset", nullptr);
  ring_and_drain(env);
  check_no_alarm(env, what + ": the job after the joint reset");
}

Register r_held_ar("top_stall_held_ar", [](Env& env) { held_request_stall(env, Side::kRead); });
Register r_held_aw("top_stall_held_aw", [](Env& env) { held_request_stall(env, Side::kWrite); });

// STRAY BEAT BEHIND AN EARLY RLAST

// A VERIFY of a 4,096-byte message. ARREADY goes low after the AR handshake
// of the burst that covers message byte 1024, so that burst is the only one
// owed, and the subordinate answers it with RLAST on its first beat in cycle
// c. In cycle c + 1 it sends an R beat of ID 1 with nothing of ID 1 owed, and
// from c + 2 it takes AR again. The job ends BUS_ERROR, at most 8 read bursts
// are outstanding at the ports in every cycle, and the ring goes on with a
// VERIFY and a SIGN that match the model.
void top_stray_rlast_first_beat(Env& env) {
  Restore restore(env);
  Bench b(env.seed * 1000 + 840);
  env.record_complement = true;
  bring_up(env, b);
  std::string what = "stray R beat behind an RLAST on a burst's first beat";
  Bytes msg = cel::test_bytes(env.seed * 1000 + 841, 4096);
  Bytes sig = b.sign(msg);

  // AR is taken again only once the stray beat is, so that the beat meets
  // nothing owed at its handshake also where RREADY is low in cycle c + 1
  bool hold = false;
  uint64_t ready_again = UINT64_MAX, stray_taken = 0;
  env.mem.cfg.ar_gate = [&](const BusView& v) { return !hold || (v.cycle >= ready_again && stray_taken); };
  BusWatch bus(env, what);
  env.hooks.push_back([&] { bus.sample(); });

  Job job = plain_job(env, CEL_OP_VERIFY, 0, 0);
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = env.place(sig);
  job.sig_len = static_cast<uint32_t>(sig.size());
  uint64_t target = job.msg_addr + 1024;
  bool found = false;
  ReadBurst cut_burst{};
  auto base_on_ar = env.mem.on_ar;
  env.mem.on_ar = [&, base_on_ar](const ReadBurst& rb) {
    if (base_on_ar) base_on_ar(rb);
    if (found || rb.id != 1 || rb.addr > target || target >= rb.addr + 8ull * (rb.len + 1)) return;
    found = true;
    cut_burst = rb;
    if (rb.len == 0) return;
    hold = true;
    env.mem.cut_read_at(rb.addr);
  };

  uint64_t cut = 0, ar_after = 0;
  unsigned owed_at_cut = 0, ar_after_id = 0;
  bool ar_waiting = false;
  env.hooks.push_back([&] {
    Vcel_top_tb* dut = env.dut();
    bool r = dut->m_axi_rvalid_i && dut->m_axi_rready_o;
    bool ar = dut->m_axi_arvalid_o && dut->m_axi_arready_i;
    if (cut && env.cycle > cut && !stray_taken && r) stray_taken = env.cycle;
    if (cut && env.cycle > cut && !ar_after && ar) {
      ar_after = env.cycle;
      ar_after_id = dut->m_axi_arid_o;
    }
    // without interleaving the cut burst's first beat is the first RLAST
    // taken once the cut is sent
    if (found && !cut && env.mem.cuts_pending() == 0 && r && dut->m_axi_rid_i == 1 && dut->m_axi_rlast_i) {
      cut = env.cycle;
      owed_at_cut = env.mem.reads_outstanding();
      ar_waiting = dut->m_axi_arvalid_o && !dut->m_axi_arready_i && dut->m_axi_arid_o == 1;
      env.mem.inject_stray_beat(1);
      ready_again = cut + 2;
    }
  });

  env.post(job, expect_status(Status::kBusError, what));
  ring_and_drain(env, 300000);
  env.check(found && cut_burst.len > 0, what + ": no message burst of two beats or more covers byte 1024");
  env.check(cut != 0, what + ": the RLAST on the first beat was not taken");
  std::printf("%s: burst %s, RLAST on its first beat in cycle c = %" PRIu64 ", stray beat taken in cycle %" PRIu64
              ", ID %u AR taken in cycle %" PRIu64 ", %u read bursts at most\n",
              what.c_str(), request_text({cut_burst.id, cut_burst.addr, cut_burst.len}).c_str(), cut, stray_taken,
              ar_after_id, ar_after, bus.max_reads);
  env.check(owed_at_cut == 0, what + ": " + std::to_string(owed_at_cut) + " bursts still owed after the cut one");
  env.check(ar_waiting, what + ": no ID 1 AR waiting when the cut burst ended");
  env.check(stray_taken != 0, what + ": the stray beat was not taken");
  if (stray_taken != cut + 1)
    std::printf("%s: the stray beat was taken in cycle c + %" PRIu64 "\n", what.c_str(), stray_taken - cut);
  uint64_t ar_due = std::max(cut + 2, stray_taken + 1);
  env.check(ar_after == ar_due && ar_after_id == 1,
            what + ": the waiting AR taken in cycle " + std::to_string(ar_after) + ", expected " + std::to_string(ar_due));
  env.run(200);
  check_no_alarm(env, what);
  if (env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED) return;  // nothing more runs

  post_verify(env, b, msg, sig, what + ": VERIFY of the same message after it");
  post_sign(env, b, cel::test_bytes(env.seed * 1000 + 842, 90), what + ": SIGN after it");
  ring_and_drain(env, 600000);
  check_no_alarm(env, what + ": jobs after it");
  env.check(bus.max_reads <= kMaxReads,
            what + ": " + std::to_string(bus.max_reads) + " read bursts outstanding at most");
}
Register r_stray_first("top_stray_rlast_first_beat", top_stray_rlast_first_beat);

}  // namespace
}  // namespace tb
