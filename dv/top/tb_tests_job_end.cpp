#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Field;
using cel::FieldKind;
using cel::Key;
using cel::ParamSet;
using cel::Status;

using Chall2 = std::vector<uint8_t>;

Bytes head(const Bytes& b, size_t len) { return Bytes(b.begin(), b.begin() + len); }

// FENCES

// Every byte that an ID 1 write burst strobes must fall inside the output
// buffer of a KEYGEN or SIGN that the test posted. The listener before it is
// put back when the fence goes, as the environment still runs cycles after a
// failed test.
class OutputFence {
 public:
  explicit OutputFence(Env& env) : env_(env), previous_(env.mem.on_write_done) {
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
  ~OutputFence() { env_.mem.on_write_done = previous_; }
  void allow(uint64_t addr, uint64_t len) { ranges_.push_back({addr, addr + len}); }

 private:
  Env& env_;
  std::function<void(const WriteBurst&)> previous_;
  std::vector<std::pair<uint64_t, uint64_t>> ranges_;
};

// SIGN LANDMARKS

// What a SIGN shows of its progress: the round loop probe of the harness and
// its own bursts on ID 1. The first two loops are Sign's round loops. Verify
// after sign starts with the first read of the signature buffer, and its
// path write is the first write into the buffer after that read.
struct SignMarks {
  uint64_t doorbell = 0;
  std::vector<uint64_t> loop_rise, loop_fall;
  uint64_t msg_ar = 0, sig_aw = 0, sig_ar = 0, path_aw = 0;
};

enum class Phase { kSetup, kFirstLoop, kSecondLoop, kTreeOutput, kVerifyAfterSign };

const char* phase_name(Phase p) {
  switch (p) {
    case Phase::kSetup: return "setup";
    case Phase::kFirstLoop: return "first loop";
    case Phase::kSecondLoop: return "second loop";
    case Phase::kTreeOutput: return "tree output";
    case Phase::kVerifyAfterSign: return "verify after sign";
  }
  return "?";
}

class SignTracker {
 public:
  explicit SignTracker(Env& env) : env_(env) {
    env.hooks.push_back([this] { poll(); });
  }
  ~SignTracker() { env_.hooks.clear(); }

  void arm(uint64_t msg_addr, size_t msg_len, uint64_t sig_addr, size_t sig_len) {
    marks = SignMarks{};
    marks.doorbell = env_.cycle;
    msg_ = {msg_addr, msg_addr + msg_len};
    sig_ = {sig_addr, sig_addr + sig_len};
    loop_last_ = env_.dut()->seq_loop_o;
    armed_ = true;
  }
  void disarm() { armed_ = false; }

  // the phase the SIGN is in now
  Phase phase() const {
    if (marks.sig_ar) return Phase::kVerifyAfterSign;
    if (marks.loop_fall.size() >= 2) return Phase::kTreeOutput;
    if (marks.loop_rise.size() >= 2) return Phase::kSecondLoop;
    if (!marks.loop_rise.empty()) return Phase::kFirstLoop;
    return Phase::kSetup;
  }

  // the cycle at which a phase started, 0 while it has not
  uint64_t start_of(Phase p) const {
    switch (p) {
      case Phase::kSetup: return marks.doorbell;
      case Phase::kFirstLoop: return marks.loop_rise.size() > 0 ? marks.loop_rise[0] : 0;
      case Phase::kSecondLoop: return marks.loop_rise.size() > 1 ? marks.loop_rise[1] : 0;
      case Phase::kTreeOutput: return marks.loop_fall.size() > 1 ? marks.loop_fall[1] : 0;
      case Phase::kVerifyAfterSign: return marks.sig_ar;
    }
    return 0;
  }

  SignMarks marks;

 private:
  Env& env_;
  bool armed_ = false, loop_last_ = false;
  std::pair<uint64_t, uint64_t> msg_, sig_;

  static bool overlaps(uint64_t addr, unsigned len, const std::pair<uint64_t, uint64_t>& range) {
    return addr < range.second && addr + 8ull * (len + 1) > range.first;
  }

  void poll() {
    if (!armed_) return;
    Vcel_top_tb* dut = env_.dut();
    bool loop = dut->seq_loop_o;
    if (loop && !loop_last_) marks.loop_rise.push_back(env_.cycle);
    if (!loop && loop_last_) marks.loop_fall.push_back(env_.cycle);
    loop_last_ = loop;
    if (dut->m_axi_arvalid_o && dut->m_axi_arready_i && dut->m_axi_arid_o == 1) {
      if (!marks.msg_ar && overlaps(dut->m_axi_araddr_o, dut->m_axi_arlen_o, msg_)) marks.msg_ar = env_.cycle;
      if (!marks.sig_ar && overlaps(dut->m_axi_araddr_o, dut->m_axi_arlen_o, sig_)) marks.sig_ar = env_.cycle;
    }
    if (dut->m_axi_awvalid_o && dut->m_axi_awready_i && dut->m_axi_awid_o == 1 &&
        overlaps(dut->m_axi_awaddr_o, dut->m_axi_awlen_o, sig_)) {
      if (!marks.sig_aw) marks.sig_aw = env_.cycle;
      if (marks.sig_ar && !marks.path_aw) marks.path_aw = env_.cycle;
    }
  }
};

// BENCH

struct OutBuffer {
  uint64_t addr = 0;
  size_t len = 0;
  Bytes before;
  size_t log_from = 0;
};

struct Posted {
  unsigned index = 0;
  OutBuffer buf;
  uint64_t msg_addr = 0;
  size_t msg_len = 0;
};

// Set 0 holds the set under test, slot 0 the key that KEYGEN makes from the
// test seed, slot 1 a bystander key made from another seed and slot 2 the
// public key of slot 0. Every SIGN uses the test seed and salt, so its
// signature is the model's. The signatures that VERIFY jobs check are made by
// the model from a root seed and salt of their own, so they reveal nothing of
// the tree that the engine's SIGNs use.
struct EndBench {
  Env& env;
  ParamSet ps;
  Derived d;
  Bytes seed, salt;
  Bytes verify_root, verify_salt;
  Key key, bystander;
  std::function<void(const ReadBurst&)> saved_on_ar;
  ReadFence reads;
  OutputFence writes;
  unsigned fenced = 0;  // jobs whose buffers the read fence knows

  // the SHAKE busy probes of both cores at each completion AW handshake
  struct RecordAw {
    uint64_t cycle;
    bool busy0, busy1;
  };
  std::vector<RecordAw> record_aw;
  size_t record_checked = 0;
  bool busy0_last = false, busy1_last = false;

  EndBench(Env& e, const std::string& set_name, uint64_t tag)
      : env(e), ps(cel::test_set(set_name)), d(cel::derive(ps)), saved_on_ar(e.mem.on_ar), reads(e), writes(e) {
    env.boot();
    cel::LoadResult want = cel::check_load(ps);
    env.check(want == cel::LoadResult::kOk, "the model refuses " + ps.name);
    env.check(env.load_set(0, ps) == want, "load of " + ps.name + " into set 0");
    env.ring_setup(32);
    seed = cel::test_bytes(env.seed * 1000 + tag, 64);
    salt = cel::test_bytes(env.seed * 1000 + tag + 1, 64);
    verify_root = cel::test_bytes(env.seed * 1000 + tag + 2, d.lb);
    verify_salt = cel::test_bytes(env.seed * 1000 + tag + 3, 2 * d.lb);
    Bytes other = cel::test_bytes(env.seed * 1000 + tag + 4, 64);
    key = cel::keygen(ps, head(seed, 2 * d.lb));
    bystander = cel::keygen(ps, head(other, 2 * d.lb));

    // the bystander's KEYGEN runs from its own test seed
    load_seeds(other);
    env.write(CEL_REG_CTRL, env.read(CEL_REG_CTRL) | CEL_CTRL_TEST_SEEDS);
    keygen(1, bystander, "KEYGEN of the bystander key into slot 1");
    ring();
    load_seeds(seed);
    keygen(0, key, "KEYGEN into slot 0");
    env.import_pk(0, 2, key.pk, Status::kOk, "IMPORT_PK of slot 0's key into slot 2");
    ring();
    std::printf("%s in a build with %u CROSS-ID paths: t = %u, w = %u, sig_bytes %u\n", ps.name.c_str(), env.paths(),
                ps.t, ps.w, d.sig_bytes);
    record_checked = 0;
    record_aw.clear();
    env.hooks.push_back([this] { watch_cores(); });
  }
  ~EndBench() {
    env.hooks.clear();
    env.mem.on_ar = saved_on_ar;
  }

  // A job's status is decided and both paths are stopped before its record
  // is written, and the next job's first absorb comes well after that write,
  // so neither core may be busy in the cycle of a record's AW handshake or the
  // one before.
  void watch_cores() {
    Vcel_top_tb* dut = env.dut();
    bool busy0 = dut->shake_busy_o, busy1 = dut->shake1_busy_o;
    if (dut->m_axi_awvalid_o && dut->m_axi_awready_i && dut->m_axi_awid_o == 0)
      record_aw.push_back({env.cycle, busy0 || busy0_last, busy1 || busy1_last});
    busy0_last = busy0;
    busy1_last = busy1;
  }

  void load_seeds(const Bytes& seed_bytes) {
    for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
      uint32_t word_seed = 0, word_salt = 0;
      for (unsigned b = 0; b < 4; ++b) {
        word_seed |= static_cast<uint32_t>(seed_bytes[4 * j + b]) << (8 * b);
        word_salt |= static_cast<uint32_t>(salt[4 * j + b]) << (8 * b);
      }
      env.check(!env.write(CEL_REG_TEST_SEED(j), word_seed), "TEST_SEED write in TEST");
      env.check(!env.write(CEL_REG_TEST_SALT(j), word_salt), "TEST_SALT write in TEST");
    }
  }

  Bytes root() const { return head(seed, d.lb); }
  Bytes salt_of() const { return head(salt, 2 * d.lb); }

  // the read fence learns the buffers of every job posted since the last call
  void fence_reads() {
    reads.allow_posted(fenced);
    fenced = env.posted();
  }
  void ring() {
    fence_reads();
    ring_and_drain(env);
  }

  OutBuffer out_buffer(size_t used) {
    OutBuffer buf;
    buf.len = used + 9 + env.rng() % 16;
    buf.addr = env.place(Bytes(buf.len, 0xEE));
    buf.before = env.mem.read(buf.addr, buf.len);
    buf.log_from = env.mem.write_log.size();
    writes.allow(buf.addr, buf.len);
    return buf;
  }

  unsigned keygen(unsigned slot, const Key& k, const std::string& what) {
    OutBuffer buf = out_buffer(d.pk_bytes);
    Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot);
    job.pk_addr = buf.addr;
    job.pk_len = static_cast<uint32_t>(buf.len);
    Expect e = expect_status(Status::kOk, what, d.pk_bytes);
    Env* envp = &env;
    Bytes pk = k.pk;
    e.check = [envp, buf, pk, what] {
      Bytes now = envp->mem.read(buf.addr, buf.len);
      envp->check(head(now, pk.size()) == pk, what + ": public key differs from the model");
      envp->check(std::equal(now.begin() + pk.size(), now.end(), buf.before.begin() + pk.size()),
                  what + ": bytes past pk_bytes changed");
    };
    return env.post(job, e);
  }

  // A SIGN with slot 0's key (or `with`). With OK the buffer must hold the model's
  // signature and nothing past sig_bytes. Any other status reports zero
  // output bytes, and every buffer byte that the engine wrote must read zero
  // and every other one as it was. With `untouched` the engine must not have
  // written the buffer at all.
  Posted sign(unsigned slot, const Bytes& msg, uint8_t flags, Status status, const std::string& what,
              bool untouched = false, const Key* with = nullptr) {
    Posted p;
    p.buf = out_buffer(d.sig_bytes);
    Job job = plain_job(env, CEL_OP_SIGN, 0, slot);
    job.flags = flags;
    job.msg_addr = env.place(msg);
    job.msg_len = static_cast<uint32_t>(msg.size());
    job.sig_addr = p.buf.addr;
    job.sig_len = static_cast<uint32_t>(p.buf.len);
    p.msg_addr = job.msg_addr;
    p.msg_len = msg.size();
    if (flags & CEL_FLAG_VERIFY_AFTER_SIGN) reads.allow(p.buf.addr, d.sig_bytes);
    Expect e = expect_status(status, what, status == Status::kOk ? d.sig_bytes : 0);
    Env* envp = &env;
    OutBuffer buf = p.buf;
    uint32_t sig_bytes = d.sig_bytes;
    if (status == Status::kOk) {
      Bytes want = cel::sign(ps, with ? *with : key, root(), salt_of(), msg);
      e.check = [envp, buf, want, what] {
        Bytes now = envp->mem.read(buf.addr, buf.len);
        Bytes got = head(now, want.size());
        if (got != want) {
          size_t j = 0;
          while (j < want.size() && got[j] == want[j]) ++j;
          envp->error(what + ": signature differs from the model from byte " + std::to_string(j) + " of " +
                      std::to_string(want.size()));
        }
        envp->check(std::equal(now.begin() + want.size(), now.end(), buf.before.begin() + want.size()),
                    what + ": bytes past sig_bytes changed");
      };
    } else {
      e.check = [envp, buf, sig_bytes, untouched, what] { check_cleared(*envp, buf, sig_bytes, untouched, what); };
    }
    p.index = env.post(job, e);
    return p;
  }

  static void check_cleared(Env& env, const OutBuffer& buf, uint32_t sig_bytes, bool untouched,
                            const std::string& what) {
    Bytes now = env.mem.read(buf.addr, buf.len);
    std::vector<bool> written(buf.len, false);
    for (size_t j = buf.log_from; j < env.mem.write_log.size(); ++j) {
      const WriteBurst& wb = env.mem.write_log[j];
      if (wb.id != 1) continue;
      for (size_t b = 0; b < wb.data.size(); ++b) {
        uint64_t a = wb.addr + b;
        if (wb.strobe[b] && a >= buf.addr && a < buf.addr + buf.len) written[a - buf.addr] = true;
      }
    }
    size_t wrote = 0, unzeroed = 0, changed = 0, past = 0, first = buf.len;
    for (size_t j = 0; j < buf.len; ++j) {
      wrote += written[j];
      size_t* count = nullptr;
      if (j >= sig_bytes && (written[j] || now[j] != buf.before[j]))
        count = &past;
      else if (j < sig_bytes && written[j] && now[j] != 0)
        count = &unzeroed;
      else if (j < sig_bytes && !written[j] && now[j] != buf.before[j])
        count = &changed;
      if (!count) continue;
      ++*count;
      first = std::min(first, j);
    }
    std::printf("%s: the engine wrote %zu bytes of the buffer\n", what.c_str(), wrote);
    env.check(unzeroed + changed + past == 0,
              what + ": " + std::to_string(unzeroed) + " written bytes not zeroed, " + std::to_string(changed) +
                  " unwritten bytes changed and " + std::to_string(past) + " bytes past sig_bytes touched, the first at " +
                  std::to_string(first));
    env.check(!untouched || wrote == 0, what + ": the engine wrote " + std::to_string(wrote) +
                                            " bytes of a buffer it should not have touched");
  }

  // a signature of msg by slot 0's key that VERIFY jobs check
  Bytes verify_signature(const Bytes& msg) { return cel::sign(ps, key, verify_root, verify_salt, msg); }

  unsigned verify(unsigned slot, const Bytes& msg, const Bytes& sig, const std::string& what,
                  uint32_t sig_len = UINT32_MAX) {
    Status want = sig_len == UINT32_MAX || sig_len == sig.size() ? cel::verify(ps, key.pk, msg, sig) : Status::kInvalid;
    return env.verify_job(0, slot, msg, sig, want, what, sig_len);
  }

  // a fresh valid VERIFY under slot 0's key
  unsigned valid_verify(unsigned slot, uint64_t tag, const std::string& what) {
    Bytes msg = cel::test_bytes(tag, 20 + tag % 50);
    Bytes sig = verify_signature(msg);
    env.check(cel::verify(ps, key.pk, msg, sig) == Status::kOk, what + ": the model rejects its own signature");
    return env.verify_job(0, slot, msg, sig, Status::kOk, what);
  }

  // the checks after a ring has drained; with `cores` the records were
  // written under the default bus timing, so the cores are checked at each
  void expect_quiet(uint32_t slots, const std::string& what, bool cores = true) {
    for (; record_checked < record_aw.size(); ++record_checked) {
      const RecordAw& r = record_aw[record_checked];
      if (cores && (r.busy0 || r.busy1))
        env.error(what + ": core " + std::string(r.busy0 ? "0" : "") + (r.busy0 && r.busy1 ? " and " : "") +
                  (r.busy1 ? "1" : "") + " busy at the completion AW of cycle " + std::to_string(r.cycle));
    }
    env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 3000, what + ": STATUS.IDLE");
    env.check(!(env.read(CEL_REG_RUNNING) & CEL_RUNNING_ACTIVE), what + ": RUNNING shows a job with the ring drained");
    env.check(!env.dut()->shake_busy_o && !env.dut()->shake1_busy_o, what + ": a SHAKE core busy with the engine idle");
    uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
    env.check(alarm == 0 && !env.dut()->alarm_o, what + ": ALARM_CAUSE " + hex32(alarm));
    uint32_t valid = env.read(CEL_REG_SLOT_VALID);
    env.check(valid == slots, what + ": SLOT_VALID " + hex32(valid) + ", expected " + hex32(slots));
    env.check(env.mem.reads_outstanding() == 0 && env.mem.writes_unanswered(1) == 0,
              what + ": bursts outstanding with the ring drained");
  }
};

// A signature of slot 0's key, with no secret of the test's own tree, whose
// layout has a field that the rule accepts
struct Target {
  Bytes msg, sig;
  Field field;
};

Target find_field(EndBench& b, uint64_t tag, size_t len, const std::function<bool(const Field&)>& rule,
                  const std::string& what) {
  b.env.listen_for_secrets(false);
  for (unsigned k = 0; k < 600; ++k) {
    Bytes msg = cel::test_bytes(tag + k, len + k % 5);
    Bytes sig = b.verify_signature(msg);
    for (const Field& f : cel::layout(b.ps, sig)) {
      if (!rule(f)) continue;
      b.env.listen_for_secrets(true);
      b.verify_signature(msg);
      return {msg, sig, f};
    }
  }
  b.env.listen_for_secrets(true);
  throw Fatal("no message of the test gives a signature with " + what + " on " + b.ps.name);
}

std::function<bool(const Field&)> field_in(FieldKind kind, unsigned round) {
  return [kind, round](const Field& f) { return f.kind == kind && f.round == round; };
}

std::function<bool(const Field&)> field_of_parity(FieldKind kind, unsigned parity) {
  return [kind, parity](const Field& f) { return f.kind == kind && f.round % 2 == parity; };
}

std::string test_name(const std::string& prefix, const std::string& set) {
  std::string name = prefix + "_" + set;
  std::replace(name.begin(), name.end(), '-', '_');
  return name;
}

// The hand-over figure of back-to-back VERIFY jobs under one key, from the
// AW handshake of the first one's record to the next first absorb on either
// core
void check_hand_over(Env& env, const Completion& first, const Completion& next, const std::string& what) {
  const uint64_t kHandOver = 300;
  uint64_t rise = env.first_busy_rise(first.aw_cycle);
  if (rise >= next.aw_cycle) {
    env.error("no SHAKE busy rise between the " + what + " and the VERIFY behind it");
    return;
  }
  std::printf("hand-over after the %s: %" PRIu64 " cycles\n", what.c_str(), rise - first.aw_cycle);
  env.check(rise - first.aw_cycle <= kHandOver,
            "hand-over of " + std::to_string(rise - first.aw_cycle) + " cycles after the " + what);
}

// MALFORMED AND CHANGED VERIFY SWEEP

struct BadVerify {
  std::string name;
  Bytes msg, sig;
  uint32_t sig_len = UINT32_MAX;
};

// Malformed signatures (an entry out of range, a set padding bit or a
// non-zero tail byte) in rounds of both parities from the first pair to the
// last round, and changed ones that are read to the end (cmt_1, a seed node,
// a Merkle node, the header), plus one of the wrong length, which reads
// nothing. Each is followed back to back in the ring by a valid VERIFY and a
// SIGN under the same key, and every status, output byte and completion must
// be the model's.
std::vector<BadVerify> bad_verifies(EndBench& b) {
  const ParamSet& ps = b.ps;
  const Derived& d = b.d;
  unsigned t = ps.t, mid = (t / 2) & ~1u;
  std::vector<BadVerify> out;
  uint64_t tag = b.env.seed * 100000 + 7000;
  auto take = [&](const std::string& name, const std::function<bool(const Field&)>& rule,
                  const std::function<void(Bytes&, const Field&)>& change) {
    Target target = find_field(b, tag, 40, rule, name);
    tag += 1000;
    BadVerify bad{name, target.msg, target.sig};
    change(bad.sig, target.field);
    out.push_back(bad);
  };
  auto y_is_p = [&](unsigned element) {
    return [&ps, &d, element](Bytes& sig, const Field& f) { cel::set_element(sig, f.offset, element, d.wp, ps.p); };
  };
  auto v_is_z = [&](unsigned element) {
    return [&ps, &d, element](Bytes& sig, const Field& f) { cel::set_element(sig, f.offset, element, d.wz, ps.z); };
  };
  auto flip = [](size_t byte, unsigned bit) {
    return [byte, bit](Bytes& sig, const Field& f) { cel::flip_bit(sig, f.offset + byte, bit); };
  };

  // an entry out of range or a set padding bit, where a round stops the parse
  take("y[0][0] equal to p", field_in(FieldKind::kY, 0), y_is_p(0));
  take("y[1][n-1] equal to p", field_in(FieldKind::kY, 1), y_is_p(ps.n - 1));
  take("v[2][0] equal to z", field_in(FieldKind::kV, 2), v_is_z(0));
  take("v[3][nv-1] equal to z", field_in(FieldKind::kV, 3), v_is_z(d.nv - 1));
  if (ps.n * d.wp < 8 * d.y_bytes)
    take("padding bit of y[" + std::to_string(mid) + "] set", field_in(FieldKind::kY, mid), flip(d.y_bytes - 1, 7));
  else
    take("y[" + std::to_string(mid) + "][n/2] equal to p", field_in(FieldKind::kY, mid), y_is_p(ps.n / 2));
  if (d.nv * d.wz < 8 * d.v_bytes)
    take("padding bit of v[" + std::to_string(mid + 1) + "] set", field_in(FieldKind::kV, mid + 1),
         flip(d.v_bytes - 1, 7));
  else
    take("v[" + std::to_string(mid + 1) + "][nv/2] equal to z", field_in(FieldKind::kV, mid + 1), v_is_z(d.nv / 2));
  take("y[" + std::to_string(t - 2) + "][n-1] equal to p", field_in(FieldKind::kY, t - 2), y_is_p(ps.n - 1));
  take("v[" + std::to_string(t - 1) + "][0] equal to z, in the last round", field_in(FieldKind::kV, t - 1), v_is_z(0));

  // changed bytes that parse, so the job runs to its compare
  take("cmt_1 of an odd round flipped", field_of_parity(FieldKind::kCmt1, 1), flip(3, 2));
  take("seed node of an odd round flipped", field_of_parity(FieldKind::kSeedNode, 1), flip(0, 0));
  take("Merkle node of an even round flipped", field_of_parity(FieldKind::kMerkleNode, 0), flip(d.lb, 5));
  if (d.nodes_max * 3 * d.lb > 0 && ps.tree == cel::TreeShape::kTruncated)
    take("last tail byte set", [](const Field& f) { return f.kind == FieldKind::kTail; },
         [](Bytes& sig, const Field& f) { sig[f.offset + f.length - 1] = 0x80; });
  else
    take("salt flipped", field_in(FieldKind::kSalt, 0), flip(5, 1));
  take("dig_chall2 flipped", field_in(FieldKind::kDigChall2, 0), flip(0, 6));
  {
    Target target = find_field(b, tag, 40, field_in(FieldKind::kSalt, 0), "a salt");
    BadVerify bad{"sig_len one below sig_bytes", target.msg, target.sig, d.sig_bytes - 1};
    out.push_back(bad);
  }
  return out;
}

void malformed_sweep(Env& env, const std::string& set) {
  EndBench b(env, set, 11);
  std::vector<BadVerify> cases = bad_verifies(b);
  const unsigned kBatch = 3;
  unsigned batch = 0;
  for (unsigned j = 0; j < cases.size(); ++j) {
    const BadVerify& c = cases[j];
    std::string what = "VERIFY with " + c.name;
    Status want = c.sig_len == UINT32_MAX ? cel::verify(b.ps, b.key.pk, c.msg, c.sig) : Status::kInvalid;
    std::printf("%s: model says %s\n", what.c_str(), cel::status_name(want));
    env.check(want == Status::kInvalid, what + ": the model does not reject it");
    b.verify(0, c.msg, c.sig, what, c.sig_len);
    b.valid_verify(0, env.seed * 100000 + 500 + j, "valid VERIFY after the " + what);
    uint8_t flags = j % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0;
    b.sign(0, cel::test_bytes(env.seed * 100000 + 600 + j, 30 + 7 * j), flags, Status::kOk,
           std::string("SIGN") + (flags ? " with verify after sign" : "") + " after the " + what);
    if (++batch == kBatch || j + 1 == cases.size()) {
      size_t before = env.completions.size();
      uint64_t start = env.cycle;
      b.ring();
      std::printf("%u cases in %" PRIu64 " cycles\n", batch, env.cycle - start);
      env.check(env.completions.size() == before + 3 * batch, "one completion per job");
      for (unsigned k = 0; k < batch && before + 3 * k + 1 < env.completions.size(); ++k)
        check_hand_over(env, env.completions[before + 3 * k], env.completions[before + 3 * k + 1],
                        "VERIFY with " + cases[j + 1 - batch + k].name);
      b.expect_quiet(0x7u, what);
      batch = 0;
    }
  }
}

// ABORT SWEEP

struct AbortPoint {
  Phase phase;
  unsigned percent;  // of the phase's length in the reference run
};

// A SIGN with verify after sign on slot 0, aborted at a spread of points in
// each phase. The points are taken from the landmarks of the running job and
// the phase lengths of a reference run of the same job. The aborted SIGN must
// end ABORTED with zero output bytes and every byte it wrote zeroed, slot 0
// must be zeroized (a SIGN on it right behind ends KEY_POLICY) and slots 1
// and 2 kept, with no alarm. A KEYGEN into slot 0, a SIGN and a VERIFY behind
// it in the same ring must then give the model's results.
void abort_sweep(Env& env, const std::string& set) {
  EndBench b(env, set, 21);
  SignTracker track(env);
  Bytes msg = cel::test_bytes(env.seed * 100000 + 2100, 150);

  // reference run, behind a VERIFY of the same key as every aborted SIGN is
  b.valid_verify(2, env.seed * 100000 + 2000, "VERIFY before the reference SIGN");
  b.ring();
  Posted ref = b.sign(0, msg, CEL_FLAG_VERIFY_AFTER_SIGN, Status::kOk, "reference SIGN with verify after sign");
  b.fence_reads();
  track.arm(ref.msg_addr, ref.msg_len, ref.buf.addr, ref.buf.len);
  env.doorbell();
  env.drain();
  track.disarm();
  SignMarks m = track.marks;
  uint64_t done = env.completions.back().aw_cycle;
  auto rel = [&](uint64_t c) { return c ? static_cast<int64_t>(c - m.doorbell) : -1; };
  std::printf("reference SIGN: loops at");
  for (size_t j = 0; j < m.loop_rise.size(); ++j)
    std::printf(" %" PRId64 "-%" PRId64, rel(m.loop_rise[j]), j < m.loop_fall.size() ? rel(m.loop_fall[j]) : -1);
  std::printf(", message read %" PRId64 ", first signature write %" PRId64 ", read-back %" PRId64 ", path write %" PRId64
              ", completion %" PRId64 " cycles after the doorbell\n",
              rel(m.msg_ar), rel(m.sig_aw), rel(m.sig_ar), rel(m.path_aw), rel(done));
  if (m.loop_rise.size() < 2 || m.loop_fall.size() < 2 || !m.msg_ar || !m.sig_aw || !m.sig_ar || !m.path_aw)
    throw Fatal("the reference SIGN did not show every landmark");
  env.check(m.loop_fall[0] < m.msg_ar && m.msg_ar < m.loop_rise[1], "the message is read between the round loops");
  env.check(m.loop_fall[1] < m.sig_aw && m.sig_aw < m.sig_ar, "the signature is written after the second loop");
  uint64_t length[5] = {m.loop_rise[0] - m.doorbell, m.loop_fall[0] - m.loop_rise[0], m.loop_fall[1] - m.loop_rise[1],
                        m.sig_ar - m.loop_fall[1], m.path_aw - m.sig_ar};

  const AbortPoint points[] = {
      {Phase::kSetup, 25},           {Phase::kSetup, 70},           {Phase::kFirstLoop, 3},
      {Phase::kFirstLoop, 30},       {Phase::kFirstLoop, 55},       {Phase::kFirstLoop, 80},
      {Phase::kFirstLoop, 97},       {Phase::kSecondLoop, 10},      {Phase::kSecondLoop, 50},
      {Phase::kSecondLoop, 90},      {Phase::kTreeOutput, 10},      {Phase::kTreeOutput, 50},
      {Phase::kTreeOutput, 90},      {Phase::kVerifyAfterSign, 10}, {Phase::kVerifyAfterSign, 50},
      {Phase::kVerifyAfterSign, 90},
  };
  unsigned n = 0;
  for (const AbortPoint& point : points) {
    uint64_t offset = length[static_cast<unsigned>(point.phase)] * point.percent / 100;
    std::string what = std::string("SIGN aborted in its ") + phase_name(point.phase) + ", " +
                       std::to_string(offset) + " cycles (" + std::to_string(point.percent) + "%) in";
    Posted victim = b.sign(0, msg, CEL_FLAG_VERIFY_AFTER_SIGN, Status::kAborted, what);
    b.sign(0, cel::test_bytes(env.seed * 100000 + 2200 + n, 60), 0, Status::kKeyPolicy,
           "SIGN on the zeroized slot after the " + what, true);
    b.keygen(0, b.key, "KEYGEN into slot 0 after the " + what);
    uint8_t flags = n % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0;
    b.sign(0, cel::test_bytes(env.seed * 100000 + 2300 + n, 90 + n), flags, Status::kOk,
           std::string("SIGN") + (flags ? " with verify after sign" : "") + " after the " + what);
    b.valid_verify(2, env.seed * 100000 + 2400 + n, "VERIFY after the " + what);
    b.fence_reads();

    track.arm(victim.msg_addr, victim.msg_len, victim.buf.addr, victim.buf.len);
    env.doorbell();
    env.wait_until(
        [&] {
          uint64_t start = track.start_of(point.phase);
          return start && env.cycle >= start + offset;
        },
        400000, what + ": the aim");
    Phase at = track.phase();
    env.check(at == point.phase, what + ": the SIGN is in its " + phase_name(at) + " at the aim");
    env.check(job_running(env, victim.index), what + ": the SIGN is not running at the abort");
    unsigned reads = env.mem.reads_outstanding(), writes = env.mem.writes_unanswered(1);
    uint64_t abort_cycle = env.cycle;
    env.write(CEL_REG_ABORT, victim.index & CEL_RING_IDX_MASK);
    std::printf("%s: ABORT written %" PRIu64 " cycles after the doorbell, %u reads and %u writes outstanding\n",
                what.c_str(), abort_cycle - track.marks.doorbell, reads, writes);
    env.drain();
    track.disarm();
    b.expect_quiet(0x7u, what);
    ++n;
  }
  std::printf("aborts: %u\n", n);
}

// BUS ERROR SWEEP

struct BusErrorCase {
  std::string name;
  bool sign;         // the failing job is a SIGN on slot 0, otherwise a VERIFY
  uint8_t flags;     // of the SIGN
  bool read;         // the error is on a read beat, otherwise on a write beat
  bool in_message;   // the beat is one of the message, otherwise of the signature buffer
  size_t offset;     // byte in the failing beat
  uint8_t resp;      // 2 SLVERR, 3 DECERR
  bool at_path;      // the rule is armed once verify after sign reads the signature back
};

// SLVERR and DECERR on a beat of the message read, the signature read-back
// of verify after sign, the signature writes and the path write of a SIGN,
// and on the header, message and body reads of a VERIFY. The failing job must
// end BUS_ERROR with zero output bytes. A SIGN must leave every byte it wrote
// zeroed (nothing written when the message read failed) and keep its slot.
// Behind a failing SIGN come a SIGN on the same slot and a VERIFY, behind a
// failing VERIFY a VERIFY and a SIGN, all with the model's results.
std::vector<BusErrorCase> bus_error_cases(EndBench& b, const Bytes& sig_ref, const Bytes& verify_sig,
                                          size_t msg_len) {
  const ParamSet& ps = b.ps;
  const Derived& d = b.d;
  auto body_offset = [&](const Bytes& sig, unsigned parity, bool late) {
    std::vector<Field> ys;
    for (const Field& f : cel::layout(ps, sig))
      if (f.kind == FieldKind::kY && f.round % 2 == parity) ys.push_back(f);
    if (ys.empty()) throw Fatal("the signature has no unrevealed round of parity " + std::to_string(parity));
    const Field& f = late ? ys.back() : ys.front();
    return std::make_pair(f.offset + f.length / 2, f.round);
  };
  auto round_name = [](std::pair<size_t, unsigned> at) { return " (round " + std::to_string(at.second) + ")"; };
  size_t seed_offset = 0;
  for (const Field& f : cel::layout(ps, sig_ref))
    if (f.kind == FieldKind::kSeedNode) {
      seed_offset = f.offset;
      break;
    }
  if (!seed_offset) throw Fatal("the reference signature has no seed node");
  const uint8_t vas = CEL_FLAG_VERIFY_AFTER_SIGN;
  auto early_odd = body_offset(sig_ref, 1, false), late_even = body_offset(sig_ref, 0, true);
  auto v_early_even = body_offset(verify_sig, 0, false), v_mid_odd = body_offset(verify_sig, 1, true);
  return {
      {"SLVERR on the first beat of a SIGN's message", true, vas, true, true, 0, 2, false},
      {"SLVERR in the middle of a SIGN's message", true, 0, true, true, msg_len / 2, 2, false},
      {"DECERR on the last beat of a SIGN's message", true, vas, true, true, msg_len - 1, 3, false},
      {"SLVERR on the header beat of the read-back", true, vas, true, false, 8, 2, false},
      {"SLVERR in the body of the read-back" + round_name(early_odd), true, vas, true, false, early_odd.first, 2, false},
      {"SLVERR on the last beat of the read-back", true, vas, true, false, d.sig_bytes - 1, 2, false},
      {"SLVERR on the first signature write beat", true, 0, false, false, 0, 2, false},
      {"SLVERR on a signature write" + round_name(early_odd), true, vas, false, false, early_odd.first, 2, false},
      {"DECERR on a signature write" + round_name(late_even), true, 0, false, false, late_even.first, 3, false},
      {"SLVERR on the last signature write beat", true, vas, false, false, d.sig_bytes - 1, 2, false},
      {"SLVERR on the path write", true, vas, false, false, seed_offset, 2, true},
      {"SLVERR on the first beat of a VERIFY's signature", false, 0, true, false, 0, 2, false},
      {"SLVERR in the middle of a VERIFY's message", false, 0, true, true, msg_len / 2, 2, false},
      {"SLVERR in a VERIFY's body" + round_name(v_early_even), false, 0, true, false, v_early_even.first, 2, false},
      {"DECERR in a VERIFY's body" + round_name(v_mid_odd), false, 0, true, false, v_mid_odd.first, 3, false},
      {"SLVERR on the last beat of a VERIFY's signature", false, 0, true, false, d.sig_bytes - 1, 2, false},
  };
}

void bus_error_sweep(Env& env, const std::string& set) {
  EndBench b(env, set, 31);
  SignTracker track(env);
  const size_t kMsgLen = 300;
  Bytes msg = cel::test_bytes(env.seed * 100000 + 3100, kMsgLen);
  Bytes sig_ref = cel::sign(b.ps, b.key, b.root(), b.salt_of(), msg);
  Bytes verify_sig = b.verify_signature(msg);
  std::vector<BusErrorCase> cases = bus_error_cases(b, sig_ref, verify_sig, kMsgLen);

  unsigned n = 0;
  for (const BusErrorCase& c : cases) {
    std::string what = (c.sign ? std::string(c.flags ? "SIGN with verify after sign" : "SIGN") : "VERIFY") +
                       " with " + c.name;
    uint64_t buf_addr = 0, msg_addr = 0;
    size_t buf_len = 0;
    unsigned index = 0;
    if (c.sign) {
      // the buffer is untouched only when the message read failed
      Posted p = b.sign(0, msg, c.flags, Status::kBusError, what, c.read && c.in_message);
      buf_addr = p.buf.addr;
      buf_len = p.buf.len;
      msg_addr = p.msg_addr;
      index = p.index;
    } else {
      index = env.verify_job(0, 0, msg, verify_sig, Status::kBusError, what);
      buf_addr = desc_field(env, index, CEL_DESC_SIG_ADDR, 8);
      buf_len = b.d.sig_bytes;
      msg_addr = desc_field(env, index, CEL_DESC_MSG_ADDR, 8);
    }
    uint64_t byte = (c.in_message ? msg_addr : buf_addr) + c.offset;
    ErrorRule rule{c.read, byte & ~7ull, (byte & ~7ull) + 8, c.resp, 1};
    if (c.sign) {
      uint8_t flags = n % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0;
      b.sign(0, cel::test_bytes(env.seed * 100000 + 3200 + n, 50 + n), flags, Status::kOk,
             std::string("SIGN") + (flags ? " with verify after sign" : "") + " after the " + what);
      b.valid_verify(0, env.seed * 100000 + 3300 + n, "VERIFY after the " + what);
    } else {
      b.valid_verify(0, env.seed * 100000 + 3300 + n, "VERIFY after the " + what);
      uint8_t flags = n % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0;
      b.sign(0, cel::test_bytes(env.seed * 100000 + 3200 + n, 50 + n), flags, Status::kOk,
             std::string("SIGN") + (flags ? " with verify after sign" : "") + " after the " + what);
    }
    b.fence_reads();

    env.mem.errors.clear();
    if (!c.at_path) env.mem.errors.push_back(rule);
    track.arm(msg_addr, kMsgLen, buf_addr, buf_len);
    bool armed = !c.at_path;
    env.hooks.push_back([&] {
      if (!armed && track.marks.sig_ar) {
        env.mem.errors.push_back(rule);
        armed = true;
      }
    });
    uint64_t start = env.cycle;
    size_t before = env.completions.size();
    env.doorbell();
    try {
      env.drain();
    } catch (...) {
      env.hooks.pop_back();
      throw;
    }
    env.hooks.pop_back();
    track.disarm();
    if (!c.sign && before + 1 < env.completions.size())
      check_hand_over(env, env.completions[before], env.completions[before + 1], what);
    env.check(armed && !env.mem.errors.empty() && env.mem.errors.back().remaining == 0,
              what + ": the failing beat was never " + (c.read ? "read" : "written"));
    env.mem.errors.clear();
    std::printf("%s: failing beat at %s, three jobs in %" PRIu64 " cycles\n", what.c_str(),
                hex_addr(rule.lo).c_str(), env.cycle - start);
    b.expect_quiet(0x7u, what);
    ++n;
  }
}

// RANDOM ENDS

// Bus timing of one random case. Profile 0 is the testbench default.
void bus_profile(Env& env, unsigned profile) {
  AxiConfig& cfg = env.mem.cfg;
  cfg.read_latency = 20;
  cfg.write_latency = 6;
  cfg.read_jitter = 0;
  cfg.ar_ready_pct = cfg.aw_ready_pct = cfg.w_ready_pct = 100;
  cfg.r_valid_pct = cfg.b_valid_pct = 100;
  cfg.interleave = false;
  switch (profile) {
    case 1:
      cfg.read_latency = 60;
      cfg.read_jitter = 80;
      cfg.r_valid_pct = 50;
      cfg.interleave = true;
      break;
    case 2:
      cfg.write_latency = 50;
      cfg.b_valid_pct = 40;
      cfg.w_ready_pct = 50;
      cfg.aw_ready_pct = 60;
      break;
    case 3:
      cfg.ar_ready_pct = 40;
      cfg.r_valid_pct = 30;
      cfg.w_ready_pct = 70;
      break;
    default: break;
  }
}

enum class EndKind { kAbortSign, kAbortVerify, kMalformed, kReadError, kWriteError, kRejected };

const char* end_name(EndKind k) {
  switch (k) {
    case EndKind::kAbortSign: return "aborted SIGN";
    case EndKind::kAbortVerify: return "aborted VERIFY";
    case EndKind::kMalformed: return "malformed VERIFY";
    case EndKind::kReadError: return "read bus error";
    case EndKind::kWriteError: return "write bus error";
    case EndKind::kRejected: return "rejected verify after sign";
  }
  return "?";
}

// Twelve job ends drawn from the test's seed, two of each kind: a SIGN
// with verify after sign aborted at a random point of a random phase, a
// VERIFY aborted at a random cycle, a VERIFY with a random entry of an
// unrevealed round out of range, SLVERR on a random read beat of a SIGN or a
// VERIFY, SLVERR on a random signature write beat, and a verify after sign
// that rejects because host memory changes one entry of an unrevealed round
// (out of range, so its parse stops early) or a cmt_1 byte once the read-back
// starts. Each case runs under one of four bus timings and is followed by a
// SIGN and a VERIFY, after a KEYGEN into slot 0 where the end zeroized it.
void random_ends(Env& env, const std::string& set) {
  EndBench b(env, set, 41);
  SignTracker track(env);
  const ParamSet& ps = b.ps;
  const Derived& d = b.d;

  // reference runs for the aims, under the default bus
  Bytes msg = cel::test_bytes(env.seed * 100000 + 4100, 120);
  Posted ref = b.sign(0, msg, CEL_FLAG_VERIFY_AFTER_SIGN, Status::kOk, "reference SIGN with verify after sign");
  b.fence_reads();
  track.arm(ref.msg_addr, ref.msg_len, ref.buf.addr, ref.buf.len);
  env.doorbell();
  env.drain();
  track.disarm();
  SignMarks m = track.marks;
  if (m.loop_rise.size() < 2 || m.loop_fall.size() < 2 || !m.sig_ar || !m.path_aw)
    throw Fatal("the reference SIGN did not show every landmark");
  uint64_t length[5] = {m.loop_rise[0] - m.doorbell, m.loop_fall[0] - m.loop_rise[0], m.loop_fall[1] - m.loop_rise[1],
                        m.sig_ar - m.loop_fall[1], m.path_aw - m.sig_ar};
  Bytes verify_msg = cel::test_bytes(env.seed * 100000 + 4101, 200);
  Bytes verify_sig = b.verify_signature(verify_msg);
  uint64_t start = env.cycle;
  env.verify_job(0, 0, verify_msg, verify_sig, Status::kOk, "reference VERIFY");
  b.ring();
  uint64_t verify_length = env.completions.back().aw_cycle - start;
  Bytes sig_ref = cel::sign(ps, b.key, b.root(), b.salt_of(), msg);

  // unrevealed rounds of the two signatures, for the entries the cases change
  auto unrevealed = [&](const Bytes& sig, FieldKind kind) {
    std::vector<Field> out;
    for (const Field& f : cel::layout(ps, sig))
      if (f.kind == kind) out.push_back(f);
    return out;
  };
  std::vector<Field> ref_y = unrevealed(sig_ref, FieldKind::kY), ref_cmt1 = unrevealed(sig_ref, FieldKind::kCmt1);
  if (ref_y.empty() || ref_cmt1.empty()) throw Fatal("the reference signature has no unrevealed round");

  std::vector<EndKind> kinds;
  for (unsigned j = 0; j < 2; ++j)
    for (EndKind k : {EndKind::kAbortSign, EndKind::kAbortVerify, EndKind::kMalformed, EndKind::kReadError,
                      EndKind::kWriteError, EndKind::kRejected})
      kinds.push_back(k);
  std::shuffle(kinds.begin(), kinds.end(), env.rng);

  unsigned n = 0;
  for (EndKind kind : kinds) {
    unsigned profile = static_cast<unsigned>(env.rng() % 4);
    std::string what = std::string(end_name(kind)) + " " + std::to_string(n) + " (bus timing " +
                       std::to_string(profile) + ")";
    bool zeroizes = kind == EndKind::kAbortSign || kind == EndKind::kRejected;
    bool sign_victim = kind == EndKind::kAbortSign || kind == EndKind::kWriteError || kind == EndKind::kRejected ||
                       (kind == EndKind::kReadError && env.rng() % 2);
    Posted victim;
    ErrorRule rule{true, 0, 0, 2, 1};
    bool with_rule = false;
    Bytes bad_sig;
    Phase phase = Phase::kSetup;
    uint64_t offset = 0;
    std::function<void()> on_read_back;

    if (kind == EndKind::kMalformed) {
      bad_sig = verify_sig;
      std::vector<Field> fields = unrevealed(bad_sig, env.rng() % 2 ? FieldKind::kY : FieldKind::kV);
      const Field& f = fields[env.rng() % fields.size()];
      bool y = f.kind == FieldKind::kY;
      unsigned element = static_cast<unsigned>(env.rng() % (y ? ps.n : d.nv));
      cel::set_element(bad_sig, f.offset, element, y ? d.wp : d.wz, y ? ps.p : ps.z);
      what += ": " + std::string(y ? "y[" : "v[") + std::to_string(f.round) + "][" + std::to_string(element) + "]" +
              " out of range";
      env.check(cel::verify(ps, b.key.pk, verify_msg, bad_sig) == Status::kInvalid, what + ": the model accepts it");
      victim.index = env.verify_job(0, 0, verify_msg, bad_sig, Status::kInvalid, what);
    } else if (!sign_victim) {
      Status status = kind == EndKind::kAbortVerify ? Status::kAborted : Status::kBusError;
      victim.index = env.verify_job(0, 0, verify_msg, verify_sig, status, what);
      victim.buf.addr = desc_field(env, victim.index, CEL_DESC_SIG_ADDR, 8);
      victim.msg_addr = desc_field(env, victim.index, CEL_DESC_MSG_ADDR, 8);
      victim.msg_len = verify_msg.size();
    } else {
      Status status = kind == EndKind::kAbortSign ? Status::kAborted
                      : kind == EndKind::kRejected ? Status::kFault
                                                   : Status::kBusError;
      bool in_message = kind == EndKind::kReadError && env.rng() % 2;
      victim = b.sign(0, msg, CEL_FLAG_VERIFY_AFTER_SIGN, status, what, in_message);
      if (in_message) {
        uint64_t byte = victim.msg_addr + env.rng() % msg.size();
        rule = {true, byte & ~7ull, (byte & ~7ull) + 8, 2, 1};
        with_rule = true;
        what += ": message beat " + std::to_string((byte - victim.msg_addr) / 8);
      }
    }
    if (kind == EndKind::kReadError && !with_rule) {
      uint64_t byte = victim.buf.addr + env.rng() % d.sig_bytes;
      rule = {true, byte & ~7ull, (byte & ~7ull) + 8, 2, 1};
      with_rule = true;
      what += ": signature beat " + std::to_string((byte - victim.buf.addr) / 8);
    }
    if (kind == EndKind::kWriteError) {
      uint64_t byte = victim.buf.addr + env.rng() % d.sig_bytes;
      rule = {false, byte & ~7ull, (byte & ~7ull) + 8, 2, 1};
      with_rule = true;
      what += ": signature beat " + std::to_string((byte - victim.buf.addr) / 8);
    }
    if (kind == EndKind::kAbortSign) {
      phase = static_cast<Phase>(env.rng() % 5);
      unsigned percent = (phase == Phase::kSetup ? 25 : 5) + static_cast<unsigned>(env.rng() % 61);
      offset = length[static_cast<unsigned>(phase)] * percent / 100;
      what += ": " + std::string(phase_name(phase)) + ", " + std::to_string(percent) + "%";
    }
    if (kind == EndKind::kAbortVerify) {
      offset = 100 + env.rng() % (verify_length * 8 / 10 - 100);
      what += ": " + std::to_string(offset) + " cycles after the doorbell";
    }
    if (kind == EndKind::kRejected) {
      bool early = env.rng() % 2;
      const Field& f = early ? ref_y[env.rng() % ref_y.size()] : ref_cmt1[env.rng() % ref_cmt1.size()];
      uint64_t at = victim.buf.addr + f.offset;
      what += early ? ": y[" + std::to_string(f.round) + "][0] set to p in host memory"
                    : ": cmt_1[" + std::to_string(f.round) + "] changed in host memory";
      Env* envp = &env;
      on_read_back = [envp, at, early, &ps, &d] {
        Bytes field = envp->mem.read(at, 8);
        if (early)
          cel::set_element(field, 0, 0, d.wp, ps.p);
        else
          field[0] ^= 0x10;
        envp->mem.write(at, field);
      };
    }

    // what follows the end in the same ring
    if (zeroizes) {
      b.sign(0, cel::test_bytes(env.seed * 100000 + 4200 + n, 40), 0, Status::kKeyPolicy,
             "SIGN on the zeroized slot after the " + what, true);
      b.keygen(0, b.key, "KEYGEN into slot 0 after the " + what);
    }
    uint8_t flags = env.rng() % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0;
    b.sign(0, cel::test_bytes(env.seed * 100000 + 4300 + n, 20 + env.rng() % 150), flags, Status::kOk,
           std::string("SIGN") + (flags ? " with verify after sign" : "") + " after the " + what);
    b.valid_verify(2, env.seed * 100000 + 4400 + n, "VERIFY after the " + what);
    b.fence_reads();

    std::printf("case %s\n", what.c_str());
    bus_profile(env, profile);
    env.mem.errors.clear();
    if (with_rule) env.mem.errors.push_back(rule);
    track.arm(victim.msg_addr, victim.msg_len, victim.buf.addr, sign_victim ? d.sig_bytes : 0);
    bool changed = false;
    env.hooks.push_back([&] {
      if (on_read_back && !changed && track.marks.sig_ar) {
        on_read_back();
        changed = true;
      }
    });
    try {
      env.doorbell();
      if (kind == EndKind::kAbortSign || kind == EndKind::kAbortVerify) {
        // a slow bus can hold the descriptor back, so the setup and a VERIFY
        // are aimed from the cycle RUNNING shows the job
        uint64_t running = 0;
        if (kind == EndKind::kAbortVerify || phase == Phase::kSetup) {
          env.wait_until([&] { return job_running(env, victim.index); }, 20000, what + ": the job to start");
          running = env.cycle;
        }
        env.wait_until(
            [&] {
              uint64_t from = running ? running : track.start_of(phase);
              return from && env.cycle >= from + offset;
            },
            400000, what + ": the aim");
        if (kind == EndKind::kAbortSign)
          std::printf("%s: in its %s at the abort\n", what.c_str(), phase_name(track.phase()));
        env.check(job_running(env, victim.index), what + ": the job is not running at the abort");
        env.write(CEL_REG_ABORT, victim.index & CEL_RING_IDX_MASK);
      }
      env.drain();
    } catch (...) {
      env.hooks.pop_back();
      throw;
    }
    env.hooks.pop_back();
    track.disarm();
    bus_profile(env, 0);
    if (with_rule)
      env.check(!env.mem.errors.empty() && env.mem.errors.back().remaining == 0,
                what + ": the failing beat was never " + (rule.read ? "read" : "written"));
    env.mem.errors.clear();
    env.check(!on_read_back || changed, what + ": the read-back never started");
    if (kind == EndKind::kRejected) {
      uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
      env.check(cause == CEL_ALARM_VERIFY_REJECT, what + ": ALARM_CAUSE " + hex32(cause) + ", expected VERIFY_REJECT");
      env.write(CEL_REG_ALARM_CAUSE, cause);
      env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
    }
    b.expect_quiet(0x7u, what, profile == 0);
    ++n;
  }
}

// ENDS BETWEEN A PRESIGN AND ITS SIGN

// A PRESIGN on slot 0, then a VERIFY of slot 2 that ends early or with an
// error, a valid VERIFY and a SIGN with use presign, back to back in one
// ring. The quiet stop of the VERIFY must leave the parked commitments alone,
// so the SIGN gives the model's signature (with verify after sign every other
// time). A VERIFY that ends INVALID or BUS_ERROR keeps the presign, and an
// aborted one discards it, so that SIGN then ends NO_PRESIGN and writes
// nothing. The presign is gone after each ring.
void presign_ends(Env& env, const std::string& set) {
  EndBench b(env, set, 51);
  const ParamSet& ps = b.ps;
  const Derived& d = b.d;
  uint64_t tag = env.seed * 100000 + 5000;
  Bytes verify_msg = cel::test_bytes(tag, 150);
  Bytes verify_sig = b.verify_signature(verify_msg);
  Target early = find_field(b, tag + 100, 40, field_in(FieldKind::kY, 0), "an unrevealed round 0");
  Target last = find_field(b, tag + 200, 40, field_in(FieldKind::kV, ps.t - 1), "an unrevealed last round");
  Target odd = find_field(b, tag + 300, 40, field_of_parity(FieldKind::kCmt1, 1), "an unrevealed odd round");
  cel::set_element(early.sig, early.field.offset, 0, d.wp, ps.p);
  cel::set_element(last.sig, last.field.offset, d.nv - 1, d.wz, ps.z);
  cel::flip_bit(odd.sig, odd.field.offset + 1, 4);
  uint64_t verify_length = 0;
  {
    uint64_t start = env.cycle;
    env.verify_job(0, 2, verify_msg, verify_sig, Status::kOk, "reference VERIFY");
    b.ring();
    verify_length = env.completions.back().aw_cycle - start;
  }

  struct Between {
    std::string name;
    const Bytes* msg;
    const Bytes* sig;
    Status status;
    uint32_t sig_len;
    size_t error_at;  // signature byte whose read beat fails, or SIZE_MAX
    bool abort;
  };
  const size_t kNone = SIZE_MAX;
  const Between cases[] = {
      {"y[0][0] equal to p", &early.msg, &early.sig, Status::kInvalid, UINT32_MAX, kNone, false},
      {"v[t-1][nv-1] equal to z", &last.msg, &last.sig, Status::kInvalid, UINT32_MAX, kNone, false},
      {"cmt_1 of an odd round changed", &odd.msg, &odd.sig, Status::kInvalid, UINT32_MAX, kNone, false},
      {"sig_len one above sig_bytes", &verify_msg, &verify_sig, Status::kInvalid, d.sig_bytes + 1, kNone, false},
      {"SLVERR in the middle of the signature", &verify_msg, &verify_sig, Status::kBusError, UINT32_MAX,
       d.sig_bytes / 2, false},
      {"SLVERR on the last signature beat", &verify_msg, &verify_sig, Status::kBusError, UINT32_MAX, d.sig_bytes - 1,
       false},
      {"an abort", &verify_msg, &verify_sig, Status::kAborted, UINT32_MAX, kNone, true},
  };
  unsigned n = 0;
  for (const Between& c : cases) {
    std::string what = "VERIFY of slot 2 with " + c.name + " between a PRESIGN and its SIGN";
    env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN before the " + what));
    if (c.status == Status::kInvalid)
      env.check(c.sig_len != UINT32_MAX || cel::verify(ps, b.key.pk, *c.msg, *c.sig) == Status::kInvalid,
                what + ": the model does not reject it");
    unsigned victim = env.verify_job(0, 2, *c.msg, *c.sig, c.status, what, c.sig_len);
    b.valid_verify(2, tag + 400 + n, "valid VERIFY after the " + what);
    uint8_t flags = CEL_FLAG_USE_PRESIGN | (n % 2 ? CEL_FLAG_VERIFY_AFTER_SIGN : 0);
    Status sign_status = c.abort ? Status::kNoPresign : Status::kOk;
    b.sign(0, cel::test_bytes(tag + 500 + n, 30 + 9 * n), flags, sign_status,
           std::string("SIGN with use presign") + (flags & CEL_FLAG_VERIFY_AFTER_SIGN ? " and verify after sign" : "") +
               " after the " + what,
           sign_status != Status::kOk);
    b.fence_reads();

    env.mem.errors.clear();
    if (c.error_at != kNone) {
      uint64_t byte = desc_field(env, victim, CEL_DESC_SIG_ADDR, 8) + c.error_at;
      env.mem.errors.push_back({true, byte & ~7ull, (byte & ~7ull) + 8, 2, 1});
    }
    env.doorbell();
    if (c.abort) {
      env.wait_until([&] { return job_running(env, victim); }, 200000, what + ": the VERIFY to start");
      env.run(verify_length / 2);
      env.check(job_running(env, victim), what + ": the VERIFY is not running at the abort");
      env.write(CEL_REG_ABORT, victim & CEL_RING_IDX_MASK);
    }
    env.drain();
    if (c.error_at != kNone)
      env.check(env.mem.errors.back().remaining == 0, what + ": the failing beat was never read");
    env.mem.errors.clear();
    uint32_t presign = env.read(CEL_REG_PRESIGN);
    env.check(!(presign & CEL_PRESIGN_PARKED), what + ": PRESIGN " + hex32(presign) + " after its SIGN");
    b.expect_quiet(0x7u, what);
    ++n;
  }
}

// ABORT AT THE END OF A JOB

// An ABORT whose write starts from 20 cycles (31 for a SIGN) before to 2
// cycles after the completion AW of a reference run of the same ring, every
// cycle for a VERIFY and every third for a SIGN. An ABORT takes effect
// only while the status is not decided, so either outcome is legal, but the
// record, the bytes and the slot must agree with it: an aborted VERIFY reads
// ABORTED, another one the model's status, both with zero output bytes; an
// aborted SIGN has every byte it wrote zeroed and its slot zeroized, one that
// completed has the model's signature and keeps its slot. A VERIFY of the
// bystander key, a SIGN (behind every third VERIFY) and a VERIFY of slot 0's
// key follow in the same ring, the SIGN on the bystander's slot when the
// victim is a SIGN.
void late_aborts(Env& env, const std::string& set, bool sign) {
  EndBench b(env, set, 61);
  const ParamSet& ps = b.ps;
  const Derived& d = b.d;
  uint64_t tag = env.seed * 100000 + 6000;
  Bytes msg = cel::test_bytes(tag, 100);
  Bytes verify_sig = b.verify_signature(msg);
  Target changed = find_field(b, tag + 100, 40, field_of_parity(FieldKind::kCmt1, 1), "an unrevealed odd round");
  cel::flip_bit(changed.sig, changed.field.offset, 3);
  Bytes bystander_msg = cel::test_bytes(tag + 200, 70);
  Bytes bystander_sig = cel::sign(ps, b.bystander, b.verify_root, b.verify_salt, bystander_msg);
  env.import_pk(0, 3, b.bystander.pk, Status::kOk, "IMPORT_PK of the bystander key into slot 3");
  b.ring();

  // One ring: the victim (a SIGN with verify after sign on slot 0, or a VERIFY
  // of slot 2 that is valid in variant 0 and has cmt_1 changed in variant 1)
  // and the jobs behind it, with the ABORT write started `at` cycles after
  // the doorbell (never with at = 0). Returns the victim's completion.
  unsigned n = 0;
  auto run = [&](unsigned variant, uint64_t at, const std::string& what) -> Completion {
    Expect e;
    e.what = what;
    Env* envp = &env;
    Job job;
    if (sign) {
      OutBuffer buf = b.out_buffer(d.sig_bytes);
      job = plain_job(env, CEL_OP_SIGN, 0, 0);
      job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
      job.msg_addr = env.place(msg);
      job.msg_len = static_cast<uint32_t>(msg.size());
      job.sig_addr = buf.addr;
      job.sig_len = static_cast<uint32_t>(buf.len);
      b.reads.allow(buf.addr, d.sig_bytes);
      e.status = {Status::kOk, Status::kAborted};
      e.out_bytes_free = true;
      Bytes want = cel::sign(ps, b.key, b.root(), b.salt_of(), msg);
      uint32_t sig_bytes = d.sig_bytes;
      e.check = [envp, buf, want, sig_bytes, what] {
        const Completion& c = envp->completions.back();
        if (c.status == static_cast<uint8_t>(Status::kAborted)) {
          envp->check(c.out_bytes == 0, what + ": ABORTED with " + std::to_string(c.out_bytes) + " output bytes");
          EndBench::check_cleared(*envp, buf, sig_bytes, false, what);
          return;
        }
        envp->check(c.out_bytes == sig_bytes, what + ": OK with " + std::to_string(c.out_bytes) + " output bytes");
        Bytes now = envp->mem.read(buf.addr, buf.len);
        envp->check(head(now, want.size()) == want, what + ": OK, but the signature differs from the model");
        envp->check(std::equal(now.begin() + want.size(), now.end(), buf.before.begin() + want.size()),
                    what + ": bytes past sig_bytes changed");
      };
    } else {
      const Bytes& m = variant ? changed.msg : msg;
      const Bytes& sg = variant ? changed.sig : verify_sig;
      job = plain_job(env, CEL_OP_VERIFY, 0, 2);
      job.msg_addr = env.place(m);
      job.msg_len = static_cast<uint32_t>(m.size());
      job.sig_addr = env.place(sg);
      job.sig_len = static_cast<uint32_t>(sg.size());
      e.status = {cel::verify(ps, b.key.pk, m, sg), Status::kAborted};
    }
    unsigned index = env.post(job, e);
    env.verify_job(0, 3, bystander_msg, bystander_sig, Status::kOk, "VERIFY of the bystander key after the " + what);
    if (sign || n % 3 == 0)
      b.sign(sign ? 1 : 0, cel::test_bytes(tag + 300 + n, 30 + n % 40), 0, Status::kOk, "SIGN after the " + what, false,
             sign ? &b.bystander : nullptr);
    b.valid_verify(2, tag + 400 + n, "VERIFY after the " + what);
    b.fence_reads();
    ++n;

    size_t before = env.completions.size();
    uint64_t start = env.cycle;
    env.doorbell();
    if (at) {
      env.wait_until([&] { return env.cycle >= start + at; }, at + 10, what + ": the aim");
      env.write(CEL_REG_ABORT, index & CEL_RING_IDX_MASK);
    }
    env.drain();
    if (env.completions.size() <= before) throw Fatal(what + ": no completion");
    Completion c = env.completions[before];
    c.aw_cycle -= start;
    return c;
  };

  // a reference ring of each variant, behind a VERIFY of slot 0's key as
  // every victim is
  uint64_t reference[2] = {0, 0};
  for (unsigned variant = 0; variant < (sign ? 1u : 2u); ++variant) {
    b.valid_verify(2, tag + 250 + variant, "VERIFY before the reference ring");
    b.ring();
    reference[variant] = run(variant, 0, "reference " + std::string(sign ? "SIGN" : "VERIFY") + " " +
                                             std::to_string(variant)).aw_cycle;
    std::printf("reference %u: completion AW %" PRIu64 " cycles after the doorbell\n", variant, reference[variant]);
  }

  unsigned aborted = 0, completed = 0, point = 0;
  for (int before = sign ? 31 : 20; before >= -2; before -= sign ? 3 : 1, ++point) {
    unsigned variant = sign ? 0 : point % 2;
    uint64_t at = reference[variant] - before;
    std::string what = std::string(sign ? "SIGN" : variant ? "changed VERIFY" : "VERIFY") + " with ABORT written " +
                       std::to_string(at) + " cycles after the doorbell";
    Completion c = run(variant, at, what);
    bool was_aborted = c.status == static_cast<uint8_t>(Status::kAborted);
    aborted += was_aborted;
    completed += !was_aborted;
    std::printf("%s: %s, completion AW %" PRIu64 " cycles after the doorbell\n", what.c_str(),
                cel::status_name(static_cast<Status>(c.status)), c.aw_cycle);
    uint32_t slots = 0xFu & ~(sign && was_aborted ? 1u : 0u);
    b.expect_quiet(slots, what);
    if (slots & 1u) continue;
    b.keygen(0, b.key, "KEYGEN into slot 0 after the " + what);
    b.valid_verify(2, tag + 500 + point, "VERIFY after the KEYGEN");
    b.ring();
  }
  std::printf("%u runs aborted, %u completed\n", aborted, completed);
  env.check(aborted > 0 && completed > 0, "the sweep did not straddle the decision");
}

// TEST REGISTRY

struct Registrar {
  Registrar() {
    for (const char* set : {"tiny-r-t128", "tiny-g-f128", "small-r-f192", "small-g-t192"}) {
      std::string name = set;
      registry()[test_name("top_end_malformed", name)] = [name](Env& env) { malformed_sweep(env, name); };
      registry()[test_name("top_end_abort", name)] = [name](Env& env) { abort_sweep(env, name); };
      registry()[test_name("top_end_bus_error", name)] = [name](Env& env) { bus_error_sweep(env, name); };
      registry()[test_name("top_end_random", name)] = [name](Env& env) { random_ends(env, name); };
      registry()[test_name("top_end_presign", name)] = [name](Env& env) { presign_ends(env, name); };
      if (name != "tiny-r-t128" && name != "tiny-g-f128") continue;
      registry()[test_name("top_end_late_verify", name)] = [name](Env& env) { late_aborts(env, name, false); };
      registry()[test_name("top_end_late_sign", name)] = [name](Env& env) { late_aborts(env, name, true); };
    }
  }
} registrar;

}  // namespace
}  // namespace tb
