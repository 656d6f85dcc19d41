// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <cinttypes>
#include <cstdio>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Key;
using cel::Status;

// cel_seq's job states JOB_RUN and JOB_SCRUB (D3 codes 3 and 7), and cel_keys' KS_ZERO
constexpr uint32_t kSeqRun = 0x1E;
constexpr uint32_t kSeqScrub = 0x34;
constexpr uint32_t kKeysZero = 5;

// BENCH

struct Rig : FaultBench {
  explicit Rig(Env& e) : FaultBench(e, cel::test_set("tiny-r-t128"), 37) {}
};

enum class Kind { kKeygen, kImport };
enum class Aim {
  kRunning,  // while the program runs with no data transfer, so it goes on to commit the slot
  kDecided,  // in the cycle after the status is decided
  kLast,     // the last cycle that counts: the stray meets the record's first beat
  kAfter     // one cycle later, when it stops the ring
};

const char* aim_text(Aim aim) {
  switch (aim) {
    case Aim::kRunning: return "while the program runs";
    case Aim::kDecided: return "one cycle after the status is decided";
    case Aim::kLast: return "in the last cycle of the window";
    default: return "one cycle after the window";
  }
}

// LATE STRAY

// Sends one stray response of ID 1 at an aim taken from the design's state,
// for the job the job queue holds as `index`, and logs what follows: the
// record's command and first beat, the stray at the job queue, the slot's
// valid bit and the count of the record in CPL_PROD.
class LateStray {
 public:
  LateStray(Env& env, bool read, Aim aim, unsigned index, unsigned slot)
      : env_(env), read_(read), aim_(aim), held_(running_job(index)) {
    unsigned slots = (env.read(CEL_REG_HWCFG) >> CEL_HWCFG_KEY_SLOTS_SHIFT) & CEL_HWCFG_KEY_SLOTS_MASK;
    unsigned width = info_.width() / slots;
    valid_bit_ = slot * width + width - 1;
  }

  void poll() {
    bool bus_error = bus_error_.bit(0);
    bool valid = info_.bit(valid_bit_);
    if (aim_ == Aim::kRunning && !sent && state_.get()[0] == kSeqRun && held_()) {
      read_done_ = read_done_ || read_done_in_.bit(0);
      if (read_done_ || ++run_cycles_ >= kRunCycles) send();
    }
    if (!decided && state_.get()[0] == kSeqResult && held_()) {
      decided = env_.cycle;
      slot_at_decision = valid;
      std::printf("[%" PRIu64 "] status decided, slot valid %d\n", env_.cycle, valid);
    }
    if (sent && !arrived && bus_error) {
      arrived = env_.cycle;
      std::printf("[%" PRIu64 "] stray at the job queue\n", env_.cycle);
    }
    if (!decided) return;

    if (!command && cmd_valid_.bit(0) && cmd_ready_.bit(0)) command = env_.cycle;
    if (command && !first_beat && beat_valid_.bit(0) && beat_ready_.bit(0)) first_beat = env_.cycle;

    bool fire = (aim_ == Aim::kDecided && env_.cycle == decided) ||
                (aim_ == Aim::kLast && command && env_.cycle == command) ||
                (aim_ == Aim::kAfter && command && env_.cycle == command + 1);
    if (fire && !sent) send();
    if (sent && !cleared && slot_was_ && !valid) {
      cleared = env_.cycle;
      std::printf("[%" PRIu64 "] slot valid bit cleared\n", env_.cycle);
    }
    slot_was_ = valid;

    uint32_t prod = prod_.get()[0];
    if (first_beat && !counted && prod != prod_at_beat_) {
      counted = env_.cycle;
      slot_at_count = valid;
      std::printf("[%" PRIu64 "] CPL_PROD counts the record, slot valid %d\n", env_.cycle, valid);
    }
    if (!first_beat) prod_at_beat_ = prod;
  }

  void send() {
    sent = env_.cycle;
    id1_busy = env_.mem.reads_outstanding(1) != 0 || env_.mem.writes_unanswered(1) != 0;
    if (read_)
      env_.mem.inject_stray_beat(1);
    else
      env_.mem.inject_stray_b(1);
    std::printf("[%" PRIu64 "] stray %s of ID 1 offered\n", env_.cycle, read_ ? "R beat" : "B response");
  }

  uint64_t decided = 0, command = 0, first_beat = 0, sent = 0, arrived = 0, cleared = 0, counted = 0;
  bool slot_at_decision = false, slot_at_count = false, id1_busy = false;

 private:
  Env& env_;
  bool read_;
  Aim aim_;
  std::function<bool()> held_;
  fault::Signal state_{kDut + ".u_seq.state_q"};
  fault::Signal cmd_valid_{kDut + ".u_jobq.cpl_cmd_valid_o"};
  fault::Signal cmd_ready_{kDut + ".u_jobq.cpl_cmd_ready_i"};
  fault::Signal beat_valid_{kDut + ".u_jobq.cpl_valid_o"};
  fault::Signal beat_ready_{kDut + ".u_jobq.cpl_ready_i"};
  fault::Signal bus_error_{kDut + ".u_jobq.bus_error_i"};
  fault::Signal prod_{kDut + ".u_jobq.cpl_prod_o"};
  fault::Signal info_{kDut + ".u_keys.info_q"};
  fault::Signal read_done_in_{kDut + ".u_seq.rd_done_i"};
  static constexpr unsigned kRunCycles = 1000;  // into a KEYGEN, which reads nothing
  unsigned run_cycles_ = 0;
  bool read_done_ = false;  // an IMPORT_PK's key read is in
  unsigned valid_bit_ = 0;
  bool slot_was_ = false;
  uint32_t prod_at_beat_ = 0;
};

// the aim landed where it was meant to, with nothing of ID 1 on the bus
void expect_aim(Env& env, const LateStray& s, Aim aim, const std::string& what, bool slot_valid = true) {
  env.check(s.decided != 0, what + ": the job's status was never decided");
  env.check(s.sent != 0, what + ": the stray was never sent");
  env.check(!s.id1_busy, what + ": an ID 1 burst was outstanding when the stray was sent");
  env.check(s.arrived != 0, what + ": the stray never reached the job queue");
  env.check(s.slot_at_decision == slot_valid, what + ": the slot's valid bit was " +
                                                 std::to_string(s.slot_at_decision) + " when the status was decided");
  if (s.arrived && s.first_beat)
    std::printf("%s: command %" PRIu64 ", first beat %" PRIu64 ", stray at the job queue %" PRIu64 "\n",
                what.c_str(), s.command, s.first_beat, s.arrived);
  if (aim == Aim::kRunning) {
    env.check(s.sent < s.decided && s.arrived < s.decided,
              what + ": the stray did not reach the job queue before the status was decided");
    return;
  }
  if (!s.arrived || !s.first_beat) {
    env.error(what + ": the record's first beat was never handed over");
    return;
  }
  if (aim == Aim::kDecided)
    env.check(s.sent == s.decided && s.arrived <= s.first_beat,
              what + ": the stray was not sent in the decision cycle or reached the job queue after the first beat");
  if (aim == Aim::kLast)
    env.check(s.arrived == s.first_beat, what + ": the stray reached the job queue at cycle " +
                                             std::to_string(s.arrived) + ", not with the first beat at " +
                                             std::to_string(s.first_beat));
  if (aim == Aim::kAfter)
    env.check(s.arrived == s.first_beat + 1,
              what + ": the stray reached the job queue at cycle " + std::to_string(s.arrived) +
                  ", not one cycle after the first beat at " + std::to_string(s.first_beat));
}

// SLOT_INFO of one slot
uint32_t slot_info(Env& env, unsigned slot) {
  env.write(CEL_REG_SLOT_SEL, slot);
  return env.read(CEL_REG_SLOT_INFO);
}

// JOBS

struct Case {
  Kind kind;
  bool read;
  unsigned slot = 5;
};

// Posts the job that gets the stray and returns its ring index.
unsigned post_victim(Rig& r, Kind kind, unsigned slot, Status want, const Key& imported, const std::string& what) {
  if (kind == Kind::kKeygen) return r.keygen(slot, want, what);
  return r.env.import_pk(0, slot, imported.pk, want, what);
}

// Jobs behind the victim that need its slot empty, checked against the model:
// a KEYGEN and a SIGN with verify after sign, or an IMPORT_PK and a VERIFY.
void post_next_jobs(Rig& r, Kind kind, unsigned slot, const Key& imported, const std::string& what) {
  Env& env = r.env;
  if (kind == Kind::kKeygen) {
    r.keygen(slot, Status::kOk, what + ": KEYGEN into the same slot");
    Bytes msg = cel::test_bytes(env.seed * 100 + 71, 66);
    Job sign = r.sign_job(slot, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
    Bytes want = r.model_sig(msg);
    Expect e = expect_status(Status::kOk, what + ": SIGN with the new key", r.d.sig_bytes);
    uint64_t addr = sign.sig_addr;
    e.check = [&env, addr, want, what] {
      env.check(env.mem.read(addr, want.size()) == want, what + ": SIGN with the new key differs from the model");
    };
    env.post(sign, e);
  } else {
    env.import_pk(0, slot, imported.pk, Status::kOk, what + ": IMPORT_PK into the same slot");
    SignedMsg s = sign_for(r.ps, imported, env.seed * 100 + 73, 52);
    env.verify_job(0, slot, s.msg, s.sig, Status::kOk, what + ": VERIFY under the imported key");
    Bytes bad = s.sig;
    bad[bad.size() / 2] ^= 0x10;
    env.verify_job(0, slot, s.msg, bad, Status::kInvalid, what + ": VERIFY of a changed signature");
  }
}

// Runs the posted jobs with the stray aimed at job `index`.
LateStray hit(Env& env, const Case& c, Aim aim, unsigned index) {
  LateStray stray(env, c.read, aim, index, c.slot);
  run_with(env, [&] { stray.poll(); }, 600000);
  return stray;
}

// A stray inside the window ends a KEYGEN or IMPORT_PK that commits its slot
// with BUS_ERROR, and the slot is empty before CPL_PROD counts the record.
// The job runs alone with the stray at the record's first beat, then alone
// with the stray while its program runs, and last with the stray right after
// the decision and jobs behind it in the ring that need the slot empty.
void late_stray_in_window(Env& env, const Case& c) {
  Rig r(env);
  Key imported = key_for(r.ps, env.seed * 100 + 61);
  const std::string job = c.kind == Kind::kKeygen ? "KEYGEN" : "IMPORT_PK";
  const std::string stray = c.read ? "stray R beat" : "stray B response";
  env.mem.cfg.write_latency = 1;  // the record's response as early as the model gives it

  r.keygen(1, Status::kOk, "KEYGEN into slot 1");
  env.import_pk(0, 2, imported.pk, Status::kOk, "IMPORT_PK into slot 2");
  ring_and_drain(env);
  const uint32_t kept = 1u << 1 | 1u << 2;

  for (Aim aim : {Aim::kLast, Aim::kRunning, Aim::kDecided}) {
    const std::string what = job + " with a " + stray + " " + aim_text(aim);
    unsigned index = post_victim(r, c.kind, c.slot, Status::kBusError, imported, what);
    if (aim == Aim::kDecided) post_next_jobs(r, c.kind, c.slot, imported, what);
    LateStray s = hit(env, c, aim, index);
    expect_aim(env, s, aim, what);
    env.check(s.cleared != 0, what + ": the slot's valid bit never cleared");
    env.check(s.counted != 0, what + ": CPL_PROD never counted the record");
    env.check(!s.slot_at_count, what + ": the slot was still valid when CPL_PROD counted the record");
    if (s.cleared && s.counted)
      std::printf("%s: slot cleared %" PRId64 " cycles before CPL_PROD counts the record\n", what.c_str(),
                  static_cast<int64_t>(s.counted) - static_cast<int64_t>(s.cleared));
    const Completion* cpl = completion_of(env, index);
    env.check(cpl && cpl->status == CEL_ST_BUS_ERROR && cpl->out_bytes == 0,
              what + ": the record does not read BUS_ERROR with zero bytes");
    expect_no_alarm(env, what);
    if (aim != Aim::kDecided) {
      uint32_t info = slot_info(env, c.slot);
      env.check(info == 0, what + ": SLOT_INFO " + hex32(info) + " of the slot after the job");
      expect_slots(env, kept, what);
    } else {
      expect_slots(env, kept | 1u << c.slot, what + ": after the jobs behind it");
    }
  }

  // the other slots still work
  SignedMsg s = r.message(env.seed * 100 + 75, 40);
  env.verify_job(0, 1, s.msg, s.sig, Status::kOk, "VERIFY under the key of slot 1");
  SignedMsg t = sign_for(r.ps, imported, env.seed * 100 + 77, 41);
  env.verify_job(0, 2, t.msg, t.sig, Status::kOk, "VERIFY under the key of slot 2");
  ring_and_drain(env);
  expect_no_alarm(env, job + ": last jobs");
}

// A stray one cycle after the window stops the ring with RING_ERROR, the
// record stays as written and the slot keeps its key, which still works
// after RING_RESET.
void late_stray_after_window(Env& env, const Case& c) {
  Rig r(env);
  Key imported = key_for(r.ps, env.seed * 100 + 63);
  const std::string job = c.kind == Kind::kKeygen ? "KEYGEN" : "IMPORT_PK";
  const std::string what =
      job + " with a " + (c.read ? "stray R beat " : "stray B response ") + aim_text(Aim::kAfter);

  unsigned index = post_victim(r, c.kind, c.slot, Status::kOk, imported, what);
  LateStray s = hit(env, c, Aim::kAfter, index);
  expect_aim(env, s, Aim::kAfter, what);
  env.check(s.cleared == 0, what + ": the slot's valid bit cleared");
  env.check(s.slot_at_count, what + ": the slot was not valid when CPL_PROD counted the record");
  const Completion* cpl = completion_of(env, index);
  uint32_t bytes = c.kind == Kind::kKeygen ? r.d.pk_bytes : 0;
  env.check(cpl && cpl->status == CEL_ST_OK && cpl->out_bytes == bytes,
            what + ": the record does not read OK with " + std::to_string(bytes) + " bytes");
  env.wait_until([&] { return (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR) != 0; }, 3000,
                 what + ": IRQ_STATUS.RING_ERROR");
  env.check(env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED, what + ": STATUS.RING_STOPPED");
  expect_no_alarm(env, what);
  uint32_t policy = c.kind == Kind::kKeygen ? CEL_POLICY_SIGN_VERIFY : CEL_POLICY_VERIFY;
  uint32_t info = slot_info(env, c.slot);
  env.check((info & CEL_SLOT_INFO_VALID) &&
                ((info >> CEL_SLOT_INFO_POLICY_SHIFT) & CEL_SLOT_INFO_POLICY_MASK) == policy,
            what + ": SLOT_INFO " + hex32(info) + " of the slot, expected it valid with policy " +
                std::to_string(policy));
  expect_slots(env, 1u << c.slot, what);

  // after RING_RESET the key is in use as it was
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_RING_ERROR);
  env.ring_setup(16);
  post_victim(r, c.kind, c.slot, Status::kKeyPolicy, imported, what + ": the same job again");
  if (c.kind == Kind::kKeygen) {
    Bytes msg = cel::test_bytes(env.seed * 100 + 79, 70);
    Job sign = r.sign_job(c.slot, 0, msg);
    Bytes want = r.model_sig(msg);
    Expect e = expect_status(Status::kOk, what + ": SIGN with the kept key", r.d.sig_bytes);
    uint64_t addr = sign.sig_addr;
    e.check = [&env, addr, want, what] {
      env.check(env.mem.read(addr, want.size()) == want, what + ": SIGN with the kept key differs from the model");
    };
    env.post(sign, e);
  } else {
    SignedMsg t = sign_for(r.ps, imported, env.seed * 100 + 81, 47);
    env.verify_job(0, c.slot, t.msg, t.sig, Status::kOk, what + ": VERIFY under the kept key");
  }
  ring_and_drain(env);
  expect_no_alarm(env, what + ": jobs after RING_RESET");
}

// Jobs that store no key keep everything but their completion when a stray
// comes after their program: a SIGN's signature stays in its buffer, a
// VERIFY and a ZEROIZE_SLOT leave the slot as they left it, and a KEYGEN that
// ends KEY_POLICY or an IMPORT_PK that ends INVALID leaves the slot's own key
// or emptiness alone. The slot's key then still signs as the model does.
void late_stray_other_jobs(Env& env) {
  Rig r(env);
  Key imported = key_for(r.ps, env.seed * 100 + 65);
  r.keygen(1, Status::kOk, "KEYGEN into slot 1");
  env.import_pk(0, 2, imported.pk, Status::kOk, "IMPORT_PK into slot 2");
  ring_and_drain(env);
  const uint32_t both = 1u << 1 | 1u << 2;

  struct Step {
    std::string what;
    bool read;
    Aim aim;
    unsigned slot;
    bool slot_valid;  // at the decision
    uint32_t slots;   // SLOT_VALID afterwards
    std::function<unsigned()> post;
  };
  Bytes msg = cel::test_bytes(env.seed * 100 + 83, 58);
  Bytes want = r.model_sig(msg);
  SignedMsg s = r.message(env.seed * 100 + 85, 44);
  Bytes bad_pk;
  for (const cel::Mutant& bad : cel::bad_public_keys(r.ps, imported.pk))
    if (bad_pk.empty() && bad.sig.size() == imported.pk.size() &&
        cel::check_public_key(r.ps, bad.sig) == Status::kInvalid)
      bad_pk = bad.sig;
  if (bad_pk.empty()) throw Fatal("the model made no malformed key of the right length");
  std::vector<Step> steps = {
      {"SIGN with a stray B response " + std::string(aim_text(Aim::kLast)), false, Aim::kLast, 1, true, both,
       [&] {
         Job sign = r.sign_job(1, 0, msg);
         Expect e = expect_status(Status::kBusError, "SIGN with a late stray B response");
         uint64_t addr = sign.sig_addr;
         e.check = [&env, addr, want] {
           env.check(env.mem.read(addr, want.size()) == want, "SIGN with a late stray: its signature was changed");
         };
         return env.post(sign, e);
       }},
      {"VERIFY with a stray R beat " + std::string(aim_text(Aim::kDecided)), true, Aim::kDecided, 1, true, both,
       [&] { return env.verify_job(0, 1, s.msg, s.sig, Status::kBusError, "VERIFY with a late stray R beat"); }},
      {"KEYGEN into a full slot with a stray B response " + std::string(aim_text(Aim::kDecided)), false,
       Aim::kDecided, 1, true, both,
       [&] { return r.keygen(1, Status::kBusError, "KEYGEN into a full slot with a late stray B response"); }},
      {"IMPORT_PK of a malformed key with a stray R beat " + std::string(aim_text(Aim::kLast)), true, Aim::kLast, 4,
       false, both,
       [&] {
         return env.import_pk(0, 4, bad_pk, Status::kBusError, "IMPORT_PK of a malformed key with a late stray");
       }},
      {"ZEROIZE_SLOT with a stray B response " + std::string(aim_text(Aim::kLast)), false, Aim::kLast, 2, false,
       1u << 1,
       [&] {
         return env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 2),
                         expect_status(Status::kBusError, "ZEROIZE_SLOT with a late stray B response"));
       }},
  };
  for (const Step& step : steps) {
    unsigned index = step.post();
    LateStray stray = hit(env, {Kind::kKeygen, step.read, step.slot}, step.aim, index);
    expect_aim(env, stray, step.aim, step.what, step.slot_valid);
    const Completion* cpl = completion_of(env, index);
    env.check(cpl && cpl->status == CEL_ST_BUS_ERROR && cpl->out_bytes == 0,
              step.what + ": the record does not read BUS_ERROR with zero bytes");
    expect_no_alarm(env, step.what);
    expect_slots(env, step.slots, step.what);
  }

  // slot 1 still signs as the model does
  Job again = r.sign_job(1, CEL_FLAG_VERIFY_AFTER_SIGN, msg);
  Expect e = expect_status(Status::kOk, "SIGN after the late strays", r.d.sig_bytes);
  uint64_t addr = again.sig_addr;
  e.check = [&env, addr, want] {
    env.check(env.mem.read(addr, want.size()) == want, "SIGN after the late strays differs from the model");
  };
  env.post(again, e);
  ring_and_drain(env);
  expect_no_alarm(env, "SIGN after the late strays");
}

// A lifecycle change while the revoke's KEY_ZEROIZE runs zeroizes every slot
// and cuts that command short. The revoke still ends at once, so the engine
// is idle again within a few hundred cycles with LC_CHANGE as the only
// alarm cause, and an IMPORT_PK and a VERIFY then run as the model says.
void late_stray_lifecycle(Env& env) {
  Rig r(env);
  Key imported = key_for(r.ps, env.seed * 100 + 67);
  r.keygen(1, Status::kOk, "KEYGEN into slot 1");
  ring_and_drain(env);
  const std::string what = "lifecycle change in the zeroize of a revoked IMPORT_PK slot";

  unsigned index = env.import_pk(0, 5, imported.pk, Status::kBusError, what + ": IMPORT_PK");
  LateStray stray(env, true, Aim::kLast, index, 5);
  fault::Signal seq_state(kDut + ".u_seq.state_q");
  fault::Signal key_state(kDut + ".u_keys.state_q");
  uint64_t changed = 0;
  run_with(env, [&] {
    stray.poll();
    if (!changed && stray.arrived && seq_state.get()[0] == kSeqScrub && key_state.get()[0] == kKeysZero) {
      changed = env.cycle;
      env.lc_state = CEL_LC_PROD;
      std::printf("[%" PRIu64 "] TEST to PROD during the revoke's KEY_ZEROIZE\n", env.cycle);
    }
  });
  expect_aim(env, stray, Aim::kLast, what);
  env.check(changed != 0, what + ": the revoke's KEY_ZEROIZE was never seen running");
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 3000,
                 what + ": STATUS.IDLE after the revoke");
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  env.check(!(cause & ~(CEL_ALARM_LC_CHANGE)), what + ": ALARM_CAUSE " + hex32(cause) + " beyond LC_CHANGE");
  expect_alarm(env, CEL_ALARM_LC_CHANGE, what);
  expect_slots(env, 0, what);

  env.import_pk(0, 5, imported.pk, Status::kOk, what + ": IMPORT_PK in PROD");
  SignedMsg t = sign_for(r.ps, imported, env.seed * 100 + 87, 39);
  env.verify_job(0, 5, t.msg, t.sig, Status::kOk, what + ": VERIFY in PROD");
  ring_and_drain(env);
  expect_no_alarm(env, what + ": jobs in PROD");
  env.lc_state = CEL_LC_TEST;
}

// A set load discards a presign parked on another set while an IMPORT_PK
// runs, so the scrub of its working memory starts when the IMPORT_PK's result
// is taken. A stray with the record's first beat then makes the revoke due
// while that scrub runs: the revoke follows the scrub, ends before the next
// job starts, and that job (an IMPORT_PK into the same slot) ends OK.
void late_stray_behind_scrub(Env& env) {
  Rig r(env);
  Key imported = key_for(r.ps, env.seed * 100 + 69);
  env.check(env.load_set(1, r.ps) == cel::LoadResult::kOk, "load of set 1");
  r.keygen(1, 3, Status::kOk, "KEYGEN into slot 3 of set 1");
  env.post(plain_job(env, CEL_OP_PRESIGN, 1, 3), expect_status(Status::kOk, "PRESIGN on slot 3 of set 1"));
  ring_and_drain(env);
  env.check(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED, "no presign parked after the PRESIGN");
  const std::string what = "stray B response with the record's first beat while a presign scrub runs";

  unsigned index = env.import_pk(0, 5, imported.pk, Status::kBusError, what + ": IMPORT_PK");
  env.import_pk(0, 5, imported.pk, Status::kOk, what + ": IMPORT_PK into the same slot");
  SignedMsg t = sign_for(r.ps, imported, env.seed * 100 + 89, 43);
  env.verify_job(0, 5, t.msg, t.sig, Status::kOk, what + ": VERIFY under the imported key");

  LateStray stray(env, false, Aim::kLast, index, 5);
  fault::Signal seq_state(kDut + ".u_seq.state_q");
  fault::Signal revoke(kDut + ".u_seq.u_state.revoke_q");
  std::function<bool()> held = running_job(index);
  uint64_t due = 0, scrub_start = 0;
  bool due_in_scrub = false;
  env.hooks.push_back([&] {
    stray.poll();
    uint32_t state = seq_state.get()[0];
    if (!scrub_start && stray.decided && state == kSeqScrub) scrub_start = env.cycle;
    if (!due && revoke.get()[0] != 0) {
      due = env.cycle;
      due_in_scrub = state == kSeqScrub;
      std::printf("[%" PRIu64 "] revoke due, sequencer %s\n", env.cycle,
                  due_in_scrub ? "in a scrub" : "not in a scrub");
    }
  });
  env.doorbell();
  try {
    env.wait_until([&] { return seq_state.get()[0] == kSeqRun && held(); }, 200000, what + ": the IMPORT_PK running");
    env.check(env.load_set(1, r.ps) == cel::LoadResult::kOk, what + ": load of set 1 during the IMPORT_PK");
    env.drain(600000);
  } catch (...) {
    env.hooks.pop_back();
    throw;
  }
  env.hooks.pop_back();

  expect_aim(env, stray, Aim::kLast, what);
  env.check(scrub_start != 0 && scrub_start < stray.first_beat,
            what + ": the scrub did not start before the record's first beat");
  env.check(due != 0 && due_in_scrub, what + ": the revoke did not fall due while the scrub ran");
  env.check(stray.cleared != 0, what + ": the slot's valid bit never cleared");
  if (stray.cleared && stray.counted)
    std::printf("%s: slot cleared %" PRId64 " cycles after CPL_PROD counts the record\n", what.c_str(),
                static_cast<int64_t>(stray.cleared) - static_cast<int64_t>(stray.counted));
  const Completion* cpl = completion_of(env, index);
  env.check(cpl && cpl->status == CEL_ST_BUS_ERROR && cpl->out_bytes == 0,
            what + ": the record does not read BUS_ERROR with zero bytes");
  expect_not_parked(env, what);
  expect_no_alarm(env, what);
  expect_slots(env, 1u << 3 | 1u << 5, what);
}

Register r_keygen_b("fault_late_bus_keygen_b", [](Env& env) { late_stray_in_window(env, {Kind::kKeygen, false}); });
Register r_keygen_r("fault_late_bus_keygen_r", [](Env& env) { late_stray_in_window(env, {Kind::kKeygen, true}); });
Register r_import_b("fault_late_bus_import_b", [](Env& env) { late_stray_in_window(env, {Kind::kImport, false}); });
Register r_import_r("fault_late_bus_import_r", [](Env& env) { late_stray_in_window(env, {Kind::kImport, true}); });
Register r_scrub("fault_late_bus_scrub", late_stray_behind_scrub);
Register r_lifecycle("fault_late_bus_lifecycle", late_stray_lifecycle);
Register r_other("fault_late_bus_other", late_stray_other_jobs);
Register r_keygen_after("fault_late_bus_keygen_after",
                        [](Env& env) { late_stray_after_window(env, {Kind::kKeygen, false}); });
Register r_import_after("fault_late_bus_import_after",
                        [](Env& env) { late_stray_after_window(env, {Kind::kImport, true}); });

}  // namespace
}  // namespace tb

#endif
