// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <memory>
#include <set>

#include "cel_fault.h"
#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

const std::string kDut = "cel_top_tb.u_dut";

// TARGETS

std::vector<fault::Target> macros(const std::string& scope, const std::string& within = "") {
  return fault::find(kDut + scope, [&](const std::string& leaf, const std::string& full) {
    return leaf == "mem" && full.find(within) != std::string::npos;
  });
}

std::vector<fault::Target> matrix_bank() { return macros(".u_mat", ".g_half["); }
std::vector<fault::Target> e_store() { return macros(".u_mat.u_estore"); }
std::vector<fault::Target> seed_tree() { return macros(".u_tree.u_sign.u_seed_mem"); }
std::vector<fault::Target> merkle_tree() { return macros(".u_tree.u_sign.u_merkle_mem"); }
std::vector<fault::Target> key_seeds() { return macros(".u_keys", ".u_seed_ram."); }
std::vector<fault::Target> key_syndromes() { return macros(".u_keys", ".u_s_ram."); }
std::vector<fault::Target> gx_tables() { return macros(".u_arith.u_tables"); }
std::vector<fault::Target> dma_buffer() { return macros(".u_dma.u_data_rd"); }
std::vector<fault::Target> lane0() { return macros(".u_mat", ".g_half[0].g_lane[0]."); }

std::vector<fault::Target> first_of(const std::vector<fault::Target>& all, const std::string& within) {
  std::vector<fault::Target> out;
  for (const fault::Target& t : all)
    if (t.name.find(within) != std::string::npos) out.push_back(t);
  if (out.empty()) throw Fatal("no macro of the group matches " + within);
  return out;
}

std::string bits_text(const std::vector<unsigned>& bits) {
  std::string s;
  for (unsigned b : bits) s += (s.empty() ? "" : ",") + std::to_string(b);
  return s;
}

// INJECTION

// Flips bits of the first macro word written after arm(), before any later
// clock edge, so the next read of that word sees the error.
class WriteTrap {
 public:
  WriteTrap(Env& env, const std::vector<fault::Target>& arrays, std::vector<unsigned> bits)
      : env_(env), snapshot_(arrays), bits_(std::move(bits)) {}
  void arm() {
    snapshot_.take();
    armed_ = true;
  }
  void poll() {
    if (!armed_ || fired_) return;
    auto hit = snapshot_.changed();
    if (hit.first < 0) return;
    fault::Signal word(snapshot_.arrays()[hit.first].name, hit.second);
    for (unsigned b : bits_) word.flip(b);
    env_.dut()->eval();
    fired_ = true;
    where_ = word.name();
    std::printf("[%" PRIu64 "] flipped bits %s of %s\n", env_.cycle, bits_text(bits_).c_str(), where_.c_str());
  }
  bool fired() const { return fired_; }

 private:
  Env& env_;
  fault::Snapshot snapshot_;
  std::vector<unsigned> bits_;
  bool armed_ = false, fired_ = false;
  std::string where_;
};

// Flips bits of a flop the first time cond() holds.
class FlopUpset {
 public:
  FlopUpset(Env& env, const std::string& name, std::function<std::vector<unsigned>(const fault::Signal&)> bits,
            std::function<bool()> cond)
      : env_(env), signal_(name), bits_(std::move(bits)), cond_(std::move(cond)) {}
  void poll() {
    if (fired_ || !cond_()) return;
    std::vector<unsigned> bits = bits_(signal_);
    std::string before = signal_.width() <= 64 ? fault::hex(signal_.get()) : "wide";
    for (unsigned b : bits) signal_.flip(b);
    env_.dut()->eval();
    fired_ = true;
    std::printf("[%" PRIu64 "] flipped bits %s of %s (was %s)\n", env_.cycle, bits_text(bits).c_str(),
                signal_.name().c_str(), before.c_str());
  }
  bool fired() const { return fired_; }

 private:
  Env& env_;
  fault::Signal signal_;
  std::function<std::vector<unsigned>(const fault::Signal&)> bits_;
  std::function<bool()> cond_;
  bool fired_ = false;
};

std::function<std::vector<unsigned>(const fault::Signal&)> fixed(std::vector<unsigned> bits) {
  return [bits](const fault::Signal&) { return bits; };
}

// Rings the doorbell for the posted jobs and polls the injector every cycle until they complete.
void run_with(Env& env, const std::function<void()>& poll, uint64_t timeout = 1500000) {
  env.hooks.push_back(poll);
  env.doorbell();
  try {
    env.drain(timeout);
  } catch (...) {
    env.hooks.pop_back();
    throw;
  }
  env.hooks.pop_back();
}

// BENCH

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

struct Bench {
  Env& env;
  ParamSet ps;
  Derived d;
  Bytes seed, salt;
  Key key;  // the key every KEYGEN from the test seeds makes
  std::unique_ptr<fault::Snapshot> working;  // e' store and tree memories after the sweep

  Bench(Env& e, const std::string& set) : env(e), ps(cel::test_set(set)), d(cel::derive(ps)) {
    // an upset breaks the invariants the design's assertions check, on purpose
    env.dut()->contextp()->assertOn(false);
    env.boot();
    env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load of " + ps.name + " into set 0");
    env.ring_setup(16);
    env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_ALARM);
    seed = cel::test_bytes(env.seed * 100 + 1, 64);
    salt = cel::test_bytes(env.seed * 100 + 2, 64);
    set_test_seeds(env, seed, salt);
    key = cel::keygen(ps, Bytes(seed.begin(), seed.begin() + 2 * d.lb));
    std::vector<fault::Target> memories = e_store();
    for (auto group : {seed_tree(), merkle_tree()}) memories.insert(memories.end(), group.begin(), group.end());
    working = std::make_unique<fault::Snapshot>(memories);
  }

  unsigned keygen(unsigned set, unsigned slot, Status want, const std::string& what) {
    Job job = plain_job(env, CEL_OP_KEYGEN, set, slot);
    job.pk_addr = env.alloc(d.pk_bytes);
    job.pk_len = d.pk_bytes;
    Expect e = expect_status(want, what, want == Status::kOk ? d.pk_bytes : 0);
    if (want == Status::kOk) {
      Bytes pk = key.pk;
      uint64_t addr = job.pk_addr;
      Env* envp = &env;
      e.check = [envp, pk, addr, what] {
        envp->check(envp->mem.read(addr, pk.size()) == pk, what + ": public key differs from the model");
      };
    }
    return env.post(job, e);
  }

  SignedMsg message(uint64_t s, size_t len) const { return sign_for(ps, key, s, len); }
};

// FAULT ENDINGS

void expect_alarm(Env& env, uint32_t cause, const std::string& what) {
  uint32_t got = env.read(CEL_REG_ALARM_CAUSE);
  env.check((got & cause) == cause, what + ": ALARM_CAUSE " + hex32(got) + ", expected bit " + hex32(cause));
  env.check(env.dut()->alarm_o, what + ": alarm_o low after the fault");
  env.check(env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_ALARM, what + ": IRQ_STATUS.ALARM clear after the fault");
  env.write(CEL_REG_ALARM_CAUSE, got);
  env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  env.check(env.read(CEL_REG_ALARM_CAUSE) == 0 && !env.dut()->alarm_o, what + ": the alarm does not clear");
}

void expect_no_alarm(Env& env, const std::string& what) {
  uint32_t got = env.read(CEL_REG_ALARM_CAUSE);
  env.check(got == 0 && !env.dut()->alarm_o, what + ": ALARM_CAUSE " + hex32(got) + " without a fault");
}

// e, both v buffers, the e' store and both tree memories hold nothing of the job
void expect_cleared(Bench& b, const std::string& what) {
  Env& env = b.env;
  env.check(fault::Signal(kDut + ".u_mat.e_q").zero(), what + ": e not cleared");
  env.check(fault::Signal(kDut + ".u_mat.v_buf_o").zero(), what + ": v buffers not cleared");
  auto left = b.working->changes();
  if (!left.empty())
    env.error(what + ": " + std::to_string(left.size()) + " words of the e' store and tree memories differ from their " +
              "swept state, first " + b.working->arrays()[left[0].first].name + "[" + std::to_string(left[0].second) +
              "]");
}

void expect_slots(Env& env, uint32_t mask, const std::string& what) {
  uint32_t valid = env.read(CEL_REG_SLOT_VALID);
  env.check(valid == mask, what + ": SLOT_VALID " + hex32(valid) + ", expected " + hex32(mask));
}

// the ring runs on: a KEYGEN and a VERIFY under the new key, both against the model
void expect_next_jobs(Bench& b, unsigned slot, const std::string& what) {
  b.keygen(0, slot, Status::kOk, what + ": next KEYGEN");
  SignedMsg s = b.message(b.env.seed * 10 + 7, 45);
  b.env.verify_job(0, slot, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(b.env);
  expect_no_alarm(b.env, what + ": next jobs");
}

// KECCAK MISMATCH

void keccak_keygen(Env& env, const std::string& state) {
  Bench b(env, "tiny-r-t128");
  fault::Signal lockstep(kDut + ".u_shake.lockstep_q");
  unsigned seen = 0;
  FlopUpset upset(env, kDut + ".u_shake." + state + ".state_q", fixed({777}), [&] { return lockstep.bit(0) && ++seen == 5; });
  b.keygen(0, 0, Status::kFault, "KEYGEN with a flipped " + state + " bit");
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), "the shadow state ran in lockstep during KEYGEN");
  expect_alarm(env, CEL_ALARM_KECCAK, "Keccak " + state);
  expect_slots(env, 0, "KEYGEN fault");
  expect_cleared(b, "KEYGEN fault");
  expect_next_jobs(b, 1, "after the Keccak fault");
}
// Upsets 110 to 130 cycles after the doorbell of this KEYGEN hit a permutation
// that runs without the shadow state; the campaign saw OK with a wrong public key.
Register r_keccak_seed("fault_keccak_unshadowed_keygen", [](Env& env) {
  Bench b(env, "tiny-g-f128");
  uint64_t start = 0;
  FlopUpset upset(env, kDut + ".u_shake.u_main.state_q", fixed({1300}), [&] {
    if (!start) start = env.cycle;
    return env.cycle - start == 120;
  });
  b.keygen(0, 0, Status::kFault, "KEYGEN with a main state bit flipped 120 cycles after its doorbell");
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), "the upset happened");
  expect_alarm(env, CEL_ALARM_KECCAK, "Keccak main state 120 cycles into KEYGEN");
  expect_slots(env, 0, "KEYGEN fault");
  expect_cleared(b, "KEYGEN fault");
  expect_next_jobs(b, 1, "after the Keccak fault");
});
Register r_keccak_shadow("fault_keccak_keygen", [](Env& env) { keccak_keygen(env, "u_shadow"); });
Register r_keccak_main("fault_keccak_main_keygen", [](Env& env) { keccak_keygen(env, "u_main"); });

// SRAM ERRORS IN KEYGEN

// A KEYGEN with bits flipped in the first word written to the arrays. Two bits must end
// in FAULT, one bit in the model's public key with SEC_COUNT counting it.
void sram_keygen(Env& env, std::vector<fault::Target> (*group)(), const std::string& within, const std::string& what,
                 std::vector<unsigned> bits) {
  Bench b(env, "tiny-r-t128");
  WriteTrap trap(env, first_of(group(), within), bits);
  env.write(CEL_REG_SEC_COUNT, 0);
  bool ded = bits.size() == 2;
  b.keygen(0, 0, ded ? Status::kFault : Status::kOk, "KEYGEN with bits " + bits_text(bits) + " flipped in " + what);
  trap.arm();
  run_with(env, [&] { trap.poll(); });
  env.check(trap.fired(), what + ": no word written during KEYGEN");
  uint32_t sec = env.read(CEL_REG_SEC_COUNT);
  if (ded) {
    expect_alarm(env, CEL_ALARM_SRAM_DED, what);
    expect_slots(env, 0, what);
    expect_cleared(b, what);
  } else {
    env.check(sec >= 1, what + ": SEC_COUNT " + std::to_string(sec) + " after a corrected error");
    expect_no_alarm(env, what);
    expect_slots(env, 1, what);
  }
  expect_next_jobs(b, 1, what);
}
Register r_ded_matrix_kg("fault_ded_matrix_keygen", [](Env& env) {
  sram_keygen(env, matrix_bank, ".g_half[0].g_lane[0].", "the matrix bank", {0, 1});
});
Register r_sec_matrix_kg("fault_sec_matrix_keygen", [](Env& env) {
  sram_keygen(env, matrix_bank, ".g_half[0].g_lane[0].", "the matrix bank", {5});
});
Register r_ded_seed_kg("fault_ded_key_seed_keygen", [](Env& env) {
  sram_keygen(env, key_seeds, ".u_macro", "the key slot seed memory", {0, 1});
});
Register r_ded_s_kg("fault_ded_key_s_keygen", [](Env& env) {
  sram_keygen(env, key_syndromes, ".u_macro", "the key slot syndrome memory", {0, 1});
});

// SRAM ERRORS IN VERIFY

enum class Phase { kImport, kVerify };

// A VERIFY of a valid signature with bits flipped in the first word written to
// the arrays while the IMPORT_PK before it or the VERIFY itself runs.
void sram_verify(Env& env, std::vector<fault::Target> (*group)(), const std::string& within, const std::string& what,
                 std::vector<unsigned> bits, Phase phase) {
  Bench b(env, "tiny-r-t128");
  Key other = key_for(b.ps, env.seed * 10 + 3);
  SignedMsg s = sign_for(b.ps, other, env.seed * 10 + 4, 150);
  WriteTrap trap(env, first_of(group(), within), bits);
  bool ded = bits.size() == 2;
  env.import_pk(0, 2, other.pk, Status::kOk, "IMPORT_PK");
  if (phase == Phase::kImport) {
    trap.arm();
    run_with(env, [&] { trap.poll(); });
  } else {
    ring_and_drain(env);
  }
  env.write(CEL_REG_SEC_COUNT, 0);
  env.verify_job(0, 2, s.msg, s.sig, ded ? Status::kFault : Status::kOk,
                 "VERIFY with bits " + bits_text(bits) + " flipped in " + what);
  if (phase == Phase::kVerify) trap.arm();
  run_with(env, [&] { trap.poll(); });
  env.check(trap.fired(), what + ": no word written");
  uint32_t sec = env.read(CEL_REG_SEC_COUNT);
  if (ded) {
    expect_alarm(env, CEL_ALARM_SRAM_DED, what);
    expect_cleared(b, what);
  } else {
    env.check(sec >= 1, what + ": SEC_COUNT " + std::to_string(sec) + " after a corrected error");
    expect_no_alarm(env, what);
  }
  // a VERIFY's slot stays, as only signing jobs zeroize theirs
  expect_slots(env, 1u << 2, what);
  expect_next_jobs(b, 1, what);
}
Register r_ded_matrix_v("fault_ded_matrix_verify", [](Env& env) {
  sram_verify(env, matrix_bank, ".g_half[0].g_lane[0].", "the matrix bank", {0, 1}, Phase::kVerify);
});
Register r_ded_s_v("fault_ded_key_s_verify", [](Env& env) {
  sram_verify(env, key_syndromes, ".u_macro", "the key slot syndrome memory", {0, 1}, Phase::kImport);
});
Register r_sec_s_v("fault_sec_key_s_verify", [](Env& env) {
  sram_verify(env, key_syndromes, ".u_macro", "the key slot syndrome memory", {3}, Phase::kImport);
});
Register r_ded_dma_v("fault_ded_dma_verify", [](Env& env) {
  sram_verify(env, dma_buffer, ".g_tile[0].", "the DMA read buffer", {0, 1}, Phase::kVerify);
});
Register r_sec_dma_v("fault_sec_dma_verify", [](Env& env) {
  sram_verify(env, dma_buffer, ".g_tile[0].", "the DMA read buffer", {2}, Phase::kVerify);
});

// g^x tables: bits flipped in every word the load of set 1 wrote, in both copies
void gx_errors(Env& env, uint8_t op, std::vector<unsigned> bits) {
  Bench b(env, "tiny-r-t128");
  fault::Snapshot tables(gx_tables());
  env.check(env.load_set(1, b.ps) == cel::LoadResult::kOk, "load of set 1");
  auto written = tables.changes();
  env.check(!written.empty(), "the load of set 1 wrote no g^x table word");
  for (auto [array, word] : written) {
    fault::Signal w(tables.arrays()[array].name, word);
    for (unsigned bit : bits) w.flip(bit);
  }
  std::printf("flipped bits %s in %zu g^x table words\n", bits_text(bits).c_str(), written.size());
  bool ded = bits.size() == 2;
  env.write(CEL_REG_SEC_COUNT, 0);
  std::string what = std::string(op == CEL_OP_KEYGEN ? "KEYGEN" : "VERIFY") + " on set 1 with bits " +
                     bits_text(bits) + " flipped in its g^x table";
  if (op == CEL_OP_KEYGEN) {
    b.keygen(1, 0, ded ? Status::kFault : Status::kOk, what);
  } else {
    env.import_pk(1, 0, b.key.pk, Status::kOk, "IMPORT_PK on set 1");
    SignedMsg s = b.message(env.seed * 10 + 5, 64);
    env.verify_job(1, 0, s.msg, s.sig, ded ? Status::kFault : Status::kOk, what);
  }
  ring_and_drain(env);
  uint32_t sec = env.read(CEL_REG_SEC_COUNT);
  if (ded) {
    expect_alarm(env, CEL_ALARM_SRAM_DED, what);
    expect_slots(env, op == CEL_OP_KEYGEN ? 0 : 1, what);
    expect_cleared(b, what);
  } else {
    env.check(sec >= 1, what + ": SEC_COUNT " + std::to_string(sec) + " after corrected errors");
    expect_no_alarm(env, what);
    expect_slots(env, 1, what);
  }
  expect_next_jobs(b, 1, what);
}
Register r_ded_gx_kg("fault_ded_gx_keygen", [](Env& env) { gx_errors(env, CEL_OP_KEYGEN, {0, 1}); });
Register r_ded_gx_v("fault_ded_gx_verify", [](Env& env) { gx_errors(env, CEL_OP_VERIFY, {0, 1}); });
Register r_sec_gx_v("fault_sec_gx_verify", [](Env& env) { gx_errors(env, CEL_OP_VERIFY, {4}); });

// SEQUENCER STATE, COUNTERS AND WATCHDOG

// Runs a job with an upset of a cel_seq flop. want FAULT and cause, or a time-out when hang is set.
void seq_upset(Env& env, uint8_t op, const std::string& flop, std::function<std::vector<unsigned>(const fault::Signal&)> bits,
               std::function<bool(Env&)> cond, uint32_t cause, const std::string& what, uint64_t timeout = 400000) {
  Bench b(env, "tiny-r-t128");
  SignedMsg s = b.message(env.seed * 10 + 6, 200);
  if (op == CEL_OP_VERIFY) {
    env.import_pk(0, 2, b.key.pk, Status::kOk, "IMPORT_PK");
    ring_and_drain(env);
  }
  uint64_t start = env.cycle;
  FlopUpset upset(env, kDut + ".u_seq." + flop, std::move(bits), [&] { return cond(env); });
  if (op == CEL_OP_KEYGEN)
    b.keygen(0, 0, Status::kFault, "KEYGEN with " + what);
  else
    env.verify_job(0, 2, s.msg, s.sig, Status::kFault, "VERIFY with " + what);
  run_with(env, [&] { upset.poll(); }, timeout);
  env.check(upset.fired(), what + ": the upset condition never held");
  std::printf("job ended %" PRIu64 " cycles after its doorbell\n", env.cycle - start);
  expect_alarm(env, cause, what);
  expect_slots(env, op == CEL_OP_KEYGEN ? 0 : 1u << 2, what);
  expect_cleared(b, what);
  expect_next_jobs(b, 1, what);
}

// cycles after the doorbell, while the job runs
std::function<bool(Env&)> after(uint64_t cycles) {
  auto start = std::make_shared<uint64_t>(0);
  return [start, cycles](Env& env) {
    if (!*start) *start = env.cycle;
    return env.cycle - *start >= cycles;
  };
}

std::function<bool(Env&)> in_round(unsigned round) {
  auto signal = std::make_shared<fault::Signal>(kDut + ".u_seq.round_q");
  return [signal, round](Env&) { return signal->get()[0] == round; };
}

// a scoreboard count of four bits per unit, with one parity bit per unit
const unsigned kCountBits = 4;

// The lowest clear bit from `from` up of the first unit with commands outstanding, so its count rises.
std::function<std::vector<unsigned>(const fault::Signal&)> busy_count(unsigned from, std::shared_ptr<int> unit) {
  return [=](const fault::Signal& count) {
    std::vector<uint32_t> v = count.get();
    for (unsigned u = 0; u < count.width() / kCountBits; ++u) {
      unsigned n = (v[u * kCountBits / 32] >> (u * kCountBits % 32)) & 0xFu;
      if (!n) continue;
      *unit = static_cast<int>(u);
      for (unsigned b = from; b < kCountBits; ++b)
        if (!((n >> b) & 1u)) return std::vector<unsigned>{u * kCountBits + b};
      throw Fatal("the busy unit's count has no clear bit");
    }
    throw Fatal("no unit had a command outstanding");
  };
}

std::function<bool(Env&)> unit_busy(std::function<bool(Env&)> when) {
  auto count = std::make_shared<fault::Signal>(kDut + ".u_seq.u_board.count_q");
  return [count, when](Env& env) {
    if (!when(env)) return false;
    for (uint32_t w : count->get())
      if (w) return true;
    return false;
  };
}

Register r_state_kg("fault_state_keygen", [](Env& env) {
  seq_upset(env, CEL_OP_KEYGEN, "state_q", fixed({1}), after(300), CEL_ALARM_ILLEGAL_STATE, "a job state bit flipped");
});
Register r_pc_kg("fault_pc_keygen", [](Env& env) {
  seq_upset(env, CEL_OP_KEYGEN, "u_pc.pc_q", fixed({0}), after(400), CEL_ALARM_ILLEGAL_STATE, "a PC bit flipped");
});
Register r_pc_v("fault_pc_verify", [](Env& env) {
  seq_upset(env, CEL_OP_VERIFY, "u_pc.pc_q", fixed({9}), in_round(2), CEL_ALARM_ILLEGAL_STATE, "a PC bit flipped in round 2");
});
Register r_loop_v("fault_loop_verify", [](Env& env) {
  seq_upset(env, CEL_OP_VERIFY, "loop_q", fixed({2}), in_round(3), CEL_ALARM_ILLEGAL_STATE,
            "a loop state bit flipped in round 3");
});
Register r_round_v("fault_parity_round_verify", [](Env& env) {
  seq_upset(env, CEL_OP_VERIFY, "round_q", fixed({3}), in_round(1), CEL_ALARM_PARITY,
            "a round counter bit flipped in round 1");
});
Register r_board_kg("fault_parity_board_keygen", [](Env& env) {
  auto unit = std::make_shared<int>(-1);
  seq_upset(env, CEL_OP_KEYGEN, "u_board.count_q", busy_count(0, unit), unit_busy(after(200)), CEL_ALARM_PARITY,
            "a scoreboard count bit flipped");
});

// A count raised with its parity bit flipped too passes the parity check, so
// the wait on that unit never ends and only the watchdog can end the job.
void watchdog(Env& env, uint8_t op, std::function<bool(Env&)> when, const std::string& what) {
  auto unit = std::make_shared<int>(-1);
  auto pick = busy_count(1, unit);
  auto both = [pick, unit](const fault::Signal& count) {
    std::vector<unsigned> bits = pick(count);
    fault::Signal parity(kDut + ".u_seq.u_board.parity_q");
    parity.flip(static_cast<unsigned>(*unit));
    return bits;
  };
  seq_upset(env, op, "u_board.count_q", both, unit_busy(when), CEL_ALARM_WATCHDOG, what, 400000);
}
Register r_wd_kg("fault_watchdog_keygen", [](Env& env) {
  watchdog(env, CEL_OP_KEYGEN, after(200), "a unit's count raised with its parity");
});
Register r_wd_v("fault_watchdog_verify_round", [](Env& env) {
  watchdog(env, CEL_OP_VERIFY, in_round(2), "a unit's count raised with its parity in round 2");
});

// A very slow bus alone never trips the watchdog.
Register r_slow("fault_slow_bus_verify", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  SignedMsg s = b.message(env.seed * 10 + 8, 300);
  env.import_pk(0, 2, b.key.pk, Status::kOk, "IMPORT_PK");
  ring_and_drain(env);
  env.mem.cfg.read_latency = 70000;
  uint64_t start = env.cycle;
  env.verify_job(0, 2, s.msg, s.sig, Status::kOk, "VERIFY with a read latency of 70,000 cycles");
  ring_and_drain(env, 3000000);
  env.check(env.cycle - start > 70000, "the VERIFY waited for the slow reads");
  std::printf("VERIFY took %" PRIu64 " cycles\n", env.cycle - start);
  expect_no_alarm(env, "slow bus");
  env.mem.cfg.read_latency = 20;
  expect_next_jobs(b, 1, "after the slow bus");
});

// SQUEEZE BUDGET

// KEYGEN on a set whose e budget is one byte below what the model needs.
Register r_budget_kg("fault_budget_keygen", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  Bytes seed_sk(b.seed.begin(), b.seed.begin() + 2 * b.d.lb);
  auto faults = [&](unsigned budget) {
    ParamSet ps = b.ps;
    ps.budget.e = budget;
    try {
      cel::keygen(ps, seed_sk);
      return false;
    } catch (const cel::BudgetFault&) {
      return true;
    }
  };
  unsigned lo = 1, hi = b.ps.budget.e;
  while (lo < hi) {
    unsigned mid = (lo + hi) / 2;
    if (faults(mid))
      lo = mid + 1;
    else
      hi = mid;
  }
  env.check(lo > 1 && faults(lo - 1) && !faults(lo), "the model's least e budget");
  ParamSet shorter = b.ps;
  shorter.budget.e = lo - 1;
  std::printf("e budget %u bytes, the model needs %u\n", b.ps.budget.e, lo);
  env.check(env.load_set(1, shorter) == cel::LoadResult::kOk, "load of the set with a short e budget");
  b.keygen(1, 0, Status::kFault, "KEYGEN with the e budget one byte short");
  ring_and_drain(env);
  expect_alarm(env, CEL_ALARM_BUDGET, "budget");
  expect_slots(env, 0, "budget");
  expect_cleared(b, "budget");
  expect_next_jobs(b, 1, "after the budget fault");
});

// FAULTS IN SIGN

struct Injection {
  std::function<void()> setup;   // after boot, before the KEYGEN
  std::function<void()> before;  // after the KEYGEN, before the SIGN is posted
  std::function<void()> poll;    // every cycle of the SIGN
  std::function<bool()> fired;
  unsigned set = 0;
};

// KEYGEN into slot 0 and a key imported into slot 3, then a SIGN with verify
// after sign under the injection. cause 0 means a corrected error: the SIGN
// must match the model and SEC_COUNT count it.
void sign_fault(Env& env, const std::string& what, uint32_t cause, const std::function<Injection(Bench&)>& make,
                bool every_slot = false, bool presign = false) {
  Bench b(env, "tiny-r-t128");
  Injection inj = make(b);
  if (inj.setup) inj.setup();
  b.keygen(inj.set, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 13);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  if (presign) env.post(plain_job(env, CEL_OP_PRESIGN, inj.set, 0), expect_status(Status::kOk, "PRESIGN"));
  ring_and_drain(env);
  if (presign)
    env.check(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED, what + ": no presign parked after the PRESIGN");
  if (inj.before) inj.before();
  env.write(CEL_REG_SEC_COUNT, 0);

  SignedMsg s = b.message(env.seed * 10 + 14, 211);
  Job job = plain_job(env, CEL_OP_SIGN, inj.set, 0);
  job.flags = CEL_FLAG_VERIFY_AFTER_SIGN | (presign ? CEL_FLAG_USE_PRESIGN : 0);
  job.msg_addr = env.place(s.msg);
  job.msg_len = static_cast<uint32_t>(s.msg.size());
  job.sig_len = b.d.sig_bytes + 16;
  job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
  Bytes want = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                         Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), s.msg);
  Expect e = expect_status(cause ? Status::kFault : Status::kOk, "SIGN with " + what, cause ? 0 : b.d.sig_bytes);
  if (!cause) {
    uint64_t addr = job.sig_addr;
    Env* envp = &env;
    e.check = [envp, addr, want, what] {
      envp->check(envp->mem.read(addr, want.size()) == want, what + ": signature differs from the model");
    };
  }
  env.post(job, e);
  size_t ar_from = env.mem.ar_log.size();
  run_with(env, inj.poll ? inj.poll : std::function<void()>([] {}));
  std::printf("the SIGN read %s message and %s signature buffer bytes\n",
              fully_read(env, ar_from, job.msg_addr, job.msg_len, nullptr) ? "all" : "not all",
              any_read(env, ar_from, job.sig_addr, job.sig_len) ? "some" : "no");
  env.check(!inj.fired || inj.fired(), what + ": the injection never happened");

  uint32_t sec = env.read(CEL_REG_SEC_COUNT);
  if (cause) {
    Bytes got = env.mem.read(job.sig_addr, job.sig_len);
    size_t left = std::count_if(got.begin(), got.end(), [](uint8_t x) { return x != 0 && x != 0xEE; });
    env.check(left == 0, what + ": " + std::to_string(left) + " signature bytes left in the buffer");
    expect_alarm(env, cause, what);
    expect_slots(env, every_slot ? 0 : 1u << 3, what);
    env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), what + ": a presign is still parked");
    expect_cleared(b, what);
  } else {
    env.check(sec >= 1, what + ": SEC_COUNT " + std::to_string(sec) + " after a corrected error");
    expect_no_alarm(env, what);
    expect_slots(env, 1u | 1u << 3, what);
  }
  // back to TEST, which is one more lifecycle change, for the test seeds of the next jobs
  if (env.lc_state != CEL_LC_TEST) {
    env.lc_state = CEL_LC_TEST;
    env.run(20);
    expect_alarm(env, CEL_ALARM_LC_CHANGE, what + ": back to TEST");
    set_test_seeds(env, b.seed, b.salt);
  }
  expect_next_jobs(b, 1, what);
}

// bits flipped in the first word written to the arrays during the SIGN
std::function<Injection(Bench&)> on_write(std::vector<fault::Target> (*group)(), std::string within,
                                          std::vector<unsigned> bits) {
  return [=](Bench& b) {
    auto trap = std::make_shared<WriteTrap>(b.env, first_of(group(), within), bits);
    Injection inj;
    inj.before = [trap] { trap->arm(); };
    inj.poll = [trap] { trap->poll(); };
    inj.fired = [trap] { return trap->fired(); };
    return inj;
  };
}

// bits flipped in every word the KEYGEN wrote to the arrays, before the SIGN reads them
std::function<Injection(Bench&)> after_keygen(std::vector<fault::Target> (*group)(), std::vector<unsigned> bits,
                                              bool load_set1 = false) {
  return [=](Bench& b) {
    auto snapshot = std::make_shared<std::unique_ptr<fault::Snapshot>>();
    auto count = std::make_shared<size_t>(0);
    Injection inj;
    inj.set = load_set1 ? 1 : 0;
    inj.setup = [=, &b] {
      *snapshot = std::make_unique<fault::Snapshot>(group());
      if (load_set1) b.env.check(b.env.load_set(1, b.ps) == cel::LoadResult::kOk, "load of set 1");
    };
    inj.before = [=] {
      for (auto [array, word] : (*snapshot)->changes()) {
        fault::Signal w((*snapshot)->arrays()[array].name, word);
        for (unsigned bit : bits) w.flip(bit);
        ++*count;
      }
      std::printf("flipped bits %s in %zu words\n", bits_text(bits).c_str(), *count);
    };
    inj.fired = [count] { return *count > 0; };
    return inj;
  };
}

// a flop upset once cond holds during the SIGN
std::function<Injection(Bench&)> flop(std::string name, std::function<std::vector<unsigned>(const fault::Signal&)> bits,
                                      std::function<bool(Env&)> cond) {
  return [=](Bench& b) {
    Env* envp = &b.env;
    auto upset = std::make_shared<FlopUpset>(b.env, name, bits, [envp, cond] { return cond(*envp); });
    Injection inj;
    inj.poll = [upset] { upset->poll(); };
    inj.fired = [upset] { return upset->fired(); };
    return inj;
  };
}

Register r_sign_keccak("fault_keccak_sign", [](Env& env) {
  auto lockstep = std::make_shared<fault::Signal>(kDut + ".u_shake.lockstep_q");
  auto seen = std::make_shared<unsigned>(0);
  auto round2 = in_round(2);
  sign_fault(env, "a shadow Keccak bit flipped in the round loop", CEL_ALARM_KECCAK,
             flop(kDut + ".u_shake.u_shadow.state_q", fixed({1234}),
                  [=](Env& e) { return round2(e) && lockstep->bit(0) && ++*seen == 3; }));
});
Register r_sign_ded_matrix("fault_ded_matrix_sign", [](Env& env) {
  sign_fault(env, "double-bit errors in the matrix bank", CEL_ALARM_SRAM_DED, after_keygen(lane0, {0, 1}));
});
Register r_sign_ded_estore("fault_ded_estore_sign", [](Env& env) {
  sign_fault(env, "a double-bit error in the e' store", CEL_ALARM_SRAM_DED, on_write(e_store, ".g_macro[0].", {0, 1}));
});
Register r_sign_sec_estore("fault_sec_estore_sign", [](Env& env) {
  sign_fault(env, "a single-bit error in the e' store", 0, on_write(e_store, ".g_macro[0].", {9}));
});
Register r_sign_ded_seed("fault_ded_seed_tree_sign", [](Env& env) {
  sign_fault(env, "a double-bit error in the seed tree", CEL_ALARM_SRAM_DED, on_write(seed_tree, ".g_tile[0].", {0, 1}));
});
Register r_sign_sec_seed("fault_sec_seed_tree_sign", [](Env& env) {
  sign_fault(env, "a single-bit error in the seed tree", 0, on_write(seed_tree, ".g_tile[0].", {6}));
});
Register r_sign_ded_merkle("fault_ded_merkle_sign", [](Env& env) {
  sign_fault(env, "a double-bit error in the Merkle tree", CEL_ALARM_SRAM_DED,
             on_write(merkle_tree, ".g_tile[0].", {0, 1}));
});
Register r_sign_ded_keys("fault_ded_key_seed_sign", [](Env& env) {
  sign_fault(env, "double-bit errors in the slot's seeds", CEL_ALARM_SRAM_DED, after_keygen(key_seeds, {0, 1}));
});
Register r_sign_ded_gx("fault_ded_gx_sign", [](Env& env) {
  sign_fault(env, "double-bit errors in the g^x table", CEL_ALARM_SRAM_DED, after_keygen(gx_tables, {0, 1}, true));
});
// SIGN's message read does not pass through the read buffer memory, but the
// signature read back for verify after sign does
Register r_sign_ded_dma("fault_ded_dma_sign", [](Env& env) {
  sign_fault(env, "a double-bit error in the DMA read buffer", CEL_ALARM_SRAM_DED, on_write(dma_buffer, ".u_macro", {0, 1}));
});
Register r_sign_sec_dma("fault_sec_dma_sign", [](Env& env) {
  sign_fault(env, "a single-bit error in the DMA read buffer", 0, on_write(dma_buffer, ".u_macro", {3}));
});
Register r_sign_pc("fault_pc_sign", [](Env& env) {
  sign_fault(env, "a PC bit flipped in round 3", CEL_ALARM_ILLEGAL_STATE,
             flop(kDut + ".u_seq.u_pc.pc_q", fixed({2}), in_round(3)));
});
Register r_sign_state("fault_state_sign", [](Env& env) {
  sign_fault(env, "a job state bit flipped", CEL_ALARM_ILLEGAL_STATE, flop(kDut + ".u_seq.state_q", fixed({3}), after(2500)));
});
Register r_sign_round("fault_parity_round_sign", [](Env& env) {
  sign_fault(env, "a round counter bit flipped in round 2", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.round_q", fixed({0}), in_round(2)));
});
// a data write burst of the SIGN has completed
std::function<bool(Env&)> after_first_write() {
  auto from = std::make_shared<long>(-1);
  return [from](Env& env) {
    if (*from < 0) *from = static_cast<long>(env.mem.write_log.size());
    for (size_t j = static_cast<size_t>(*from); j < env.mem.write_log.size(); ++j)
      if (env.mem.write_log[j].id == 1) return true;
    return false;
  };
}

Register r_sign_job("fault_parity_job_sign", [](Env& env) {
  sign_fault(env, "a job register bit flipped after the first signature write", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_job.job_q", fixed({171}), after_first_write()));
});
Register r_sign_board("fault_parity_board_sign", [](Env& env) {
  auto unit = std::make_shared<int>(-1);
  sign_fault(env, "a scoreboard count bit flipped", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_board.count_q", busy_count(0, unit), unit_busy(in_round(4))));
});
Register r_sign_watchdog("fault_watchdog_sign", [](Env& env) {
  auto unit = std::make_shared<int>(-1);
  auto pick = busy_count(1, unit);
  auto both = [pick, unit](const fault::Signal& count) {
    std::vector<unsigned> bits = pick(count);
    fault::Signal(kDut + ".u_seq.u_board.parity_q").flip(static_cast<unsigned>(*unit));
    return bits;
  };
  sign_fault(env, "a unit's count raised with its parity in round 3", CEL_ALARM_WATCHDOG,
             flop(kDut + ".u_seq.u_board.count_q", both, unit_busy(in_round(3))));
});
Register r_sign_budget("fault_budget_sign", [](Env& env) {
  sign_fault(env, "the e' budget one byte short", CEL_ALARM_BUDGET, [](Bench& b) {
    Injection inj;
    inj.set = 1;
    inj.setup = [&b] {
      Bytes msg = cel::test_bytes(b.env.seed * 10 + 14, 211);
      Bytes seed(b.seed.begin(), b.seed.begin() + b.d.lb), salt(b.salt.begin(), b.salt.begin() + 2 * b.d.lb);
      auto faults = [&](unsigned budget) {
        ParamSet ps = b.ps;
        ps.budget.eround = budget;
        try {
          cel::sign(ps, b.key, seed, salt, msg);
          return false;
        } catch (const cel::BudgetFault&) {
          return true;
        }
      };
      unsigned lo = 1, hi = b.ps.budget.eround;
      while (lo < hi) {
        unsigned mid = (lo + hi) / 2;
        if (faults(mid))
          lo = mid + 1;
        else
          hi = mid;
      }
      b.env.check(lo > 1 && faults(lo - 1), "the model's least e' budget");
      ParamSet shorter = b.ps;
      shorter.budget.eround = lo - 1;
      std::printf("e' budget %u bytes, the model needs %u\n", b.ps.budget.eround, lo);
      b.env.check(b.env.load_set(1, shorter) == cel::LoadResult::kOk, "load of the set with a short e' budget");
    };
    return inj;
  });
});
Register r_sign_lc("fault_lifecycle_sign", [](Env& env) {
  sign_fault(
      env, "a lifecycle change in the round loop", CEL_ALARM_LC_CHANGE,
      [](Bench& b) {
        auto done = std::make_shared<bool>(false);
        auto round2 = in_round(2);
        Env* envp = &b.env;
        Injection inj;
        inj.poll = [=] {
          if (*done || !round2(*envp)) return;
          envp->lc_state = CEL_LC_PROD;
          *done = true;
        };
        inj.fired = [done] { return *done; };
        return inj;
      },
      true);
});

// PRESIGN

Register r_presign_keccak("fault_keccak_presign_sign", [](Env& env) {
  auto lockstep = std::make_shared<fault::Signal>(kDut + ".u_shake.lockstep_q");
  auto seen = std::make_shared<unsigned>(0);
  auto round2 = in_round(2);
  sign_fault(
      env, "a shadow Keccak bit flipped in the second loop of a SIGN with use presign", CEL_ALARM_KECCAK,
      flop(kDut + ".u_shake.u_shadow.state_q", fixed({99}),
           [=](Env& e) { return round2(e) && lockstep->bit(0) && ++*seen == 3; }),
      false, true);
});
Register r_presign_estore("fault_ded_estore_presign_sign", [](Env& env) {
  sign_fault(env, "double-bit errors in the parked e' store", CEL_ALARM_SRAM_DED, after_keygen(e_store, {0, 1}), false,
             true);
});

// Lifecycle change while idle with a presign parked: every slot and the presign go.
Register r_lc_idle("fault_lifecycle_presign_idle", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  b.keygen(0, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 15);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN"));
  ring_and_drain(env);
  env.check(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED, "no presign parked after the PRESIGN");
  expect_slots(env, 1u | 1u << 3, "before the change");
  env.lc_state = CEL_LC_PROD;
  env.run(50);
  expect_alarm(env, CEL_ALARM_LC_CHANGE, "TEST to PROD with a presign parked");
  expect_slots(env, 0, "after the change");
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), "the presign is still parked after the change");
  // the discarded presign's memory is scrubbed while STATUS.IDLE is low
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 20000, "STATUS.IDLE after the scrub");
  expect_cleared(b, "after the change");
  env.lc_state = CEL_LC_TEST;
  env.run(50);
  expect_alarm(env, CEL_ALARM_LC_CHANGE, "back to TEST");
  set_test_seeds(env, b.seed, b.salt);
  expect_next_jobs(b, 1, "after the change");
});

// A VERIFY of another slot that ends in FAULT discards the parked presign, so
// the SIGN with use presign after it finds none.
Register r_presign_discard("fault_presign_discard_verify", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  b.keygen(0, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 16);
  SignedMsg s = sign_for(b.ps, other, env.seed * 10 + 17, 80);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN"));
  ring_and_drain(env);
  FlopUpset upset(env, kDut + ".u_seq.u_pc.pc_q", fixed({5}), [round = in_round(2), &env] { return round(env); });
  env.verify_job(0, 3, s.msg, s.sig, Status::kFault, "VERIFY of slot 3 with a PC bit flipped");
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), "the PC upset happened");
  expect_alarm(env, CEL_ALARM_ILLEGAL_STATE, "PC upset in VERIFY");
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), "a FAULT of another slot's VERIFY left the presign parked");
  Job sign = plain_job(env, CEL_OP_SIGN, 0, 0);
  sign.flags = CEL_FLAG_USE_PRESIGN;
  sign.sig_len = b.d.sig_bytes;
  sign.sig_addr = env.alloc(sign.sig_len);
  env.post(sign, expect_status(Status::kNoPresign, "SIGN with use presign after the FAULT"));
  ring_and_drain(env);
  expect_next_jobs(b, 1, "after the discarded presign");
});

// RESULT WAITING FOR THE JOB QUEUE

// cel_seq's job state JOB_RESULT (D3 code 6): the status is decided and the
// result waits for the job queue
const uint32_t kSeqResult = 0x33;

std::function<bool()> in_result(Env& env) {
  auto state = std::make_shared<fault::Signal>(kDut + ".u_seq.state_q");
  return [state] { return state->get()[0] == kSeqResult; };
}

// A command register's parity flipped while a PRESIGN's result waits: the
// PRESIGN keeps its OK, and the fault is one outside a job, so every slot and
// the just parked presign go, and the presign's working memory is scrubbed.
Register r_result_presign("fault_result_wait_presign", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  b.keygen(0, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 18);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);
  expect_slots(env, 1u | 1u << 3, "before the PRESIGN");
  FlopUpset upset(env, kDut + ".u_seq.u_issue.u_arith_reg.parity_q", fixed({0}), in_result(env));
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN with an upset in its result"));
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), "the PRESIGN's result never waited");
  expect_alarm(env, CEL_ALARM_PARITY, "parity upset while the PRESIGN result waits");
  expect_slots(env, 0, "parity upset while the PRESIGN result waits");
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), "the presign is still parked after the upset");
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 20000, "STATUS.IDLE after the scrub");
  expect_cleared(b, "parity upset while the PRESIGN result waits");
  Job sign = plain_job(env, CEL_OP_SIGN, 0, 0);
  sign.flags = CEL_FLAG_USE_PRESIGN;
  sign.sig_len = b.d.sig_bytes;
  sign.sig_addr = env.alloc(sign.sig_len);
  env.post(sign, expect_status(Status::kKeyPolicy, "SIGN with use presign into the zeroized slot"));
  ring_and_drain(env);
  expect_next_jobs(b, 1, "after the upset in the PRESIGN result");
});

// The same upset while a SIGN's result waits: the signature is in host memory
// with every write response, so the SIGN keeps its OK and its bytes, and every
// slot is zeroized.
Register r_result_sign("fault_result_wait_sign", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  b.keygen(0, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 19);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);
  SignedMsg s = b.message(env.seed * 10 + 20, 97);
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
  job.msg_addr = env.place(s.msg);
  job.msg_len = static_cast<uint32_t>(s.msg.size());
  job.sig_len = b.d.sig_bytes;
  job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
  Bytes want = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                         Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), s.msg);
  Expect e = expect_status(Status::kOk, "SIGN with an upset in its result", b.d.sig_bytes);
  uint64_t addr = job.sig_addr;
  Env* envp = &env;
  e.check = [envp, addr, want] {
    envp->check(envp->mem.read(addr, want.size()) == want, "SIGN with an upset in its result: signature differs from the model");
  };
  FlopUpset upset(env, kDut + ".u_seq.u_issue.u_arith_reg.parity_q", fixed({0}), in_result(env));
  env.post(job, e);
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), "the SIGN's result never waited");
  expect_alarm(env, CEL_ALARM_PARITY, "parity upset while the SIGN result waits");
  expect_slots(env, 0, "parity upset while the SIGN result waits");
  expect_next_jobs(b, 1, "after the upset in the SIGN result");
});

// The held status itself flipped while the SIGN's result waits: the decided
// status is lost, so the SIGN ends with FAULT and its signature is overwritten.
Register r_result_status("fault_result_status_sign", [](Env& env) {
  auto result = std::make_shared<std::function<bool()>>();
  sign_fault(env, "a held status bit flipped while the result waits", CEL_ALARM_ILLEGAL_STATE, [result](Bench& b) {
    *result = in_result(b.env);
    return flop(kDut + ".u_seq.u_state.status_code_q", fixed({0}), [result](Env&) { return (*result)(); })(b);
  });
});

// HIERARCHY

// Lists the macro memories and flops below +scope (default the whole design), to name targets.
Register r_list("fault_list", [](Env& env) {
  std::string scope = kDut;
  std::string match = env.dut()->contextp()->commandArgsPlusMatch("scope=");
  if (!match.empty()) scope = match.substr(7);
  auto all = fault::find(scope, [](const std::string& leaf, const std::string&) {
    return leaf == "mem" || (leaf.size() > 2 && leaf.compare(leaf.size() - 2, 2, "_q") == 0);
  });
  for (const fault::Target& t : all) std::printf("%s words %u width %u\n", t.name.c_str(), t.words, t.width);
  env.check(!all.empty(), "no target below " + scope);
});

// CAMPAIGN RUN

std::string plusarg(Env& env, const std::string& name, const std::string& fallback) {
  std::string key = name + "=";
  std::string match = env.dut()->contextp()->commandArgsPlusMatch(key.c_str());
  return match.empty() ? fallback : match.substr(key.size() + 1);
}

// groups of upset targets, as the campaign weights them
struct Group {
  std::string name;
  std::vector<fault::Target> arrays;  // macro memories, only their live words count
  std::vector<fault::Target> flops;   // whole vectors or small register arrays
};

std::vector<Group> groups() {
  auto q_flop = [](const std::string& leaf, const std::string&) {
    return leaf.size() > 2 && leaf.compare(leaf.size() - 2, 2, "_q") == 0;
  };
  Group keccak{"keccak", {}, {}};
  for (const char* name : {".u_shake.u_main.state_q", ".u_shake.u_shadow.state_q"})
    keccak.flops.push_back({kDut + name, 1600, 0});
  auto contexts = fault::find(kDut + ".u_shake", [](const std::string& leaf, const std::string&) { return leaf == "ctx_state_q"; });
  keccak.flops.insert(keccak.flops.end(), contexts.begin(), contexts.end());
  Group matrix{"matrix", matrix_bank(), {}};
  auto store = e_store();
  matrix.arrays.insert(matrix.arrays.end(), store.begin(), store.end());
  Group tree{"tree", seed_tree(), {}};
  auto merkle = merkle_tree();
  tree.arrays.insert(tree.arrays.end(), merkle.begin(), merkle.end());
  Group seq{"seq", {}, fault::find(kDut + ".u_seq", q_flop)};
  return {keccak, matrix, tree, seq};
}

// One upset during one job, classed against the model. The golden run
// (+target=none) prints the job's length and every target instead.
struct Upset {
  std::string job, set, sig, target;
  int word;
  unsigned bit;
  uint64_t cycle;
};

std::string run_upset(Env& env, const Upset& u) {
  const std::string& job_name = u.job;
  Bench b(env, u.set);
  const std::string& target = u.target;
  int word = u.word;
  unsigned bit = u.bit;
  uint64_t offset = u.cycle;
  bool golden = target == "none";
  std::vector<Group> all = golden ? groups() : std::vector<Group>{};
  fault::Snapshot swept([&] {
    std::vector<fault::Target> arrays;
    for (const Group& g : all) arrays.insert(arrays.end(), g.arrays.begin(), g.arrays.end());
    return arrays;
  }());

  // the job before: a key in slot 0 for SIGN and VERIFY
  SignedMsg s = b.message(env.seed * 10 + 9, 97);
  if (job_name == "sign") b.keygen(0, 0, Status::kOk, "KEYGEN before the SIGN");
  if (job_name == "verify") env.import_pk(0, 0, b.key.pk, Status::kOk, "IMPORT_PK before the VERIFY");
  ring_and_drain(env);

  // the job under test, every status accepted here and classed below
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, 0);
  uint32_t out_ok = 0;
  Bytes want;
  Status verdict = Status::kOk;
  if (job_name == "sign") {
    job.op = CEL_OP_SIGN;
    job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
    job.msg_addr = env.place(s.msg);
    job.msg_len = static_cast<uint32_t>(s.msg.size());
    job.sig_len = b.d.sig_bytes + 16;
    job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
    out_ok = b.d.sig_bytes;
    want = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                     Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), s.msg);
  } else if (job_name == "verify") {
    job.op = CEL_OP_VERIFY;
    job.msg_addr = env.place(s.msg);
    job.msg_len = static_cast<uint32_t>(s.msg.size());
    // +sig=invalid verifies a mutated signature, so an accept is the escape to look for
    if (u.sig == "invalid") {
      for (const cel::Mutant& mutant : cel::mutants(b.ps, s.sig, env.seed))
        if (mutant.sig.size() == s.sig.size() && mutant.name.find("y") != std::string::npos) {
          s.sig = mutant.sig;
          std::printf("signature mutant: %s\n", mutant.name.c_str());
          break;
        }
    }
    job.sig_addr = env.place(s.sig);
    job.sig_len = static_cast<uint32_t>(s.sig.size());
    verdict = cel::verify(b.ps, b.key.pk, s.msg, s.sig);
  } else if (job_name == "keygen") {
    job.slot = 1;
    job.pk_len = b.d.pk_bytes;
    job.pk_addr = env.place(Bytes(job.pk_len, 0xEE));
    out_ok = b.d.pk_bytes;
    want = b.key.pk;
  } else {
    throw Fatal("unknown job " + job_name);
  }
  Expect any = expect_status(Status::kOk, job_name + " under test", out_ok);
  any.status = {Status::kOk, Status::kInvalid, Status::kFault, Status::kAborted, Status::kBusError, Status::kBadJob,
                Status::kKeyPolicy, Status::kNoPresign};
  env.post(job, any);

  unsigned errors_before = env.errors;
  size_t completions_before = env.completions.size();
  size_t writes_before = env.mem.write_log.size();
  uint64_t start = 0;
  std::set<std::pair<int, int>> live;
  std::string outcome;
  std::unique_ptr<fault::Signal> signal;
  if (!golden) signal = std::make_unique<fault::Signal>(target, word);
  auto poll = [&] {
    if (!start) start = env.cycle;
    uint64_t at = env.cycle - start;
    if (golden && at % 64 == 0)
      for (auto w : swept.changes()) live.insert(w);
    if (!golden && at == offset) {
      signal->flip(bit);
      env.dut()->eval();
    }
  };
  try {
    run_with(env, poll, 600000);
  } catch (const Fatal& f) {
    outcome = "hang";
    std::printf("%s\n", f.what());
  }
  uint64_t length = env.cycle - start;

  if (outcome.empty()) {
    const Completion& c = env.completions.at(completions_before);
    auto status = static_cast<Status>(c.status);
    // Env counted an output byte mismatch for a job that did not end OK
    unsigned expected_errors = c.out_bytes != out_ok ? 1 : 0;
    unsigned harness = env.errors - errors_before - std::min(env.errors - errors_before, expected_errors);
    env.errors = errors_before + harness;
    Bytes got;
    if (job_name == "sign") got = env.mem.read(job.sig_addr, job.sig_len);
    if (job_name == "keygen") got = env.mem.read(job.pk_addr, job.pk_len);
    bool clean = std::all_of(got.begin(), got.end(), [](uint8_t x) { return x == 0 || x == 0xEE; });
    size_t left = std::count_if(got.begin(), got.end(), [](uint8_t x) { return x != 0 && x != 0xEE; });
    if (left) std::printf("%zu output bytes left in the buffer\n", left);
    // data bytes written outside the job's output buffer
    size_t stray = 0;
    uint64_t lo = job_name == "sign" ? job.sig_addr : job.pk_addr;
    uint64_t hi = lo + (job_name == "sign" ? job.sig_len : job.pk_len);
    for (size_t j = writes_before; j < env.mem.write_log.size(); ++j) {
      const WriteBurst& wb = env.mem.write_log[j];
      if (wb.id != 1) continue;
      for (size_t k = 0; k < wb.strobe.size(); ++k)
        if (wb.strobe[k] && (wb.addr + k < lo || wb.addr + k >= hi)) ++stray;
    }
    bool exact = got.size() >= want.size() && std::equal(want.begin(), want.end(), got.begin());
    if (harness) {
      outcome = "harness-error";
    } else if (stray) {
      outcome = std::string(cel::status_name(status)) + "-stray-write";
      std::printf("%zu bytes written outside the output buffer\n", stray);
    } else if (status == Status::kFault) {
      // only signature bytes must be zeroed; a public key left by a failed KEYGEN is public
      outcome = c.out_bytes == 0 && (clean || job_name != "sign") ? "fault" : "fault-with-output";
    } else if (job_name == "verify") {
      outcome = status == verdict ? "ok" : std::string("verdict-") + cel::status_name(status);
    } else if (status == Status::kOk && c.out_bytes == out_ok && exact) {
      outcome = "ok";
    } else if (status == Status::kOk && job_name == "sign") {
      Bytes sig(got.begin(), got.begin() + b.d.sig_bytes);
      outcome = cel::verify(b.ps, b.key.pk, s.msg, sig) == Status::kOk ? "ok-other-signature-accepted"
                                                                        : "ok-signature-rejected";
    } else if (status == Status::kOk) {
      outcome = "ok-other-key";
    } else {
      outcome = std::string("status-") + cel::status_name(status);
    }
  }

  // the ring runs on: a VERIFY under a fresh key
  if (outcome != "hang") {
    try {
      env.write(CEL_REG_ALARM_CAUSE, env.read(CEL_REG_ALARM_CAUSE));
      env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
      unsigned before = env.errors;
      Key next = key_for(b.ps, env.seed * 10 + 11);
      SignedMsg n = sign_for(b.ps, next, env.seed * 10 + 12, 33);
      env.import_pk(0, 5, next.pk, Status::kOk, "IMPORT_PK after the upset");
      env.verify_job(0, 5, n.msg, n.sig, Status::kOk, "VERIFY after the upset");
      ring_and_drain(env, 300000);
      if (env.errors != before) outcome += "+ring-broken";
    } catch (const Fatal& f) {
      outcome += "+ring-hang";
      std::printf("%s\n", f.what());
    }
  }

  // the job's own ending decides, as the requirement counts it; a failed next job is reported beside it
  std::string ending = outcome.substr(0, outcome.find('+'));
  bool handled = ending == "ok" || ending == "fault";
  if (golden) {
    env.check(outcome == "ok", "the run without an upset ends " + outcome);
    std::printf("GOLDEN job=%s cycles=%" PRIu64 " outcome=%s\n", job_name.c_str(), length, outcome.c_str());
    for (const Group& g : all) {
      for (const fault::Target& t : g.flops)
        std::printf("TARGET %s %s %u %u\n", g.name.c_str(), t.name.c_str(), t.words, t.width);
      for (auto [array, w] : live)
        for (const Group& h : all)
          if (&h == &g)
            for (size_t a = 0; a < g.arrays.size(); ++a)
              if (g.arrays[a].name == swept.arrays()[array].name)
                std::printf("WORD %s %s %d %u\n", g.name.c_str(), g.arrays[a].name.c_str(), w, g.arrays[a].width);
    }
    return outcome;
  }
  std::printf("UPSET job=%s target=%s word=%d bit=%u cycle=%" PRIu64 " outcome=%s class=%s\n", job_name.c_str(),
              target.c_str(), word, bit, offset, outcome.c_str(), handled ? "handled" : "escape");
  // an escape is the campaign's finding, not a harness failure
  env.errors = std::min(env.errors, errors_before);
  return outcome;
}

Register r_upset("fault_upset", [](Env& env) {
  run_upset(env, {plusarg(env, "job", "sign"), plusarg(env, "set", "tiny-r-t128"), plusarg(env, "sig", "valid"),
                  plusarg(env, "target", "none"), std::stoi(plusarg(env, "word", "-1")),
                  static_cast<unsigned>(std::stoul(plusarg(env, "bit", "0"))),
                  std::stoull(plusarg(env, "cycle", "0"))});
});

// Escapes the campaign and its slices found, kept as directed runs. The cycle
// counts from the job's doorbell, so a change in the job's timing moves them.
void escape_case(Env& env, const Upset& u) {
  std::string outcome = run_upset(env, u);
  env.check(outcome == "ok" || outcome == "fault", u.target + " bit " + std::to_string(u.bit) + " at cycle " +
                                                       std::to_string(u.cycle) + " of " + u.job + ": " + outcome);
}
Register r_stale_read("fault_stale_read_sign", [](Env& env) {
  escape_case(env, {"sign", "tiny-r-t128", "valid", kDut + ".u_seq.u_issue.u_read_reg.valid_q", -1, 0, 5111});
});
Register r_stale_write("fault_stale_write_verify", [](Env& env) {
  escape_case(env, {"verify", "tiny-r-t128", "invalid", kDut + ".u_seq.u_issue.u_write_reg.valid_q", -1, 0, 2051});
});
Register r_count_start("fault_count_start_verify", [](Env& env) {
  escape_case(env, {"verify", "tiny-r-t128", "invalid", kDut + ".u_seq.u_board.count_q", -1, 17, 8});
});

}  // namespace
}  // namespace tb

#endif
