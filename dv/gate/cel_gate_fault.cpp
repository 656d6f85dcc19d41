// Directed upsets in flops of the synthesized netlist, named as synthesis named them.
// Only the gate-level fault build defines CEL_GATE_FAULT.
#ifdef CEL_GATE_FAULT

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <memory>

#include "cel_fault.h"
#include "tb_util.h"
#include "verilated_vpi.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

// NETLIST FLOPS

// The netlist sits in the shell as u_netlist. Its flops are cells whose state
// the gate-level flop model (cel_gate_flops.sv) holds in state_q.
const std::string kNetlist = "cel_top_tb.u_dut.u_netlist";
const char* const kState = "state_q";

// Synthesis names a flop after its register bit and adds the kind of flop it
// built: plain, with an enable, a synchronous clear, or an asynchronous clear
// or set.
const char* const kKinds[] = {"$_DFF_P_",    "$_DFFE_PP_",    "$_DFF_PN0_",   "$_DFFE_PN0P_",
                              "$_DFF_PN1_",  "$_DFFE_PN1P_",  "$_SDFF_PP0_",  "$_SDFFE_PP0P_",
                              "$_SDFF_PP1_", "$_SDFFE_PP1P_", "$_DFFE_PN0N_", "$_DFFE_PN1N_"};

bool exists(const std::string& name) {
  std::string full = "TOP." + name;
  return vpi_handle_by_name(const_cast<PLI_BYTE8*>(full.c_str()), nullptr) != nullptr;
}

// The state variable of the flop that holds bit `bit` of `reg`, given by its
// RTL path below cel_top (bit -1 for a one-bit register). A register of a
// module that synthesis kept apart is "instance/register", as in the netlist.
std::string flop_var(const std::string& reg, int bit) {
  std::string scope = kNetlist;
  std::string leaf = reg;
  size_t slash = reg.find('/');
  if (slash != std::string::npos) {
    scope += ".\\" + reg.substr(0, slash) + " ";
    leaf = reg.substr(slash + 1);
  }
  std::string base = leaf + (bit >= 0 ? "[" + std::to_string(bit) + "]" : "");
  std::vector<std::string> found;
  for (const char* kind : kKinds) {
    std::string name = scope + ".\\" + base + kind + " ." + kState;
    if (exists(name)) found.push_back(name);
  }
  if (found.size() != 1)
    throw Fatal(std::to_string(found.size()) + " flops of the netlist hold " + base + " below " + scope +
                " (none means synthesis removed or merged it, or the flop model is not in place)");
  return found.front();
}

// A register of the netlist, bit by bit, read for conditions.
class NetReg {
 public:
  NetReg(const std::string& reg, unsigned width) {
    for (unsigned b = 0; b < width; ++b) bits_.emplace_back(flop_var(reg, width == 1 ? -1 : static_cast<int>(b)));
  }
  uint64_t value() const {
    uint64_t v = 0;
    for (size_t b = 0; b < bits_.size(); ++b) v |= static_cast<uint64_t>(bits_[b].bit(0)) << b;
    return v;
  }

 private:
  std::vector<fault::Signal> bits_;
};

// BENCH

struct Upset {
  std::string what;
  std::string reg;  // RTL path below cel_top, "instance/register" inside a kept module
  int bit;          // -1 for a one-bit register
  uint32_t cause;   // ALARM_CAUSE bit the FAULT must raise
  uint32_t slots;   // SLOT_VALID after the FAULT
  bool clean;       // no signature byte may be left in the buffer
  // true in the cycle of the upset; cycles counts from the SIGN's doorbell
  std::function<std::function<bool(uint64_t cycles)>()> when;
};

void set_test_seeds(Env& env, const Bytes& seed, const Bytes& salt) {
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

Expect keygen_expect(Env& env, const Key& key, uint64_t addr, const std::string& what) {
  Expect e = expect_status(Status::kOk, what, static_cast<uint32_t>(key.pk.size()));
  Env* envp = &env;
  Bytes pk = key.pk;
  e.check = [envp, pk, addr, what] {
    envp->check(envp->mem.read(addr, pk.size()) == pk, what + ": public key differs from the model");
  };
  return e;
}

unsigned post_keygen(Env& env, const ParamSet& ps, const Key& key, unsigned slot, const std::string& what) {
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot);
  job.pk_len = static_cast<uint32_t>(key.pk.size());
  job.pk_addr = env.alloc(job.pk_len);
  return env.post(job, keygen_expect(env, key, job.pk_addr, what));
}

// KEYGEN into slot 0 and a key imported into slot 3, then a SIGN with verify
// after sign on tiny-r-t128 with one flop bit flipped. The SIGN must end with
// FAULT, no output bytes and the alarm, with the slots the fault leaves and,
// unless its status was already decided, no signature byte in its buffer. The
// ring must run on: a KEYGEN and a VERIFY after it match the model.
void sign_upset(Env& env, const Upset& u) {
  env.dut()->contextp()->assertOn(false);
  ParamSet ps = cel::test_set("tiny-r-t128");
  Derived d = cel::derive(ps);
  env.boot();
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
  env.ring_setup(16);
  env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_ALARM);
  Bytes seed = cel::test_bytes(env.seed * 100 + 1, 64);
  Bytes salt = cel::test_bytes(env.seed * 100 + 2, 64);
  set_test_seeds(env, seed, salt);
  Key key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));

  // the target is looked up before any job, so a missing flop fails at once
  fault::Signal target(flop_var(u.reg, u.bit));
  std::function<bool(uint64_t)> when = u.when();

  post_keygen(env, ps, key, 0, "KEYGEN into slot 0");
  Key other = key_for(ps, env.seed * 10 + 13);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);

  SignedMsg s = sign_for(ps, key, env.seed * 10 + 14, 211);
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
  job.msg_addr = env.place(s.msg);
  job.msg_len = static_cast<uint32_t>(s.msg.size());
  job.sig_len = d.sig_bytes + 16;
  job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
  env.post(job, expect_status(Status::kFault, "SIGN with " + u.what, 0));

  uint64_t start = env.cycle;
  uint64_t fired_at = 0;
  env.hooks.push_back([&] {
    if (fired_at || !when(env.cycle - start)) return;
    bool before = target.bit(0);
    target.flip(0);
    env.dut()->eval();
    fired_at = env.cycle;
    std::printf("[%" PRIu64 "] flipped %s (was %d), %" PRIu64 " cycles after the doorbell\n", env.cycle,
                target.name().c_str(), before, env.cycle - start);
  });
  env.doorbell();
  env.drain();
  env.hooks.pop_back();
  env.check(fired_at != 0, u.what + ": the upset never happened");

  const Completion& c = env.completions.back();
  Bytes buffer = env.mem.read(job.sig_addr, job.sig_len);
  size_t left = std::count_if(buffer.begin(), buffer.end(), [](uint8_t x) { return x != 0 && x != 0xEE; });
  if (u.clean) env.check(left == 0, u.what + ": " + std::to_string(left) + " signature bytes left in the buffer");
  uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
  bool alarm = env.dut()->alarm_o;
  env.check((cause & u.cause) == u.cause, u.what + ": ALARM_CAUSE " + hex32(cause) + ", expected bit " + hex32(u.cause));
  env.check(alarm, u.what + ": alarm_o low after the fault");
  uint32_t slots = env.read(CEL_REG_SLOT_VALID);
  env.check(slots == u.slots, u.what + ": SLOT_VALID " + hex32(slots) + ", expected " + hex32(u.slots));
  std::printf("gate-fault %s: status %u, %u output bytes, %zu signature bytes in the buffer, ALARM_CAUSE %s, alarm_o %d\n",
              env.test.c_str(), c.status, c.out_bytes, left, hex32(cause).c_str(), alarm);

  // the alarm clears, and the ring runs on
  env.write(CEL_REG_ALARM_CAUSE, cause);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0 && !env.dut()->alarm_o, u.what + ": the alarm does not clear");
  post_keygen(env, ps, key, 1, "KEYGEN after the fault");
  SignedMsg next = sign_for(ps, key, env.seed * 10 + 7, 45);
  env.verify_job(0, 1, next.msg, next.sig, Status::kOk, "VERIFY after the fault");
  ring_and_drain(env);
  uint32_t after = env.read(CEL_REG_ALARM_CAUSE);
  env.check(after == 0 && !env.dut()->alarm_o, u.what + ": ALARM_CAUSE " + hex32(after) + " after the next jobs");
}

// CONDITIONS

// a number of cycles after the doorbell
std::function<std::function<bool(uint64_t)>()> after(uint64_t cycles) {
  return [cycles] { return [cycles](uint64_t n) { return n == cycles; }; };
}

// the nth cycle in round `round` of the sequencer in which the shadow state
// runs in lockstep
std::function<std::function<bool(uint64_t)>()> lockstep_in_round(unsigned round, unsigned nth) {
  return [round, nth] {
    auto counter = std::make_shared<NetReg>("u_seq.round_q", 10);
    auto lockstep = std::make_shared<NetReg>("u_shake.u_ctrl.lockstep_q", 1);
    auto seen = std::make_shared<unsigned>(0);
    return [=](uint64_t) { return counter->value() == round && lockstep->value() && ++*seen == nth; };
  };
}

// the first cycle of round `round` of the sequencer
std::function<std::function<bool(uint64_t)>()> in_round(unsigned round) {
  return [round] {
    auto counter = std::make_shared<NetReg>("u_seq.round_q", 10);
    return [=](uint64_t) { return counter->value() == round; };
  };
}

// the job queue holds the decided status while the completion waits for the
// data writes
std::function<std::function<bool(uint64_t)>()> completion_waits() {
  return [] {
    // JOB_CPL_WAIT, coded at distance three (D3_CODE[4])
    auto state = std::make_shared<NetReg>("u_jobq.state_q", 7);
    return [=](uint64_t) { return state->value() == 0x2a; };
  };
}

// an e' store word leaves the read pipeline's decoder (read stage 1)
std::function<std::function<bool(uint64_t)>()> estore_word_out() {
  return [] {
    auto stage = std::make_shared<NetReg>("u_mat.u_estore.rd_stage_q", 2);
    return [=](uint64_t) { return (stage->value() & 2u) != 0; };
  };
}

// TESTS

// A running job's fault zeroizes its own slot and leaves slot 3. A fault after
// the status is decided is one outside a job, which keeps every key, and the
// signature bytes already written stay in the buffer.
const uint32_t kSlot0 = 1u << 0;
const uint32_t kSlot3 = 1u << 3;

const Upset kUpsets[] = {
    {"a shadow Keccak state bit flipped in round 2", "u_shake.u_shadow/state_q", 1234, CEL_ALARM_KECCAK, kSlot3,
     true, lockstep_in_round(2, 3)},
    {"a main Keccak state bit flipped in round 2", "u_shake.u_main/state_q", 1234, CEL_ALARM_KECCAK, kSlot3, true,
     lockstep_in_round(2, 3)},
    {"the complement bit of the arithmetic command register's valid pair flipped in round 2",
     "u_seq.u_issue.u_arith_reg.valid_n_q", -1, CEL_ALARM_PARITY, kSlot3, true, in_round(2)},
    {"a job state bit flipped", "u_seq.state_q", 3, CEL_ALARM_ILLEGAL_STATE, kSlot3, true, after(2500)},
    {"a PC bit flipped in round 3", "u_seq.u_pc.pc_q", 2, CEL_ALARM_ILLEGAL_STATE, kSlot3, true, in_round(3)},
    {"a held status bit of the job queue flipped while the completion waits", "u_jobq.status_q", 0,
     CEL_ALARM_PARITY, kSlot0 | kSlot3, false, completion_waits()},
    // The next two flops were joined with an equal one before they were kept.
    // Bit 0 of the e' store's index copy in read stage 1 (flat bit 9) must
    // fail its compare with the read address, which stays as it was.
    {"bit 0 of the e' store's word index copy flipped as its word leaves the decoder", "u_mat.u_estore.rd_index_q", 9,
     CEL_ALARM_SRAM_DED, kSlot3, true, estore_word_out()},
    // Bit 14 of the microcode word was bit 10's twin under the word parity.
    {"bit 14 of the microcode word flipped in round 3", "u_seq.u_pc.word_q", 14, CEL_ALARM_ILLEGAL_STATE, kSlot3,
     true, in_round(3)},
};

Register r_shadow("gate_fault_keccak_shadow", [](Env& env) { sign_upset(env, kUpsets[0]); });
Register r_main("gate_fault_keccak_main", [](Env& env) { sign_upset(env, kUpsets[1]); });
Register r_valid("gate_fault_cmd_valid", [](Env& env) { sign_upset(env, kUpsets[2]); });
Register r_state("gate_fault_state", [](Env& env) { sign_upset(env, kUpsets[3]); });
Register r_pc("gate_fault_pc", [](Env& env) { sign_upset(env, kUpsets[4]); });
Register r_jobq("gate_fault_jobq_status", [](Env& env) { sign_upset(env, kUpsets[5]); });
Register r_index("gate_fault_estore_index", [](Env& env) { sign_upset(env, kUpsets[6]); });
Register r_word("gate_fault_uword", [](Env& env) { sign_upset(env, kUpsets[7]); });

}  // namespace
}  // namespace tb

#endif
