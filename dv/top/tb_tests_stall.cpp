#include <cinttypes>
#include <cstdio>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

constexpr uint32_t kBound = CEL_BOUND_FLOOR;  // bus and entropy bounds of these tests
constexpr uint64_t kBoundSlack = 600;         // polling and the path from the counter to the registers
constexpr uint64_t kClearSlack = 3000;        // a job's start and the clear of its working memory

// SETUP

struct Bench {
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  Bytes seed, salt;  // test seed registers
  Key key;
  Bytes msg;
  Bytes sig;  // of msg, from the test seeds

  explicit Bench(uint64_t base) {
    seed = cel::test_bytes(base, 4 * CEL_TEST_WORDS);
    salt = cel::test_bytes(base + 1, 4 * CEL_TEST_WORDS);
    key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
    msg = cel::test_bytes(base + 2, 90);
    sig = cel::sign(ps, key, Bytes(seed.begin(), seed.begin() + d.lb), Bytes(salt.begin(), salt.begin() + 2 * d.lb),
                    msg);
  }
};

void write_test_seeds(Env& env, const Bench& b) {
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t ws = 0, wt = 0;
    for (unsigned k = 0; k < 4; ++k) {
      ws |= static_cast<uint32_t>(b.seed[4 * j + k]) << (8 * k);
      wt |= static_cast<uint32_t>(b.salt[4 * j + k]) << (8 * k);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), ws), "TEST_SEED write in TEST");
    env.check(!env.write(CEL_REG_TEST_SALT(j), wt), "TEST_SALT write in TEST");
  }
}

void test_seeds(Env& env, bool on) {
  uint32_t ctrl = env.read(CEL_REG_CTRL);
  env.write(CEL_REG_CTRL, on ? ctrl | CEL_CTRL_TEST_SEEDS : ctrl & ~CEL_CTRL_TEST_SEEDS);
}

void write_bound(Env& env, uint32_t reg, uint32_t value, const std::string& name) {
  env.check(!env.write(reg, value), name + " write answered with PSLVERR");
  uint32_t got = env.read(reg);
  env.check(got == value, name + " reads " + hex32(got) + " after a write of " + hex32(value));
}

// boots, loads the set, sets up the ring and, with `bounds`, both bounds, and
// makes the key in slot 0 from the test seeds
void bring_up(Env& env, const Bench& b, bool bounds = true) {
  env.boot();
  env.check(env.load_set(0, b.ps) == cel::LoadResult::kOk, "load of " + b.ps.name);
  env.ring_setup(16);
  if (bounds) {
    write_bound(env, CEL_REG_BUS_BOUND, kBound, "BUS_BOUND");
    write_bound(env, CEL_REG_ENT_BOUND, kBound, "ENT_BOUND");
  }
  write_test_seeds(env, b);
  test_seeds(env, true);
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, 0);
  job.pk_addr = env.alloc(b.d.pk_bytes);
  job.pk_len = b.d.pk_bytes;
  Expect e = expect_status(Status::kOk, "KEYGEN from the test seeds", b.d.pk_bytes);
  uint64_t addr = job.pk_addr;
  Bytes pk = b.key.pk;
  e.check = [&env, addr, pk] { env.check(env.mem.read(addr, pk.size()) == pk, "KEYGEN: public key differs from the model"); };
  env.post(job, e);
  ring_and_drain(env);
}

// a SIGN on slot 0 whose signature must equal one of `candidates`
unsigned post_sign(Env& env, const Bench& b, const Bytes& msg, std::function<std::vector<Bytes>()> candidates,
                   const std::string& what, Status status = Status::kOk) {
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_len = b.d.sig_bytes + 16;
  job.sig_addr = env.alloc(job.sig_len);
  Expect e = expect_status(status, what, status == Status::kOk ? b.d.sig_bytes : 0);
  uint64_t addr = job.sig_addr;
  size_t len = b.d.sig_bytes;
  if (status == Status::kOk) {
    e.check = [&env, addr, len, candidates, what] {
      Bytes got = env.mem.read(addr, len);
      std::vector<Bytes> want = candidates();
      for (size_t j = 0; j < want.size(); ++j)
        if (got == want[j]) {
          if (want.size() > 1) std::printf("%s: signature matches model candidate %zu\n", what.c_str(), j);
          return;
        }
      env.error(what + ": signature differs from the model");
    };
  }
  return env.post(job, e);
}

unsigned post_verify(Env& env, const Bytes& msg, const Bytes& sig, Status status, const std::string& what) {
  return env.verify_job(0, 0, msg, sig, status, what);
}

// the signature a SIGN makes from TRNG words `from` on
Bytes trng_signature(Env& env, const Bench& b, const Bytes& msg, size_t from) {
  Bytes rnd = env.trng.bytes_from(from, 3 * b.d.lb);
  if (rnd.size() < 3 * b.d.lb) return {};
  return cel::sign(b.ps, b.key, Bytes(rnd.begin(), rnd.begin() + b.d.lb), Bytes(rnd.begin() + b.d.lb, rnd.end()), msg);
}

void check_no_alarm(Env& env, const std::string& what) {
  uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
  env.check(alarm == 0, what + ": ALARM_CAUSE " + hex32(alarm));
  env.check(!(env.read(CEL_REG_IRQ_STATUS) & (CEL_IRQ_ALARM | CEL_IRQ_RING_ERROR)),
            what + ": IRQ_STATUS shows ALARM or RING_ERROR");
  env.check(!(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED), what + ": STATUS.RING_STOPPED");
}

// ENTROPY BOUND

// A SIGN whose TRNG stops ends NO_ENTROPY after ENT_BOUND cycles with no word,
// writes nothing and raises no alarm, and the ring goes on. First the TRNG is
// stopped from reset, so the job has no word at all; then it gives three
// words, a quarter of what a SIGN of the set needs, and stops. Each time a
// SIGN with the TRNG running again follows, byte for byte.
void top_stall_trng_sign(Env& env) {
  Restore restore(env);
  Bench b(env.seed * 1000 + 300);
  env.record_complement = true;
  uint64_t last_word = 0;
  size_t words = 0;
  env.hooks.push_back([&] {
    if (env.trng.consumed.size() != words) {
      words = env.trng.consumed.size();
      last_word = env.cycle;
    }
  });

  for (unsigned given : {0u, 3u}) {
    std::string what = "SIGN whose TRNG gives " + std::to_string(given) + " words and stops";
    // a reset empties the entropy buffer, and the TRNG stays stopped through it
    env.trng.stop();
    bring_up(env, b);
    test_seeds(env, false);
    size_t base = env.trng.consumed.size();
    env.trng.stop_after(given);
    env.run(300);
    size_t writes = env.mem.write_log.size();
    size_t seen = env.completions.size();
    post_sign(env, b, b.msg, nullptr, what, Status::kNoEntropy);
    uint64_t rung = env.cycle;
    env.doorbell();
    env.wait_until([&] { return env.completions.size() > seen; }, kBound + 20000, what + ": its completion");
    uint64_t waited = env.completions.back().aw_cycle - std::max(last_word, rung);
    std::printf("%s: record AW %" PRIu64 " cycles after the doorbell or the last TRNG word\n", what.c_str(), waited);
    // the record follows the clear of working memory, which takes about
    // 2,100 cycles on this set, and the count starts at the job's first
    // request for random bytes, about 100 cycles after the doorbell
    env.check(waited >= kBound && waited <= kBound + kClearSlack,
              what + ": ended " + std::to_string(waited) + " cycles after the doorbell or the last TRNG word, ENT_BOUND is " +
                  std::to_string(kBound));
    for (size_t j = writes; j < env.mem.write_log.size(); ++j)
      env.check(env.mem.write_log[j].id == 0, what + ": a data write at " + hex_addr(env.mem.write_log[j].addr));
    env.check(env.trng.consumed.size() == base + given, what + ": the engine took " +
                                                             std::to_string(env.trng.consumed.size() - base) +
                                                             " words of the " + std::to_string(given) + " given");
    env.drain();
    check_no_alarm(env, what);

    // the ring goes on with the TRNG still stopped, then signs with it running
    post_verify(env, b.msg, b.sig, Status::kOk, what + ": VERIFY after it");
    ring_and_drain(env);
    env.trng.resume();
    size_t after = env.trng.consumed.size();
    Bytes msg = cel::test_bytes(env.seed * 1000 + 310 + given, 70);
    // Bytes a job took before it ended NO_ENTROPY are either never used again or kept for the next
    // job. The specification says only that each byte is used at most once, so both are accepted.
    post_sign(env, b, msg, [&env, &b, msg, base, after] {
      std::vector<Bytes> c = {trng_signature(env, b, msg, after)};
      if (after != base) c.push_back(trng_signature(env, b, msg, base));
      return c;
    }, what + ": SIGN with the TRNG running again");
    ring_and_drain(env);
    check_no_alarm(env, what + ": SIGN with the TRNG running again");
  }
  env.hooks.pop_back();
}
Register r_trng("top_stall_trng_sign", top_stall_trng_sign);

// BUS STALLS

enum class Channel { kRead, kB, kW };

const char* channel_text(Channel c) {
  switch (c) {
    case Channel::kRead: return "R beats stop inside a burst";
    case Channel::kB: return "B responses stop";
    default: return "WREADY stops inside a burst";
  }
}

// A subordinate stops answering with bursts of a job outstanding. After
// BUS_BOUND cycles without progress the engine reports BUS_STALL, stops the
// ring and writes no completion for the job. Firmware quiesces and sees IDLE
// with ABANDONED; the engine is reset together with the subordinate and runs
// the same job again, byte for byte.
void stall_test(Env& env, Channel channel) {
  Restore restore(env);
  Bench b(env.seed * 1000 + 400 + static_cast<unsigned>(channel) * 10);
  env.record_complement = true;
  bring_up(env, b);
  std::string what = std::string("subordinate whose ") + channel_text(channel);

  // the job: a VERIFY of a long message for reads, a SIGN for writes
  Bytes big_msg = cel::test_bytes(env.seed * 1000 + 405, 16384);
  Bytes big_sig = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                            Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), big_msg);
  auto post_job = [&](const std::string& label) {
    if (channel == Channel::kRead) return post_verify(env, big_msg, big_sig, Status::kOk, label);
    Bytes sig = b.sig;
    return post_sign(env, b, b.msg, [sig] { return std::vector<Bytes>{sig}; }, label);
  };
  post_job(what + ": the job on a healthy bus");
  ring_and_drain(env);

  // progress on the bus, seen every cycle. A B count of the data ID waits
  // only while a data write burst is owed, so it restarts in every cycle
  // with none owed as well as at each data B response.
  uint64_t last_progress = env.cycle;
  unsigned data_b_owed = 0;
  env.hooks.push_back([&] {
    Vcel_top_tb* dut = env.dut();
    bool r = dut->m_axi_rvalid_i && dut->m_axi_rready_o;
    bool bh = dut->m_axi_bvalid_i && dut->m_axi_bready_o && dut->m_axi_bid_i == 1;
    bool aw = dut->m_axi_awvalid_o && dut->m_axi_awready_i && dut->m_axi_awid_o == 1;
    bool w = dut->m_axi_wvalid_o && dut->m_axi_wready_i;
    if (channel == Channel::kB && (bh || data_b_owed == 0)) last_progress = env.cycle;
    data_b_owed += aw ? 1 : 0;
    data_b_owed -= bh && data_b_owed ? 1 : 0;
    if (channel == Channel::kRead ? r : channel == Channel::kW && w) last_progress = env.cycle;
  });

  if (channel == Channel::kRead) env.mem.cfg.read_latency = 200;
  if (channel == Channel::kB) env.mem.cfg.write_latency = 150;
  unsigned index = post_job(what + ": the stalled job");
  size_t seen = env.completions.size();
  env.doorbell();
  env.wait_until(
      [&] {
        if (channel == Channel::kRead) return env.mem.reads_outstanding(1) >= 4;
        return job_running(env, index) && env.mem.writes_unanswered(1) >= (channel == Channel::kB ? 2u : 1u);
      },
      300000, what + ": bursts of the job outstanding");
  if (channel == Channel::kRead) env.mem.stop_reads(true);
  if (channel == Channel::kB) env.mem.stop_b();
  if (channel == Channel::kW) env.mem.stop_w(true);
  env.wait_until(
      [&] {
        return channel == Channel::kRead ? env.mem.reads_stopped()
               : channel == Channel::kW  ? env.mem.w_stopped()
                                         : !env.mem.b_offered();
      },
      100000, what + ": the subordinate stopped");
  unsigned owed = channel == Channel::kRead ? env.mem.reads_outstanding() : env.mem.writes_unanswered(1);
  std::printf("%s: stopped at cycle %" PRIu64 " with %u bursts owed\n", what.c_str(), env.cycle, owed);
  env.check(owed >= (channel == Channel::kW ? 1u : 2u), what + ": only " + std::to_string(owed) + " bursts owed when it stopped");

  // the stall is reported
  uint64_t found = 0;
  env.wait_until(
      [&] {
        if (env.read(CEL_REG_ALARM_CAUSE) & CEL_ALARM_BUS_STALL) found = env.cycle;
        return found != 0;
      },
      kBound + 20000, what + ": ALARM_CAUSE.BUS_STALL");
  uint64_t waited = found - last_progress;
  std::printf("%s: BUS_STALL seen %" PRIu64 " cycles after the last handshake\n", what.c_str(), waited);
  env.check(waited >= kBound && waited <= kBound + kBoundSlack,
            what + ": BUS_STALL " + std::to_string(waited) + " cycles after the last handshake, BUS_BOUND is " +
                std::to_string(kBound));
  env.run(20);
  env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED, what + ": STATUS.RING_STOPPED");
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR, what + ": IRQ_STATUS.RING_ERROR");
  size_t reads = env.mem.ar_log.size();
  env.run(3000);
  env.check(env.completions.size() == seen, what + ": a completion was written for the stalled job");
  env.check(env.mem.ar_log.size() == reads, what + ": the stopped ring read again");
  env.forget_pending("the bus stalled");

  // quiesce: idle with the bursts still owed
  env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_QUIESCE);
  uint32_t status = 0;
  try {
    env.wait_until(
        [&] {
          status = env.read(CEL_REG_STATUS);
          return (status & CEL_STATUS_IDLE) != 0;
        },
        5000, what + ": STATUS.IDLE after CTRL.QUIESCE");
  } catch (const Fatal& f) {
    env.error(f.what() + std::string(", STATUS ") + hex32(status));
  }
  env.check((status & CEL_STATUS_IDLE) && (status & CEL_STATUS_ABANDONED),
            what + ": STATUS " + hex32(status) + " after quiesce, expected IDLE and ABANDONED");
  unsigned still = channel == Channel::kRead ? env.mem.reads_outstanding() : env.mem.writes_unanswered(1);
  env.check(still > 0, what + ": the model owes nothing, so the test shows nothing");
  env.check(env.completions.size() == seen, what + ": a completion after quiesce");
  env.hooks.pop_back();

  // a subordinate that answers again: its late responses are taken and dropped
  if (channel != Channel::kW) {
    env.mem.resume();
    try {
      env.wait_until([&] { return env.mem.reads_outstanding() == 0 && env.mem.writes_unanswered(1) == 0; }, 5000,
                     what + ": the late responses taken");
    } catch (const Fatal& f) {
      env.error(f.what());
    }
    env.run(100);
    status = env.read(CEL_REG_STATUS);
    env.check((status & CEL_STATUS_IDLE) && !(status & CEL_STATUS_ABANDONED) && (status & CEL_STATUS_RING_STOPPED),
              what + ": STATUS " + hex32(status) + " once the late responses are in, expected IDLE and RING_STOPPED");
    env.check(env.completions.size() == seen, what + ": a completion after the late responses");
  }

  // reset together with the subordinate, then the same job byte for byte
  env.mem.cfg.read_latency = 20;
  env.mem.cfg.write_latency = 6;
  bring_up(env, b);
  check_no_alarm(env, what + ": after the joint reset");
  post_job(what + ": the job after the joint reset");
  ring_and_drain(env);
  check_no_alarm(env, what + ": the job after the joint reset");
}

Register r_stall_r("top_stall_read", [](Env& env) { stall_test(env, Channel::kRead); });
Register r_stall_b("top_stall_write_b", [](Env& env) { stall_test(env, Channel::kB); });
Register r_stall_w("top_stall_write_w", [](Env& env) { stall_test(env, Channel::kW); });

// A subordinate and a TRNG that pause for less than the bounds at their reset
// values are slow, not stalled: each job ends OK and byte-exact, with no alarm.
void top_stall_pause(Env& env) {
  Restore restore(env);
  Bench b(env.seed * 1000 + 450);
  bring_up(env, b, false);
  Bytes big_msg = cel::test_bytes(env.seed * 1000 + 455, 8192);
  Bytes big_sig = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                            Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), big_msg);
  constexpr unsigned kPause = 3000;
  for (Channel channel : {Channel::kRead, Channel::kB, Channel::kW}) {
    std::string what = std::string("pause of ") + channel_text(channel);
    env.mem.cfg.write_latency = channel == Channel::kB ? 150 : 6;
    env.mem.cfg.read_latency = channel == Channel::kRead ? 200 : 20;
    unsigned index = 0;
    if (channel == Channel::kRead) {
      index = post_verify(env, big_msg, big_sig, Status::kOk, what);
    } else {
      Bytes sig = b.sig;
      index = post_sign(env, b, b.msg, [sig] { return std::vector<Bytes>{sig}; }, what);
    }
    env.doorbell();
    env.wait_until(
        [&] {
          if (channel == Channel::kRead) return env.mem.reads_outstanding(1) >= 4;
          return job_running(env, index) && env.mem.writes_unanswered(1) >= 1;
        },
        300000, what + ": bursts outstanding");
    if (channel == Channel::kRead) env.mem.stop_reads(true);
    if (channel == Channel::kB) env.mem.stop_b();
    if (channel == Channel::kW) env.mem.stop_w(true);
    unsigned responses = env.mem.b_responses();
    env.run(kPause);
    if (channel == Channel::kB)
      env.check(env.mem.b_responses() <= responses + 1 && env.mem.writes_unanswered(1) > 0, what + ": B went on");
    else
      env.check(channel == Channel::kRead ? env.mem.reads_stopped() && env.mem.reads_outstanding() > 0
                                          : env.mem.w_stopped(),
                what + ": never stopped");
    env.mem.resume();
    env.drain();
    check_no_alarm(env, what);
  }
  env.mem.cfg.write_latency = 6;
  env.mem.cfg.read_latency = 20;

  // the TRNG pauses after two words of a SIGN
  test_seeds(env, false);
  env.trng.stop();
  env.reset();
  wait_ready(env);
  env.check(env.load_set(0, b.ps) == cel::LoadResult::kOk, "load after the reset");
  env.ring_setup(16);
  write_test_seeds(env, b);
  test_seeds(env, true);
  Job keygen = plain_job(env, CEL_OP_KEYGEN, 0, 0);
  keygen.pk_addr = env.alloc(b.d.pk_bytes);
  keygen.pk_len = b.d.pk_bytes;
  env.post(keygen, expect_status(Status::kOk, "KEYGEN after the reset", b.d.pk_bytes));
  ring_and_drain(env);
  test_seeds(env, false);
  size_t from = env.trng.consumed.size();
  env.trng.stop_after(2);
  post_sign(env, b, b.msg, [&env, &b, from] { return std::vector<Bytes>{trng_signature(env, b, b.msg, from)}; },
            "SIGN whose TRNG pauses");
  env.doorbell();
  env.run(kPause);
  env.check(env.trng.consumed.size() == from + 2, "the TRNG paused after two words");
  env.trng.resume();
  env.drain();
  check_no_alarm(env, "SIGN whose TRNG pauses");
}
Register r_pause("top_stall_pause", top_stall_pause);

// BOUND REGISTERS

void top_stall_bounds_regs(Env& env) {
  env.boot();
  struct Reg {
    uint32_t addr;
    const char* name;
  } regs[] = {{CEL_REG_BUS_BOUND, "BUS_BOUND"}, {CEL_REG_ENT_BOUND, "ENT_BOUND"}};
  for (const Reg& r : regs) {
    uint32_t v = env.read(r.addr);
    env.check(v == CEL_BOUND_RESET, std::string(r.name) + " reset value " + hex32(v));
  }
  struct Case {
    uint32_t write, read;
  } cases[] = {{0, CEL_BOUND_FLOOR},          {1, CEL_BOUND_FLOOR},        {CEL_BOUND_FLOOR - 1, CEL_BOUND_FLOOR},
               {CEL_BOUND_FLOOR, CEL_BOUND_FLOOR}, {CEL_BOUND_FLOOR + 1, CEL_BOUND_FLOOR + 1},
               {0x123456, 0x123456},       {0xFFFFFFFFu, CEL_BOUND_MASK}, {0xFF000000u, CEL_BOUND_FLOOR},
               {0x00ABCDEF, 0x00ABCDEF}};
  for (const Reg& r : regs) {
    const Reg& other = &r == &regs[0] ? regs[1] : regs[0];
    uint32_t other_before = env.read(other.addr);
    for (const Case& c : cases) {
      bool slverr = env.write(r.addr, c.write);
      uint32_t got = env.read(r.addr);
      env.check(!slverr, std::string(r.name) + " write of " + hex32(c.write) + " answered with PSLVERR");
      env.check(got == c.read, std::string(r.name) + " reads " + hex32(got) + " after a write of " + hex32(c.write) +
                                   ", expected " + hex32(c.read));
    }
    env.check(env.read(other.addr) == other_before, std::string(other.name) + " changed by writes of " + r.name);
  }
  env.reset();
  wait_ready(env);
  for (const Reg& r : regs)
    env.check(env.read(r.addr) == CEL_BOUND_RESET, std::string(r.name) + " not at its reset value after a reset");
}
Register r_bounds("top_stall_bounds_regs", top_stall_bounds_regs);

// RECORD COMPLEMENT

// Records of several outcomes, each read back from host memory: byte 0x06 is
// the complement of the status byte, byte 0x07 is zero.
void top_record_complement(Env& env) {
  Restore restore(env);
  Bench b(env.seed * 1000 + 500);
  env.record_complement = true;
  bring_up(env, b, false);
  Bytes bad = b.sig;
  cel::flip_bit(bad, bad.size() / 2, 3);
  Status bad_status = cel::verify(b.ps, b.key.pk, b.msg, bad);
  env.check(bad_status == Status::kInvalid, "the model rejects the mutated signature");
  size_t first = env.posted();
  Bytes sig = b.sig;
  post_verify(env, b.msg, b.sig, Status::kOk, "VERIFY of a valid signature");
  post_verify(env, b.msg, bad, bad_status, "VERIFY of a mutated signature");
  post_sign(env, b, b.msg, [sig] { return std::vector<Bytes>{sig}; }, "SIGN");
  Job unknown = plain_job(env, 0x0F, 0, 0);
  env.post(unknown, expect_status(Status::kBadJob, "unknown opcode"));
  env.verify_job(0, 5, b.msg, b.sig, Status::kKeyPolicy, "VERIFY on an empty slot");
  size_t seen = env.completions.size();
  ring_and_drain(env);
  size_t last = env.posted();
  env.check(env.completions.size() - seen == last - first, "one record for each job");
  for (size_t j = first; j < last; ++j) {
    Bytes r = env.mem.read(env.cpl_base() + CEL_CPL_BYTES * (j % env.ring_size()), CEL_CPL_BYTES);
    uint8_t want = cel::status_complement(r[CEL_CPL_STATUS]);
    char buf[128];
    std::snprintf(buf, sizeof buf, "record of job %zu: status %u, byte 0x06 0x%02x (want 0x%02x), byte 0x07 0x%02x", j,
                  r[CEL_CPL_STATUS], r[CEL_CPL_STATUS_N], want, r[CEL_CPL_STATUS_N + 1]);
    std::printf("%s\n", buf);
    env.check(r[CEL_CPL_STATUS_N] == want && r[CEL_CPL_STATUS_N + 1] == 0, buf);
  }
}
Register r_complement("top_record_complement", top_record_complement);

// The harness's own rule for byte 0x06, on every status byte and every value
// of the byte, in both modes, against the model's complement.
void top_record_complement_rule(Env& env) {
  unsigned accepted[2] = {0, 0};
  for (bool strict : {false, true})
    for (unsigned status = 0; status < 256; ++status)
      for (unsigned byte = 0; byte < 256; ++byte) {
        bool ok = record_complement_ok(static_cast<uint8_t>(status), static_cast<uint8_t>(byte), strict);
        bool want = byte == (~status & 0xFFu) || (!strict && byte == 0);
        accepted[strict] += ok;
        if (ok != want)
          env.error("byte 0x06 rule, " + std::string(strict ? "strict" : "lenient") + ": status " +
                    std::to_string(status) + " with byte " + std::to_string(byte) + (ok ? " accepted" : " refused"));
      }
  env.check(cel::status_complement(CEL_ST_NO_ENTROPY) == 0xF7, "the model's complement of NO_ENTROPY");
  env.check(std::string(cel::status_name(Status::kNoEntropy)) == "NO_ENTROPY", "the model's name of status 8");
  std::printf("byte 0x06 values accepted: %u lenient, %u strict\n", accepted[0], accepted[1]);
  env.check(accepted[0] == 512 - 1 && accepted[1] == 256, "counts of accepted values");
}
Register r_complement_rule("top_record_complement_rule", top_record_complement_rule);

// STRAY RESPONSES

// A stray R beat or B response of ID 1 after the first beat of a completion
// record has gone out, so after the record's AW handshake. The rule written
// here: the ring stops with RING_ERROR and no alarm, the record stays as the
// job wrote it (OK, no output bytes), and after RING_RESET the next jobs are
// byte-exact.
void top_stray_after_record(Env& env) {
  Restore restore(env);
  Bench b(env.seed * 1000 + 600);
  env.record_complement = true;
  bring_up(env, b, false);
  bool armed = false, record_aw = false, hold = false;
  env.mem.cfg.w_gate = [&](const BusView&) { return !hold; };
  env.hooks.push_back([&] {
    Vcel_top_tb* dut = env.dut();
    if (armed && dut->m_axi_awvalid_o && dut->m_axi_awready_i && dut->m_axi_awid_o == 0) record_aw = true;
    if (record_aw && dut->m_axi_wvalid_o && dut->m_axi_wready_i) {
      hold = true;
      armed = record_aw = false;
    }
  });
  for (bool read : {false, true}) {
    std::string what = std::string("stray ") + (read ? "R beat" : "B response") + " after the record's first beat";
    Job job = plain_job(env, CEL_OP_VERIFY, 0, 0);
    job.msg_addr = env.place(b.msg);
    job.msg_len = static_cast<uint32_t>(b.msg.size());
    job.sig_addr = env.place(b.sig);
    job.sig_len = static_cast<uint32_t>(b.sig.size());
    env.post(job, expect_status(Status::kOk, what, 0));
    armed = true;
    env.doorbell();
    env.wait_until([&] { return hold; }, 300000, what + ": the record's first beat");
    env.run(20);
    if (read)
      env.mem.inject_stray_beat(1);
    else
      env.mem.inject_stray_b(1);
    env.run(2);
    env.wait_until([&] { return read ? !env.mem.r_offered() : !env.mem.b_offered(); }, 3000, what + ": the stray taken");
    env.run(20);
    hold = false;
    env.drain(20000);
    env.wait_until([&] { return (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR) != 0; }, 3000,
                   what + ": IRQ_STATUS.RING_ERROR");
    env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED, what + ": STATUS.RING_STOPPED");
    uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
    env.check(alarm == 0, what + ": ALARM_CAUSE " + hex32(alarm));
    env.check(!(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_ALARM), what + ": IRQ_STATUS.ALARM");

    // the next jobs after RING_RESET
    env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) & ~CEL_CTRL_RING_EN);
    env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 3000, what + ": STATUS.IDLE");
    env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_RING_ERROR);
    env.ring_setup(16);
    Bytes sig = b.sig;
    post_sign(env, b, b.msg, [sig] { return std::vector<Bytes>{sig}; }, what + ": SIGN after RING_RESET");
    post_verify(env, b.msg, b.sig, Status::kOk, what + ": VERIFY after RING_RESET");
    ring_and_drain(env);
    check_no_alarm(env, what + ": jobs after RING_RESET");
  }
  env.hooks.pop_back();
  env.mem.cfg.w_gate = nullptr;
}
Register r_stray_record("top_stray_after_record", top_stray_after_record);

// A read burst of the message is cut short by RLAST on its third beat, so an
// R beat arrives while the engine pads the cut burst. An RLAST on the wrong
// beat is a bus error of the job, and a beat with nothing outstanding is
// another: the VERIFY ends BUS_ERROR, the ring goes on, and the next jobs are
// byte-exact. The beat is first the next burst's own first beat, with more
// bursts outstanding; then a stray beat with the cut burst the last one
// outstanding and the next address held until the cut, so that AR takes it
// while the stray waits.
void top_stray_rlast_pad(Env& env) {
  Restore restore(env);
  Bench b(env.seed * 1000 + 700);
  env.record_complement = true;
  bring_up(env, b, false);
  Bytes big_msg = cel::test_bytes(env.seed * 1000 + 705, 4096);
  Bytes big_sig = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                            Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), big_msg);
  env.mem.cfg.read_latency = 60;
  bool hold_ar = false;
  env.mem.cfg.ar_gate = [&](const BusView& v) { return !(hold_ar && v.ar_valid && v.ar_id == 1); };
  auto base_on_ar = env.mem.on_ar;

  for (bool stray : {false, true}) {
    std::string what = std::string("early RLAST followed by ") + (stray ? "a stray beat" : "the next burst's beat");
    Job job = plain_job(env, CEL_OP_VERIFY, 0, 0);
    job.msg_addr = env.place(big_msg);
    job.msg_len = static_cast<uint32_t>(big_msg.size());
    job.sig_addr = env.place(big_sig);
    job.sig_len = static_cast<uint32_t>(big_sig.size());
    // the third beat of the burst that reads message byte 1024
    uint64_t target = job.msg_addr + 1024;
    bool cut_set = false;
    uint64_t cut_at = 0, next_beat = 0;
    env.mem.on_ar = [&, base_on_ar](const ReadBurst& rb) {
      if (base_on_ar) base_on_ar(rb);
      uint64_t end = rb.addr + 8ull * (rb.len + 1);
      if (rb.id == 1 && rb.len >= 4 && rb.addr <= target && target < end && !cut_set) {
        env.mem.cut_read_at(rb.addr + 16);
        cut_set = true;
        hold_ar = stray;
      }
    };
    env.hooks.push_back([&] {
      Vcel_top_tb* dut = env.dut();
      bool beat = dut->m_axi_rvalid_i && dut->m_axi_rid_i == 1;
      if (cut_at && !next_beat && beat && env.cycle > cut_at) next_beat = env.cycle;
      // without interleaving the cut burst ends before another starts, so the
      // first RLAST taken once the cut is sent is the early one
      if (cut_set && !cut_at && env.mem.cuts_pending() == 0 && beat && dut->m_axi_rready_o && dut->m_axi_rlast_i) {
        cut_at = env.cycle;
        if (stray) {
          env.check(env.mem.reads_outstanding(1) == 0, what + ": bursts outstanding behind the cut one");
          env.mem.inject_stray_beat(1);
          hold_ar = false;
        }
      }
    });
    size_t from = env.mem.ar_log.size();
    env.post(job, expect_status(Status::kBusError, what));
    ring_and_drain(env);
    env.hooks.pop_back();
    env.check(cut_set && env.mem.cuts_pending() == 0, what + ": the early RLAST was sent");
    env.check(cut_at && next_beat && next_beat - cut_at <= 4,
              what + ": the next R beat within 4 cycles of the early RLAST (taken at " + std::to_string(cut_at) +
                  ", next beat offered at " + std::to_string(next_beat) + ")");
    if (stray) {
      bool ar_in_wait = false;
      for (size_t j = from; j < env.mem.ar_log.size(); ++j)
        ar_in_wait |= env.mem.ar_log[j].id == 1 && env.mem.ar_log[j].ar_cycle > cut_at &&
                      env.mem.ar_log[j].ar_cycle <= cut_at + 16;
      env.check(ar_in_wait, what + ": no ID 1 AR within 16 cycles of the early RLAST, so none met the stray beat");
    }
    std::printf("%s: %zu read bursts in the job\n", what.c_str(), env.mem.ar_log.size() - from);
    env.run(200);
    check_no_alarm(env, what);
    if (env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED) return;  // nothing more runs
    post_verify(env, big_msg, big_sig, Status::kOk, what + ": VERIFY of the same message after it");
    Bytes sig = b.sig;
    post_sign(env, b, b.msg, [sig] { return std::vector<Bytes>{sig}; }, what + ": SIGN after it");
    ring_and_drain(env);
    check_no_alarm(env, what + ": jobs after it");
  }
}
Register r_rlast("top_stray_rlast_pad", top_stray_rlast_pad);

}  // namespace
}  // namespace tb
