// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <memory>
#include <optional>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Key;
using cel::Status;

const std::string kArith = kDut + ".u_arith";
const std::string kVector = kArith + ".u_front.x_vector_q";

// MAX_N of cel_pkg, the elements the x vector holds
const unsigned kMaxN = 256;

// cycles a forked copy watches cel_arith's outputs after the aimed product ends
const uint64_t kWatch = 600;

// BENCH

// The fault bench with a key from the test seeds in slot 0 and another in slot 3.
struct Rig : FaultBench {
  Rig(Env& e, const std::string& set) : FaultBench(e, cel::test_set(set), 81) {
    keygen(0, Status::kOk, "KEYGEN into slot 0");
    env.import_pk(0, 3, other().pk, Status::kOk, "IMPORT_PK into slot 3");
    ring_and_drain(env);
    expect_slots(env, 1u | 1u << 3, "before the upset");
  }

  Key other() const { return key_for(ps, env.seed * 10 + 81); }
};

// X VECTOR

struct XVector {
  fault::Signal flops{kVector};

  unsigned element_bits() const { return flops.width() / kMaxN; }
  uint32_t element(unsigned j) const {
    std::vector<uint32_t> v = flops.get();
    uint32_t x = 0;
    for (unsigned b = 0; b < element_bits(); ++b) {
      unsigned i = j * element_bits() + b;
      x |= ((v[i / 32] >> (i % 32)) & 1u) << b;
    }
    return x;
  }
  void flip(unsigned j, unsigned bit) {
    if (bit >= element_bits()) throw Fatal("bit " + std::to_string(bit) + " of an x element of " +
                                           std::to_string(element_bits()) + " bits");
    flops.flip(j * element_bits() + bit);
  }
};

// AIM

// True in the first cycle of a product that the issue stage starts (its
// state leaves idle) while the sequencer's round register reads `round`, in
// the job's loop that follows `exits` loop exits. A job starts when the
// sequencer takes it, and a loop exit is the loop state's return to its
// value at the take. With two paths the register reads the even round of a
// pair, so round 2 marks the pair of rounds 2 and 3.
class ProductStart {
 public:
  ProductStart(unsigned round, unsigned exits)
      : round_(round),
        exits_(exits),
        valid_(kDut + ".u_seq.job_valid_i"),
        ready_(kDut + ".u_seq.job_ready_o"),
        loop_(kDut + ".u_seq.loop_q"),
        sequencer_round_(kDut + ".u_seq.round_q"),
        issue_(kArith + ".u_front.issue_q") {}

  bool operator()() {
    bool busy = issue_.get()[0] != 0;
    bool rise = busy && !busy_;
    busy_ = busy;
    if (!taken_) {
      if (!valid_.bit(0) || !ready_.bit(0)) return false;
      taken_ = true;
      outside_ = loop_.get()[0];
      last_loop_ = outside_;
    }
    uint32_t loop = loop_.get()[0];
    if (loop != last_loop_ && loop == outside_) ++seen_exits_;
    last_loop_ = loop;
    return rise && loop != outside_ && seen_exits_ == exits_ && sequencer_round_.get()[0] == round_;
  }

 private:
  unsigned round_, exits_;
  fault::Signal valid_, ready_, loop_, sequencer_round_, issue_;
  bool taken_ = false, busy_ = false;
  uint32_t outside_ = 0, last_loop_ = 0;
  unsigned seen_exits_ = 0;
};

// A flip of x_vector_q lasts only until the next clock edge, because the
// register is loaded from the x sources in every cycle. It therefore reaches
// a product only in the cycle in which the issue stage picks that element.
// That cycle is found by bisection over forked copies of the run, each
// started in the product's first cycle. A copy holds the flip over a part of
// the product (deposited again in every cycle of the part) and hashes every
// output of cel_arith until kWatch cycles after the product ends, or until
// the next completion. A part whose hash differs from the hash of a copy
// without a flip holds the pick. The run itself then flips the bit in that
// one cycle. The copies set no expectation, they only place the upset.
class PickedFlip {
 public:
  PickedFlip(Env& env, std::function<bool()> start, unsigned element, unsigned bit)
      : env_(env), start_(std::move(start)), element_(element), bit_(bit), issue_(kArith + ".u_front.issue_q") {
    for (const fault::Target& t : fault::find(kArith, [](const std::string& leaf, const std::string& full) {
           return full == kArith + "." + leaf && leaf.size() > 2 && leaf.compare(leaf.size() - 2, 2, "_o") == 0;
         }))
      outputs_.emplace_back(t.name);
    if (outputs_.empty()) throw Fatal("no output of " + kArith + " found");
  }

  void poll() {
    switch (mode_) {
      case Mode::kWait:
        if (start_()) search();
        break;
      case Mode::kCopy:
        copy_cycle();
        break;
      case Mode::kArmed:
        if (env_.cycle == first_ + offset_) flip_now();
        break;
      case Mode::kDone:
        break;
    }
  }

  bool fired() const { return mode_ == Mode::kDone; }

 private:
  enum class Mode { kWait, kCopy, kArmed, kDone };
  struct Report {
    uint64_t hash;
    uint64_t length;  // cycles until the issue stage first reads idle
  };

  Env& env_;
  std::function<bool()> start_;
  unsigned element_, bit_;
  fault::Signal issue_;
  std::vector<fault::Signal> outputs_;
  Mode mode_ = Mode::kWait;
  uint64_t first_ = 0, offset_ = 0;
  unsigned copies_ = 0;

  // the copy's part, its progress and the pipe to the run
  uint64_t from_ = 0, to_ = 0, length_ = 0;
  bool ended_ = false;
  size_t completions_ = 0;
  uint64_t hash_ = 1469598103934665603ull;
  int pipe_ = -1;

  void search() {
    first_ = env_.cycle;
    std::optional<Report> plain = copy(0, 0);
    if (!plain) return;
    std::optional<Report> whole = copy(0, plain->length);
    if (!whole) return;
    if (whole->hash == plain->hash)
      throw Fatal("bit " + std::to_string(bit_) + " of x element " + std::to_string(element_) + " held over the " +
                  std::to_string(plain->length) + " cycles of the product changed no output of cel_arith");
    uint64_t lo = 0, hi = plain->length;
    bool single = hi == 1;
    while (hi - lo > 1) {
      uint64_t mid = lo + (hi - lo) / 2;
      std::optional<Report> part = copy(lo, mid);
      if (!part) return;
      single = mid - lo == 1 && part->hash != plain->hash;
      if (part->hash != plain->hash)
        hi = mid;
      else
        lo = mid;
    }
    if (!single) {
      std::optional<Report> last = copy(lo, lo + 1);
      if (!last) return;
      if (last->hash == plain->hash)
        throw Fatal("no single cycle of the product is where x element " + std::to_string(element_) +
                    " reaches cel_arith's outputs");
    }
    offset_ = lo;
    std::printf("[%" PRIu64 "] x element %u is picked %" PRIu64 " cycles into a product of %" PRIu64
                " cycles (%u forked copies)\n",
                env_.cycle, element_, offset_, plain->length, copies_);
    mode_ = Mode::kArmed;
    if (offset_ == 0) flip_now();
  }

  void flip_now() {
    XVector x;
    uint32_t was = x.element(element_);
    x.flip(element_, bit_);
    env_.dut()->eval();
    mode_ = Mode::kDone;
    std::printf("[%" PRIu64 "] flipped bit %u of x element %u of %s (was %u, now %u)\n", env_.cycle, bit_, element_,
                kVector.c_str(), was, x.element(element_));
  }

  // Forks a copy that holds the flip over cycles [from, to) of the product
  // and returns its report. In the copy it returns nothing, and the copy runs
  // on from the caller's cycle.
  std::optional<Report> copy(uint64_t from, uint64_t to) {
    int fds[2];
    if (pipe(fds) != 0) throw Fatal("pipe for a forked copy failed");
    std::fflush(stdout);
    std::fflush(stderr);
    ++copies_;
    pid_t pid = fork();
    if (pid < 0) throw Fatal("fork of a copy failed");
    if (pid == 0) {
      close(fds[0]);
      if (!std::freopen("/dev/null", "w", stdout)) _exit(3);
      alarm(120);
      pipe_ = fds[1];
      from_ = from;
      to_ = to;
      completions_ = env_.completions.size();
      mode_ = Mode::kCopy;
      copy_cycle();
      return std::nullopt;
    }
    close(fds[1]);
    Report r{};
    ssize_t got = read(fds[0], &r, sizeof r);
    close(fds[0]);
    int status = 0;
    waitpid(pid, &status, 0);
    if (got != static_cast<ssize_t>(sizeof r) || !WIFEXITED(status) || WEXITSTATUS(status) != 0)
      throw Fatal("a forked copy of the run ended without its report");
    return r;
  }

  void copy_cycle() {
    uint64_t at = env_.cycle - first_;
    if (!ended_ && issue_.get()[0] == 0) {
      ended_ = true;
      length_ = at;
    }
    if (!ended_ && at >= from_ && at < to_) {
      XVector().flip(element_, bit_);
      env_.dut()->eval();
    }
    for (const fault::Signal& s : outputs_)
      for (uint32_t w : s.get()) hash_ = (hash_ ^ w) * 1099511628211ull;
    bool watched = ended_ && at >= length_ + kWatch;
    if (watched || env_.completions.size() > completions_) {
      Report r{hash_, ended_ ? length_ : at};
      bool sent = write(pipe_, &r, sizeof r) == static_cast<ssize_t>(sizeof r);
      _exit(sent ? 0 : 4);
    }
  }
};

// CHECKS

// only the completion ring, and the signature buffer of `job` when given, saw
// data writes from write burst `from` on
void expect_writes_within(Env& env, size_t from, const Job* job, const std::string& what) {
  uint64_t ring_end = env.cpl_base() + 16ull * env.ring_size();
  for (size_t j = from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    uint64_t end = wb.addr + 8ull * (wb.len + 1);
    bool in_ring = wb.addr >= env.cpl_base() && end <= ring_end;
    bool in_sig = job && wb.addr >= (job->sig_addr & ~7ull) && end <= ((job->sig_addr + job->sig_len + 7) & ~7ull);
    env.check(in_ring || in_sig, what + ": a write burst to " + hex_addr(wb.addr) + " outside the job's buffers");
  }
}

// The ring goes on: a SIGN with verify after sign from slot 0, byte-exact
// against the model, and a VERIFY of it under slot 0's key.
void expect_next_sign(Rig& r, const std::string& what) {
  Env& env = r.env;
  Bytes msg = cel::test_bytes(env.seed * 10 + 82, 83);
  Job job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
  Bytes want = r.model_sig(msg);
  Expect e = expect_status(Status::kOk, what + ": next SIGN", r.d.sig_bytes);
  Env* envp = &env;
  uint64_t addr = job.sig_addr;
  uint32_t len = job.sig_len;
  e.check = [envp, addr, len, want, what] {
    Bytes got = envp->mem.read(addr, len);
    envp->check(Bytes(got.begin(), got.begin() + want.size()) == want, what + ": next SIGN differs from the model");
    envp->check(std::all_of(got.begin() + want.size(), got.end(), [](uint8_t x) { return x == 0xEE; }),
                what + ": next SIGN wrote past its signature");
  };
  env.post(job, e);
  env.verify_job(0, 0, msg, want, Status::kOk, what + ": next VERIFY");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": next jobs");
}

// A fault of a signing job: zero output bytes, no signature byte left and
// nothing written past the signature or outside the job's buffers, an alarm
// cause, slot 0 zeroized and slot 3 kept, no presign and working memory cleared.
void expect_sign_fault(Rig& r, const Job& job, const Completion& c, size_t writes, const std::string& what) {
  Env& env = r.env;
  env.check(c.out_bytes == 0, what + ": FAULT with " + std::to_string(c.out_bytes) + " output bytes");
  expect_no_signature(env, job, what);
  Bytes tail = env.mem.read(job.sig_addr + r.d.sig_bytes, job.sig_len - r.d.sig_bytes);
  env.check(std::all_of(tail.begin(), tail.end(), [](uint8_t x) { return x == 0xEE; }),
            what + ": a write past the signature");
  expect_writes_within(env, writes, &job, what);
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(cause != 0, what + ": FAULT with ALARM_CAUSE zero");
  if (cause) expect_alarm(env, cause, what);
  expect_slots(env, 1u << 3, what);
  expect_not_parked(env, what);
  expect_cleared(r, what);
}

// UPSETS IN A JOB

// A SIGN with verify after sign from slot 0, with bit `bit` of x element
// `element` flipped in the cycle in which the issue stage picks it for the
// product that `start` marks. The product then differs from the model's, and
// with it the signature, so the SIGN may end OK only with the model's
// signature and the upset counted in CORR_COUNT. Otherwise it must end with
// FAULT as a fault of a signing job does (expect_sign_fault). OK with any
// other signature is an escape (the campaign's ok-signature-rejected or
// ok-other-signature-accepted). Returns true when the SIGN ended with FAULT.
bool sign_with_upset(Rig& r, std::function<bool()> start, unsigned element, unsigned bit, const std::string& what) {
  Env& env = r.env;
  env.write(CEL_REG_CORR_COUNT, 0);
  Bytes msg = cel::test_bytes(env.seed * 10 + 84 + element, 97);
  Bytes want = r.model_sig(msg);
  Job job = r.sign_job(0, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
  Expect e = expect_status(Status::kFault, "SIGN with " + what);
  e.status = {Status::kOk, Status::kFault};
  e.out_bytes_free = true;
  env.post(job, e);
  size_t writes = env.mem.write_log.size();
  size_t completions = env.completions.size();
  PickedFlip upset(env, std::move(start), element, bit);
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), what + ": the aimed product was never issued");

  const Completion& c = env.completions.at(completions);
  if (static_cast<Status>(c.status) == Status::kFault) {
    std::printf("%s: FAULT, ALARM_CAUSE %s\n", what.c_str(), hex32(env.read(CEL_REG_ALARM_CAUSE)).c_str());
    expect_sign_fault(r, job, c, writes, what);
    return true;
  }
  Bytes got = env.mem.read(job.sig_addr, r.d.sig_bytes);
  uint32_t corrected = env.read(CEL_REG_CORR_COUNT);
  if (got == want) {
    std::printf("%s: OK with the model's signature, CORR_COUNT %u\n", what.c_str(), corrected);
    env.check(corrected >= 1, what + ": OK with the model's signature and CORR_COUNT 0, so the flip never " +
                                  "reached the product it was aimed at");
  } else {
    bool accepted = cel::verify(r.ps, r.key.pk, msg, got) == Status::kOk;
    std::string hidden;
    for (const cel::Field& f : cel::layout(r.ps, got))
      if (f.kind == cel::FieldKind::kY) hidden += (hidden.empty() ? "" : " ") + std::to_string(f.round);
    std::printf("%s: OK with %s, whose unrevealed rounds are %s\n", what.c_str(),
                accepted ? "another signature the model accepts" : "a signature the model rejects", hidden.c_str());
    env.error(what + ": OK with " +
              (accepted ? std::string("another signature the model accepts (ok-other-signature-accepted)")
                        : std::string("a signature the model rejects (ok-signature-rejected)")));
  }
  expect_no_alarm(env, what);
  expect_slots(env, 1u | 1u << 3, what);
  return false;
}

// SIGN, the commitment product: bit 0 of the first and of the last x element
// (v) flipped as the issue stage picks it for the first product it starts in
// round 2 of the first loop, one SIGN with verify after sign each. A changed
// s' changes cmt_0 of its round, so verify after sign rejects the signature
// when the round is unrevealed. When the round is revealed its cmt_0 reaches
// Verify only through the Merkle proof, so the check accepts and the SIGN
// would release another signature that the model accepts, an escape. Each
// SIGN must end as sign_with_upset says, and a KEYGEN, SIGN and VERIFY after
// them match the model.
Register r_vector_commit("fault_arith_x_vector_commit_sign", [](Env& env) {
  Rig r(env, "tiny-r-t128");
  for (unsigned element : {0u, r.ps.n - 1}) {
    std::string what = "x element " + std::to_string(element) + " flipped in a commitment product of a SIGN";
    if (!(env.read(CEL_REG_SLOT_VALID) & 1u)) {
      r.keygen(0, Status::kOk, what + ": KEYGEN into slot 0 again");
      ring_and_drain(env);
    }
    sign_with_upset(r, ProductStart(2, 0), element, 0, what);
  }
  if (!(env.read(CEL_REG_SLOT_VALID) & 1u)) {
    r.keygen(0, Status::kOk, "KEYGEN into slot 0 after the upsets");
    ring_and_drain(env);
  }
  expect_next_sign(r, "after the commitment upsets");
});

// SIGN, the response product: bit 0 of x element 0 (e') flipped as the issue
// stage picks it for the first product it starts in round 2 of the second
// loop. The changed y enters dig_chall2 while the body loop writes the y it
// computes again, so verify after sign rejects the signature and the SIGN
// must end with FAULT (expect_sign_fault). A KEYGEN, SIGN and VERIFY after it
// match the model.
Register r_vector_response("fault_arith_x_vector_response_sign", [](Env& env) {
  Rig r(env, "tiny-g-f128");
  std::string what = "x element 0 flipped in a response product of a SIGN";
  bool faulted = sign_with_upset(r, ProductStart(2, 1), 0, 0, what);
  env.check(faulted, what + ": the SIGN did not end with FAULT");
  if (!(env.read(CEL_REG_SLOT_VALID) & 1u)) {
    r.keygen(0, Status::kOk, what + ": KEYGEN into slot 0 again");
    ring_and_drain(env);
  }
  expect_next_sign(r, what);
});

// VERIFY of a valid signature under slot 3, with bit 0 of x element 0
// flipped as the issue stage picks it for the first product it starts in
// round 2. The changed product changes the recomputed digests, so the
// VERIFY must not end OK unless the upset is counted in CORR_COUNT. The
// specification leaves open whether the upset is caught: INVALID (a false
// reject, no alarm) and FAULT (an alarm cause, working memory cleared) are
// both allowed. Either way the VERIFY writes nothing but its completion and
// both keys stay, as a VERIFY holds no secret. The same VERIFY again is
// accepted and a SIGN after it matches the model.
Register r_vector_verify("fault_arith_x_vector_verify", [](Env& env) {
  Rig r(env, "tiny-g-f128");
  std::string what = "x element 0 flipped in a product of a VERIFY";
  SignedMsg s = sign_for(r.ps, r.other(), env.seed * 10 + 85, 150);
  env.check(cel::verify(r.ps, r.other().pk, s.msg, s.sig) == Status::kOk, what + ": the model rejects the signature");
  Job job = plain_job(env, CEL_OP_VERIFY, 0, 3);
  job.msg_addr = env.place(s.msg);
  job.msg_len = static_cast<uint32_t>(s.msg.size());
  job.sig_addr = env.place(s.sig);
  job.sig_len = static_cast<uint32_t>(s.sig.size());
  Expect e = expect_status(Status::kInvalid, "VERIFY with the " + what);
  e.status = {Status::kOk, Status::kInvalid, Status::kFault};
  env.post(job, e);
  env.write(CEL_REG_CORR_COUNT, 0);
  size_t writes = env.mem.write_log.size();
  size_t completions = env.completions.size();
  PickedFlip upset(env, ProductStart(2, 0), 0, 0);
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), what + ": the aimed product was never issued");

  auto status = static_cast<Status>(env.completions.at(completions).status);
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  uint32_t corrected = env.read(CEL_REG_CORR_COUNT);
  std::printf("%s: %s, ALARM_CAUSE %s, CORR_COUNT %u\n", what.c_str(), cel::status_name(status), hex32(cause).c_str(),
              corrected);
  if (status == Status::kOk) {
    env.check(corrected >= 1, what + ": OK with CORR_COUNT 0, so the flip never reached the verdict");
    expect_no_alarm(env, what);
  } else if (status == Status::kInvalid) {
    expect_no_alarm(env, what);
  } else {
    env.check(cause != 0, what + ": FAULT with ALARM_CAUSE zero");
    if (cause) expect_alarm(env, cause, what);
    expect_cleared(r, what);
  }
  expect_writes_within(env, writes, nullptr, what);
  expect_slots(env, 1u | 1u << 3, what);

  env.verify_job(0, 3, s.msg, s.sig, Status::kOk, what + ": the same VERIFY again");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": the same VERIFY again");
  expect_next_sign(r, what);
});

// UPSETS BETWEEN JOBS

// One bit of the x vector flipped while the engine is idle after a SIGN:
// bit 0 of element 0 and then the top bit of element MAX_N - 1, each
// followed by a SIGN with verify after sign and a VERIFY. The vector holds
// no data between jobs and is written again before the issue stage reads
// it, so no flip is a fault: no alarm, CORR_COUNT stays zero, both keys
// stay, and every job matches the model.
Register r_vector_idle("fault_arith_x_vector_idle", [](Env& env) {
  Rig r(env, "tiny-r-t128");
  std::string what = "x vector flipped between jobs";
  expect_next_sign(r, what + ": before the upsets");
  env.write(CEL_REG_CORR_COUNT, 0);
  XVector x;
  for (auto [element, bit] : {std::pair<unsigned, unsigned>{0, 0}, {kMaxN - 1, x.element_bits() - 1}}) {
    std::string step = what + " (bit " + std::to_string(bit) + " of element " + std::to_string(element) + ")";
    env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 2000, step + ": STATUS.IDLE");
    uint32_t was = x.element(element);
    x.flip(element, bit);
    env.dut()->eval();
    std::printf("[%" PRIu64 "] %s: flipped bit %u of x element %u of %s (was %u, now %u)\n", env.cycle, step.c_str(),
                bit, element, kVector.c_str(), was, x.element(element));
    env.run(200);
    expect_no_alarm(env, step);
    expect_slots(env, 1u | 1u << 3, step);
    expect_next_sign(r, step);
    uint32_t corrected = env.read(CEL_REG_CORR_COUNT);
    env.check(corrected == 0, step + ": CORR_COUNT " + std::to_string(corrected));
    expect_slots(env, 1u | 1u << 3, step);
  }
});

}  // namespace
}  // namespace tb

#endif
