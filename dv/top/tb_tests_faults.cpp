// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <map>
#include <memory>
#include <set>

#include <sys/wait.h>
#include <unistd.h>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::Status;

// TARGETS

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

// BENCH

struct Bench : FaultBench {
  Bench(Env& e, const std::string& set) : FaultBench(e, cel::test_set(set), 1) {}
};

// FAULT ENDINGS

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
// in FAULT, one bit in the model's public key with CORR_COUNT counting it.
void sram_keygen(Env& env, std::vector<fault::Target> (*group)(), const std::string& within, const std::string& what,
                 std::vector<unsigned> bits) {
  Bench b(env, "tiny-r-t128");
  WriteTrap trap(env, first_of(group(), within), bits);
  env.write(CEL_REG_CORR_COUNT, 0);
  bool ded = bits.size() == 2;
  b.keygen(0, 0, ded ? Status::kFault : Status::kOk, "KEYGEN with bits " + bits_text(bits) + " flipped in " + what);
  trap.arm();
  run_with(env, [&] { trap.poll(); });
  env.check(trap.fired(), what + ": no word written during KEYGEN");
  uint32_t sec = env.read(CEL_REG_CORR_COUNT);
  if (ded) {
    expect_alarm(env, CEL_ALARM_SRAM_DED, what);
    expect_slots(env, 0, what);
    expect_cleared(b, what);
  } else {
    env.check(sec >= 1, what + ": CORR_COUNT " + std::to_string(sec) + " after a corrected error");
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
  env.write(CEL_REG_CORR_COUNT, 0);
  env.verify_job(0, 2, s.msg, s.sig, ded ? Status::kFault : Status::kOk,
                 "VERIFY with bits " + bits_text(bits) + " flipped in " + what);
  if (phase == Phase::kVerify) trap.arm();
  run_with(env, [&] { trap.poll(); });
  env.check(trap.fired(), what + ": no word written");
  uint32_t sec = env.read(CEL_REG_CORR_COUNT);
  if (ded) {
    expect_alarm(env, CEL_ALARM_SRAM_DED, what);
    expect_cleared(b, what);
  } else {
    env.check(sec >= 1, what + ": CORR_COUNT " + std::to_string(sec) + " after a corrected error");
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
  env.write(CEL_REG_CORR_COUNT, 0);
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
  uint32_t sec = env.read(CEL_REG_CORR_COUNT);
  if (ded) {
    expect_alarm(env, CEL_ALARM_SRAM_DED, what);
    expect_slots(env, op == CEL_OP_KEYGEN ? 0 : 1, what);
    expect_cleared(b, what);
  } else {
    env.check(sec >= 1, what + ": CORR_COUNT " + std::to_string(sec) + " after corrected errors");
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

// The lowest clear bit from `from` up of the first unit with commands outstanding, so its count rises.
BitPick busy_count(unsigned from, std::shared_ptr<int> unit) {
  return [=](const fault::Signal& count) {
    int u = -1;
    std::vector<unsigned> bits = busy_count_bit(count, from, &u);
    if (bits.empty()) throw Fatal("no unit had a command outstanding with a clear count bit");
    *unit = u;
    return bits;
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
  seq_upset(env, CEL_OP_VERIFY, "loop_q", fixed({2}), in_pass(env, 3), CEL_ALARM_ILLEGAL_STATE,
            "a loop state bit flipped in the loop's fourth pass");
});
Register r_round_v("fault_parity_round_verify", [](Env& env) {
  seq_upset(env, CEL_OP_VERIFY, "round_q", fixed({3}), in_pass(env, 1), CEL_ALARM_PARITY,
            "a round counter bit flipped in the loop's second pass");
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
// must match the model and CORR_COUNT count it.
// a cause for sign_fault: OK with the model's signature or FAULT with any cause, both handled
const uint32_t kEither = 0xFFFFFFFFu;

void sign_fault(Env& env, const std::string& what, uint32_t cause, const std::function<Injection(Bench&)>& make,
                bool every_slot = false, bool presign = false, bool verify_after = true) {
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
  env.write(CEL_REG_CORR_COUNT, 0);

  SignedMsg s = b.message(env.seed * 10 + 14, 211);
  Job job = plain_job(env, CEL_OP_SIGN, inj.set, 0);
  job.flags = (verify_after ? CEL_FLAG_VERIFY_AFTER_SIGN : 0) | (presign ? CEL_FLAG_USE_PRESIGN : 0);
  job.msg_addr = env.place(s.msg);
  job.msg_len = static_cast<uint32_t>(s.msg.size());
  job.sig_len = b.d.sig_bytes + 16;
  job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
  Bytes want = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                         Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), s.msg);
  bool either = cause == kEither;
  Expect e = expect_status(cause ? Status::kFault : Status::kOk, "SIGN with " + what, cause ? 0 : b.d.sig_bytes);
  if (either) {
    e.status = {Status::kOk, Status::kFault};
    e.out_bytes_free = true;
  }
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

  uint32_t sec = env.read(CEL_REG_CORR_COUNT);
  if (either) {
    const Completion& c = env.completions.back();
    bool faulted = static_cast<Status>(c.status) == Status::kFault;
    std::printf("%s: %s\n", what.c_str(), faulted ? "FAULT" : "OK");
    if (faulted) {
      cause = env.read(CEL_REG_ALARM_CAUSE);
      env.check(cause != 0 && c.out_bytes == 0, what + ": FAULT with ALARM_CAUSE " + hex32(cause) + " and " +
                                                    std::to_string(c.out_bytes) + " output bytes");
    } else {
      Bytes got = env.mem.read(job.sig_addr, want.size());
      env.check(c.out_bytes == b.d.sig_bytes && got == want,
                what + ": OK with " + (cel::verify(b.ps, b.key.pk, s.msg, got) == Status::kOk
                                           ? "another signature the model accepts"
                                           : "a signature the model rejects"));
      expect_no_alarm(env, what);
      expect_slots(env, 1u | 1u << 3, what);
      cause = 0;
    }
  }
  if (cause) {
    Bytes got = env.mem.read(job.sig_addr, job.sig_len);
    size_t left = std::count_if(got.begin(), got.end(), [](uint8_t x) { return x != 0 && x != 0xEE; });
    env.check(left == 0, what + ": " + std::to_string(left) + " signature bytes left in the buffer");
    expect_alarm(env, cause, what);
    expect_slots(env, every_slot ? 0 : 1u << 3, what);
    env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), what + ": a presign is still parked");
    expect_cleared(b, what);
  } else if (!either) {
    env.check(sec >= 1, what + ": CORR_COUNT " + std::to_string(sec) + " after a corrected error");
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

// SECRET REGISTERS ON THE WRITE CHANNEL

// tree_cmd_t from its top bit down: op (4 bits), side (2), reg_sel (4)
unsigned tree_field(const fault::Signal& cmd, unsigned from_top, unsigned width) {
  unsigned lsb = cmd.width() - from_top - width;
  std::vector<uint32_t> v = cmd.get();
  uint64_t word = v[lsb / 32];
  if (lsb / 32 + 1 < v.size()) word |= static_cast<uint64_t>(v[lsb / 32 + 1]) << 32;
  return static_cast<unsigned>(word >> (lsb % 32)) & ((1u << width) - 1u);
}
const unsigned kTreeOpTop = 0, kTreeRegTop = 6;

// TR_EMIT, TREG_DIG_CHALL2 and TREG_SEED of cel_pkg, EK_REG of cel_tree_pkg, S_EMIT of cel_tree_sign
const unsigned kTrEmit = 2, kRegDigChall2 = 2, kRegSeed = 10, kEmitReg = 0, kSignEmit = 2;

// The register select of the Sign side's header emit of dig_chall2 to the packer, turned to
// the root seed (2 to 10, one bit) in the first cycle of the emit, before its first beat. The
// SIGN must end FAULT with zero output bytes, and the root seed, which the model reports as
// seed-tree node 0, must not reach the write channel.
Register r_tree_header_seed("fault_tree_header_seed_sign", [](Env& env) {
  const std::string side = kDut + ".u_tree.u_sign.";
  auto root = std::make_shared<Bytes>();
  auto live = std::make_shared<bool>(false);
  auto beats = std::make_shared<unsigned>(0);
  sign_fault(env, "the select of the header emit turned to the root seed", CEL_ALARM_PARITY, [=](Bench& b) {
    *root = b.sign_seed();
    auto cmd = std::make_shared<fault::Signal>(side + "cmd_q");
    auto state = std::make_shared<fault::Signal>(side + "state_q");
    auto word = std::make_shared<fault::Signal>(side + "word_q");
    auto kind = std::make_shared<fault::Signal>(side + "emit_kind_q");
    auto to_pack = std::make_shared<fault::Signal>(side + "emit_to_pack_q");
    auto valid = std::make_shared<fault::Signal>(side + "out_valid_o");
    auto ready = std::make_shared<fault::Signal>(side + "out_ready_i");
    auto done = std::make_shared<bool>(false);
    Env* envp = &b.env;
    Injection inj;
    inj.poll = [=] {
      bool emitting = state->get()[0] == kSignEmit;
      if (*done) {
        if (emitting && kind->get()[0] == kEmitReg && tree_field(*cmd, kTreeOpTop, 4) == kTrEmit &&
            tree_field(*cmd, kTreeRegTop, 4) == kRegSeed && valid->bit(0) && ready->bit(0))
          ++*beats;
        return;
      }
      if (!emitting || word->get()[0] != 0 || !to_pack->bit(0) || kind->get()[0] != kEmitReg ||
          tree_field(*cmd, kTreeOpTop, 4) != kTrEmit || tree_field(*cmd, kTreeRegTop, 4) != kRegDigChall2)
        return;
      cmd->flip(cmd->width() - kTreeRegTop - 1);
      envp->dut()->eval();
      *done = true;
      *live = tree_field(*cmd, kTreeRegTop, 4) == kRegSeed && valid->bit(0);
      if (*live && ready->bit(0)) ++*beats;
      std::printf("[%" PRIu64 "] turned the select of %s from dig_chall2 to the root seed, out_valid_o %d\n",
                  envp->cycle, cmd->name().c_str(), valid->bit(0) ? 1 : 0);
    };
    inj.fired = [done] { return *done; };
    return inj;
  });
  std::printf("the packer took %u beats of the emit under the turned select\n", *beats);
  env.check(*live, "the flip did not land on an emit that offered the packer a beat");
  env.check(env.secrets.holds(*root), "the root seed is not among the secrets the model reported");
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

// SEQUENCER HARDENING

// A fault from the cycle the sequencer takes the job ends that job with FAULT,
// as a fault of the job: its slot goes, slot 3 stays. The flip hits the
// complement bit of an idle command register's valid pair, which is checked in
// every cycle, unlike the idle payload.
Register r_admit_take("fault_admit_take_sign", [](Env& env) {
  sign_fault(env, "a command register valid pair bit flipped in the cycle the job is taken", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_issue.u_arith_reg.valid_n_q", fixed({0}), after_take(0)));
});
Register r_admit_start("fault_admit_start_sign", [](Env& env) {
  sign_fault(env, "a command register valid pair bit flipped in the last start cycle", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_issue.u_arith_reg.valid_n_q", fixed({0}), after_take(3)));
});

// The campaign's upset on tiny-g-f128 lands while the descriptor is still
// fetched, before the take. The arithmetic command register holds no command
// then, so its payload parity is not checked: no fault, and the SIGN ends OK
// with the model's signature.
Register r_admit_before("fault_admit_before_sign", [](Env& env) {
  Bench b(env, "tiny-g-f128");
  b.keygen(0, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 13);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);
  SignedMsg s = b.message(env.seed * 10 + 14, 211);
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
  job.msg_addr = env.place(s.msg);
  job.msg_len = static_cast<uint32_t>(s.msg.size());
  job.sig_len = b.d.sig_bytes;
  job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
  Bytes want = cel::sign(b.ps, b.key, Bytes(b.seed.begin(), b.seed.begin() + b.d.lb),
                         Bytes(b.salt.begin(), b.salt.begin() + 2 * b.d.lb), s.msg);
  Expect e = expect_status(Status::kOk, "SIGN after an idle payload upset", b.d.sig_bytes);
  uint64_t addr = job.sig_addr;
  Env* envp = &env;
  e.check = [envp, addr, want] {
    envp->check(envp->mem.read(addr, want.size()) == want,
                "SIGN after an idle payload upset: signature differs from the model");
  };
  env.post(job, e);
  auto take = after_take(0);
  bool taken = false;
  FlopUpset upset(env, kDut + ".u_seq.u_issue.u_arith_reg.parity_q", fixed({0}),
                  [&env, at = after(13)] { return at(env); });
  run_with(env, [&] {
    upset.poll();
    if (take(env)) {
      taken = true;
      env.check(upset.fired(), "the upset came after the take");
    }
  });
  env.check(upset.fired() && taken, "the upset and the take both happened");
  expect_no_alarm(env, "idle payload upset");
  expect_slots(env, 1u | 1u << 3, "idle payload upset");
  expect_next_jobs(b, 1, "after the idle payload upset");
});

Register r_start_count("fault_start_count_sign", [](Env& env) {
  sign_fault(env, "the start count raised by two in the first start cycle", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_state.start_count_q", fixed({1}), after_take(1)));
});
Register r_watchdog_count("fault_watchdog_count_sign", [](Env& env) {
  sign_fault(env, "a watchdog count bit flipped in round 2", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_fault.watchdog_q", fixed({6}), in_round(2)));
});
Register r_cursor_moved("fault_cursor_moved_sign", [](Env& env) {
  auto moved = std::make_shared<fault::Signal>(kDut + ".u_seq.u_cursor.cursor_moved_q");
  sign_fault(env, "the cursor-moved flag flipped while set", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_cursor.cursor_moved_q", fixed({0}), [=](Env&) { return !moved->zero(); }));
});
Register r_cursor_clear("fault_cursor_clear_sign", [](Env& env) {
  auto moved = std::make_shared<fault::Signal>(kDut + ".u_seq.u_cursor.cursor_moved_q");
  auto round2 = in_round(2);
  sign_fault(env, "the cursor-moved flag flipped while clear in round 2", CEL_ALARM_PARITY,
             flop(kDut + ".u_seq.u_cursor.cursor_moved_q", fixed({1}),
                  [=](Env& e) { return round2(e) && moved->zero(); }));
});

// An ABORT in round 2, with the abort count flipped in the first abort cycle:
// the job ends with FAULT, and the abort cycles run again in full.
Register r_abort_count("fault_abort_count_sign", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  b.keygen(0, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 13);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);
  SignedMsg s = b.message(env.seed * 10 + 14, 211);
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
  job.msg_addr = env.place(s.msg);
  job.msg_len = static_cast<uint32_t>(s.msg.size());
  job.sig_len = b.d.sig_bytes;
  job.sig_addr = env.place(Bytes(job.sig_len, 0xEE));
  unsigned index = env.post(job, expect_status(Status::kFault, "SIGN aborted with its abort count flipped"));

  fault::Signal unit_abort(kDut + ".u_seq.unit_abort_o");
  fault::Signal count(kDut + ".u_seq.u_state.abort_count_q");
  uint64_t flipped = 0, high_from_flip = 0;
  bool run_on = true;
  env.hooks.push_back([&] {
    if (!flipped && unit_abort.bit(0)) {
      count.flip(0);
      env.dut()->eval();
      flipped = env.cycle;
      std::printf("[%" PRIu64 "] flipped bit 0 of the abort count\n", env.cycle);
    }
    if (flipped && run_on) {
      if (unit_abort.bit(0))
        ++high_from_flip;
      else
        run_on = false;
    }
  });
  auto round2 = in_round(2);
  env.doorbell();
  env.wait_until([&] { return round2(env); }, 200000, "round 2 of the SIGN");
  env.write(CEL_REG_ABORT, index & CEL_RING_IDX_MASK);
  env.drain();
  env.hooks.pop_back();
  env.check(flipped != 0, "the abort never started");
  std::printf("unit abort high for %" PRIu64 " cycles from the flip\n", high_from_flip);
  env.check(high_from_flip >= 4, "unit abort high for only " + std::to_string(high_from_flip) + " cycles after the flip");
  Bytes got = env.mem.read(job.sig_addr, job.sig_len);
  size_t left = std::count_if(got.begin(), got.end(), [](uint8_t x) { return x != 0 && x != 0xEE; });
  env.check(left == 0, std::to_string(left) + " signature bytes left in the buffer");
  expect_alarm(env, CEL_ALARM_PARITY, "abort count");
  expect_slots(env, 1u << 3, "abort count");
  expect_cleared(b, "abort count");
  expect_next_jobs(b, 1, "after the abort count fault");
});

// the valid flops of every command register of the issue stage
std::vector<fault::Target> command_valids() {
  return fault::find(kDut + ".u_seq.u_issue", [](const std::string& leaf, const std::string& full) {
    return leaf == "valid_q" && full.find("_reg.") != std::string::npos;
  });
}

// A bit of the micro-address, of the fetched micro-instruction or of either
// one's parity, flipped in the round loop, ends in FAULT with ILLEGAL_STATE,
// and no command register takes a new command in the two cycles after it.
void uaddr_flip(Env& env, const std::string& flop_name, unsigned bit) {
  sign_fault(env, flop_name + " bit " + std::to_string(bit) + " flipped in round 3", CEL_ALARM_ILLEGAL_STATE,
             [=](Bench& b) {
               Env* envp = &b.env;
               auto valids = std::make_shared<std::vector<fault::Signal>>();
               for (const fault::Target& t : command_valids()) valids->emplace_back(t.name);
               auto state = std::make_shared<std::vector<bool>>();
               auto flipped = std::make_shared<uint64_t>(0);
               auto round3 = in_round(3);
               Injection inj;
               inj.poll = [=] {
                 if (!*flipped) {
                   if (!round3(*envp)) return;
                   for (const fault::Signal& v : *valids) state->push_back(v.bit(0));
                   fault::Signal(kDut + ".u_seq." + flop_name).flip(bit);
                   envp->dut()->eval();
                   *flipped = envp->cycle;
                   std::printf("[%" PRIu64 "] flipped bit %u of %s\n", envp->cycle, bit, flop_name.c_str());
                   return;
                 }
                 if (envp->cycle > *flipped + 2) return;
                 for (size_t k = 0; k < valids->size(); ++k)
                   envp->check(!(*valids)[k].bit(0) || (*state)[k],
                               (*valids)[k].name() + " took a command " + std::to_string(envp->cycle - *flipped) +
                                   " cycles after the flip");
               };
               inj.fired = [flipped] { return *flipped != 0; };
               return inj;
             });
}
Register r_uaddr("fault_uaddr_sign", [](Env& env) { uaddr_flip(env, "u_pc.uaddr_q", 3); });
Register r_uaddr_parity("fault_uaddr_parity_sign", [](Env& env) { uaddr_flip(env, "u_pc.uaddr_parity_q", 0); });
Register r_uword("fault_uword_sign", [](Env& env) { uaddr_flip(env, "u_pc.word_q", 5); });
Register r_uword_parity("fault_uword_parity_sign", [](Env& env) { uaddr_flip(env, "u_pc.word_parity_q", 0); });

// Each command register's valid bit set while the sequencer is idle: no unit
// takes it, no bus request follows, and the pair is restored to its idle
// value and counted in CORR_COUNT with no alarm. The key is kept.
Register r_idle_valid("fault_idle_valid", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  std::vector<std::pair<std::string, unsigned>> flips;
  for (const fault::Target& t : command_valids()) flips.push_back({t.name, 0});
  flips.push_back({kDut + ".u_seq.u_issue.u_read_reg.valid_n_q", 0});
  env.check(flips.size() > 3, "no command registers found");
  b.keygen(0, 0, Status::kOk, "KEYGEN before the flips");
  ring_and_drain(env);
  env.write(CEL_REG_CORR_COUNT, 0);
  uint32_t corrected = 0;
  for (auto [name, bit] : flips) {
    env.run(50);
    size_t reads = env.mem.ar_log.size(), writes = env.mem.write_log.size();
    fault::Signal flop(name);
    flop.flip(bit);
    env.dut()->eval();
    std::printf("[%" PRIu64 "] flipped bit %u of %s while idle\n", env.cycle, bit, name.c_str());
    env.run(400);
    ++corrected;
    env.check(env.mem.ar_log.size() == reads && env.mem.write_log.size() == writes,
              name + " while idle: the engine went to the bus");
    expect_no_alarm(env, name + " while idle");
    expect_slots(env, 1, name + " while idle");
    uint32_t count = env.read(CEL_REG_CORR_COUNT);
    env.check(count == corrected,
              name + " while idle: CORR_COUNT " + std::to_string(count) + ", expected " + std::to_string(corrected));
  }
  expect_next_jobs(b, 1, "after the idle flips");
});

// E' STORE ROUND

// The e' store's round register flipped while it reads, while it writes, or
// its parity bit alone: the store flags it as a memory fault, FAULT with
// SRAM_DED. A read flip picks a bit whose other round is below t, so that
// round holds written words.
enum class StorePhase { kRead, kWrite, kParity };

std::function<Injection(Bench&)> estore_round(StorePhase phase) {
  return [phase](Bench& b) {
    Env* envp = &b.env;
    unsigned t = b.ps.t;
    std::string store = kDut + ".u_mat.u_estore.";
    auto round = std::make_shared<fault::Signal>(store + "round_q");
    auto active = std::make_shared<fault::Signal>(store + (phase == StorePhase::kWrite ? "wr_valid_i" : "rd_active_q"));
    auto reading = std::make_shared<fault::Signal>(store + "reading_q");
    auto done = std::make_shared<bool>(false);
    auto round2 = in_round(2);
    Injection inj;
    inj.poll = [=] {
      if (*done || !round2(*envp) || !active->bit(0)) return;
      if (phase == StorePhase::kRead && !reading->bit(0)) return;
      if (phase == StorePhase::kParity) {
        fault::Signal parity(store + "u_round_check.parity_q");
        parity.flip(0);
      } else {
        uint32_t now = round->get()[0];
        unsigned bit = 0;
        while (bit < round->width() && (now ^ (1u << bit)) >= t) ++bit;
        if (bit == round->width()) return;
        round->flip(bit);
        std::printf("[%" PRIu64 "] e' store round %u flipped to %u\n", envp->cycle, now, now ^ (1u << bit));
      }
      envp->dut()->eval();
      *done = true;
    };
    inj.fired = [done] { return *done; };
    return inj;
  };
}
Register r_estore_read("fault_estore_round_read_sign", [](Env& env) {
  sign_fault(env, "the e' store round flipped in a read", CEL_ALARM_SRAM_DED, estore_round(StorePhase::kRead));
});
Register r_estore_read_plain("fault_estore_round_read_plain_sign", [](Env& env) {
  sign_fault(env, "the e' store round flipped in a read, without verify after sign", CEL_ALARM_SRAM_DED,
             estore_round(StorePhase::kRead), false, false, false);
});
Register r_estore_write("fault_estore_round_write_sign", [](Env& env) {
  sign_fault(env, "the e' store round flipped in a write", CEL_ALARM_SRAM_DED, estore_round(StorePhase::kWrite));
});
Register r_estore_parity("fault_estore_round_parity_sign", [](Env& env) {
  sign_fault(env, "the e' store round parity flipped", CEL_ALARM_SRAM_DED, estore_round(StorePhase::kParity));
});

// The e' store's read word index, and the round of the arithmetic command
// register, flipped without verify after sign, so no later check can catch a
// wrong y or v: only FAULT or the model's signature is handled.
Register r_estore_word("fault_estore_word_read_plain_sign", [](Env& env) {
  sign_fault(env, "the e' store read word flipped, without verify after sign", kEither, [](Bench& b) {
    Env* envp = &b.env;
    std::string store = kDut + ".u_mat.u_estore.";
    auto active = std::make_shared<fault::Signal>(store + "rd_active_q");
    auto reading = std::make_shared<fault::Signal>(store + "reading_q");
    auto done = std::make_shared<bool>(false);
    auto round2 = in_round(2);
    Injection inj;
    inj.poll = [=] {
      if (*done || !round2(*envp) || !active->bit(0) || !reading->bit(0)) return;
      fault::Signal word(store + "rd_word_q");
      word.flip(0);
      envp->dut()->eval();
      *done = true;
      std::printf("[%" PRIu64 "] flipped bit 0 of %s\n", envp->cycle, word.name().c_str());
    };
    inj.fired = [done] { return *done; };
    return inj;
  }, false, false, false);
});
// Flipped to an earlier round in the cycle after cel_arith takes a command
// while the sequencer is in round 2 of the loop given (1 writes e', 3 is the
// body loop). In the loop that reads e' for y, the harness saw no command
// taken while the sequencer showed round 2.
void arith_round(Env& env, unsigned loop) {
  sign_fault(env, "the arithmetic command round flipped in loop " + std::to_string(loop) + ", without verify after sign",
             kEither, [loop](Bench& b) {
               Env* envp = &b.env;
               auto valid = std::make_shared<fault::Signal>(kDut + ".u_seq.u_issue.u_arith_reg.valid_q");
               auto round = std::make_shared<fault::Signal>(kDut + ".u_arith.u_front.round_q");
               auto seq_round = std::make_shared<fault::Signal>(kDut + ".u_seq.round_q");
               auto was = std::make_shared<bool>(false);
               auto last = std::make_shared<uint32_t>(~0u);
               auto entries = std::make_shared<unsigned>(0);
               auto done = std::make_shared<bool>(false);
               Injection inj;
               inj.poll = [=] {
                 uint32_t now_round = seq_round->get()[0];
                 if (now_round == 2 && *last != 2) ++*entries;
                 *last = now_round;
                 bool now = valid->bit(0);
                 bool taken = *was && !now;
                 *was = now;
                 if (*done || !taken || now_round != 2 || *entries != loop) return;
                 uint32_t value = round->get()[0];
                 if (!value) return;
                 unsigned bit = 0;
                 while (!((value >> bit) & 1u)) ++bit;
                 round->flip(bit);
                 envp->dut()->eval();
                 *done = true;
                 std::printf("[%" PRIu64 "] arithmetic round %u flipped to %u\n", envp->cycle, value, value ^ (1u << bit));
               };
               inj.fired = [done] { return *done; };
               return inj;
             },
             false, false, false);
}
Register r_arith_round_commit("fault_arith_round_commit_plain_sign", [](Env& env) { arith_round(env, 1); });
Register r_arith_round_body("fault_arith_round_body_plain_sign", [](Env& env) { arith_round(env, 3); });

// DROPPED SEED-TREE WRITE (ROW R14)

// Holds one seed-tree node at its old value: the first write whose data holds
// the node's seed is undone before the next clock edge, in every tile of the
// word, so the memory looks as if the write never came.
class DroppedWrite {
 public:
  DroppedWrite(Env& env, const Bytes& seed) : env_(env), seed_(seed), snapshot_(seed_tree()) {}
  void arm() { snapshot_.take(); }
  void poll() {
    if (dropped_) return;
    for (auto [array, word] : snapshot_.changes()) {
      if (!holds_seed(word)) continue;
      for (size_t a = 0; a < snapshot_.arrays().size(); ++a)
        fault::Signal(snapshot_.arrays()[a].name, word).set(old_[a][word]);
      env_.dut()->eval();
      dropped_ = true;
      where_ = word;
      std::printf("[%" PRIu64 "] dropped the write of seed-tree word %d\n", env_.cycle, word);
      return;
    }
  }
  bool dropped() const { return dropped_; }

  // the words before the job, kept once when armed
  void keep_old() {
    old_.clear();
    for (const fault::Target& t : snapshot_.arrays()) {
      old_.emplace_back();
      for (unsigned w = 0; w < t.words; ++w) old_.back().push_back(fault::Signal(t.name, static_cast<int>(w)).get());
    }
  }

 private:
  // the node's seed bytes, in order, somewhere in the tiles of the word read low byte first
  bool holds_seed(int word) const {
    Bytes image;
    for (const fault::Target& t : snapshot_.arrays()) {
      std::vector<uint32_t> v = fault::Signal(t.name, word).get();
      for (unsigned byte = 0; byte < t.width / 8; ++byte) image.push_back(static_cast<uint8_t>(v[byte / 4] >> (8 * (byte % 4))));
    }
    return std::search(image.begin(), image.end(), seed_.begin(), seed_.end()) != image.end();
  }

  Env& env_;
  Bytes seed_;
  fault::Snapshot snapshot_;
  std::vector<std::vector<std::vector<uint32_t>>> old_;
  bool dropped_ = false;
  int where_ = -1;
};

// SIGNs with verify after sign, each with the write of one seed-tree node
// dropped. Each must end in FAULT with nothing of the signature left, or in
// the model's signature; another signature, accepted or not, is the R14 leak.
void dropped_seed_write(Env& env, const std::string& set) {
  Bench b(env, set);
  SignedMsg s = b.message(env.seed * 10 + 21, 120);
  Bytes seed(b.seed.begin(), b.seed.begin() + b.d.lb), salt(b.salt.begin(), b.salt.begin() + 2 * b.d.lb);
  cel::SignTrace trace = cel::sign_trace(b.ps, b.key, seed, salt, s.msg);
  env.check(trace.sig == cel::sign(b.ps, b.key, seed, salt, s.msg), "the model's trace gives its signature");

  // the root, then a revealed and a hidden internal node, then a revealed and a hidden leaf
  size_t nodes = trace.seed_node.size(), leaves = b.ps.t, first_leaf = nodes - leaves;
  std::vector<std::pair<size_t, std::string>> picks = {{0, "the root"}};
  auto pick = [&](size_t from, size_t to, bool revealed, const std::string& what) {
    for (size_t n = from; n < to; ++n)
      if (static_cast<bool>(trace.revealed[n]) == revealed) {
        picks.push_back({n, what});
        return;
      }
    std::printf("no %s in this signature\n", what.c_str());
  };
  pick(1, first_leaf, true, "a revealed internal node");
  pick(1, first_leaf, false, "a hidden internal node");
  pick(first_leaf, nodes, true, "a leaf on the path");
  pick(first_leaf, nodes, false, "a leaf off the path");

  for (auto [node, what] : picks) {
    std::string name = set + ", " + what + " (node " + std::to_string(node) + ")";
    if (!(env.read(CEL_REG_SLOT_VALID) & 1u)) {
      b.keygen(0, 0, Status::kOk, name + ": KEYGEN");
      ring_and_drain(env);
    }
    Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
    job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
    job.msg_addr = env.place(s.msg);
    job.msg_len = static_cast<uint32_t>(s.msg.size());
    job.sig_len = b.d.sig_bytes;
    Bytes before(job.sig_len, 0xEE);
    job.sig_addr = env.place(before);
    Expect e = expect_status(Status::kOk, name, b.d.sig_bytes);
    e.status = {Status::kOk, Status::kFault};
    e.out_bytes_free = true;
    env.post(job, e);
    size_t completions = env.completions.size();
    DroppedWrite drop(env, trace.seed_node[node]);
    drop.keep_old();
    drop.arm();
    run_with(env, [&] { drop.poll(); });
    env.check(drop.dropped(), name + ": no seed-tree write carried the node's seed");

    const Completion& c = env.completions.at(completions);
    Bytes got = env.mem.read(job.sig_addr, job.sig_len);
    if (static_cast<Status>(c.status) == Status::kFault) {
      size_t left = 0;
      for (size_t j = 0; j < got.size(); ++j) left += got[j] != 0 && got[j] != before[j];
      env.check(c.out_bytes == 0 && left == 0, name + ": FAULT with " + std::to_string(c.out_bytes) +
                                                   " output bytes and " + std::to_string(left) + " signature bytes left");
      uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
      env.check(cause != 0 && env.dut()->alarm_o, name + ": FAULT without an alarm cause");
      std::printf("%s: FAULT, ALARM_CAUSE %s\n", name.c_str(), hex32(cause).c_str());
      env.write(CEL_REG_ALARM_CAUSE, cause);
      env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
      expect_cleared(b, name);
    } else {
      env.check(c.out_bytes == b.d.sig_bytes, name + ": OK with " + std::to_string(c.out_bytes) + " output bytes");
      bool exact = got == trace.sig;
      std::string verdict = exact ? "the model's signature"
                            : cel::verify(b.ps, b.key.pk, s.msg, got) == Status::kOk ? "another accepted signature"
                                                                                     : "a signature the model rejects";
      env.check(exact, name + ": OK with " + verdict);
      std::printf("%s: OK with %s\n", name.c_str(), verdict.c_str());
    }
  }
  expect_next_jobs(b, 1, set + " after the dropped writes");
}
Register r_r14_truncated("fault_r14_seed_write_truncated", [](Env& env) { dropped_seed_write(env, "tiny-r-t128"); });
Register r_r14_fast("fault_r14_seed_write_fast", [](Env& env) { dropped_seed_write(env, "tiny-g-f128"); });

// FAULT OVER A FILLED BUFFER

// A SIGN over a buffer filled with a pattern: OK writes exactly the model's
// signature, zero tail included, and nothing past sig_bytes; FAULT leaves
// every byte the engine wrote zero and every other byte as it was.
struct PatternRun {
  Job job;
  Bytes before;
  size_t writes_from = 0;
};

Bytes pattern(size_t len) {
  Bytes p(len);
  for (size_t j = 0; j < len; ++j) p[j] = static_cast<uint8_t>(0x81 + 37 * j);  // never zero
  for (uint8_t& x : p)
    if (!x) x = 0x5A;
  return p;
}

void check_pattern(Env& env, const PatternRun& run, const Completion& c, const Bytes& want, const std::string& what) {
  Bytes now = env.mem.read(run.job.sig_addr, run.job.sig_len);
  std::vector<bool> written(run.job.sig_len, false);
  size_t stray = 0;
  for (size_t j = run.writes_from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    if (wb.id != 1) continue;
    for (size_t k = 0; k < wb.strobe.size(); ++k) {
      if (!wb.strobe[k]) continue;
      uint64_t a = wb.addr + k;
      if (a < run.job.sig_addr || a >= run.job.sig_addr + run.job.sig_len)
        ++stray;
      else
        written[a - run.job.sig_addr] = true;
    }
  }
  env.check(stray == 0, what + ": " + std::to_string(stray) + " bytes written outside the buffer");
  size_t wrote = std::count(written.begin(), written.end(), true);
  if (static_cast<Status>(c.status) == Status::kOk) {
    env.check(c.out_bytes == want.size(), what + ": OK with " + std::to_string(c.out_bytes) + " output bytes");
    env.check(std::equal(want.begin(), want.end(), now.begin()), what + ": signature differs from the model");
    size_t past = 0;
    for (size_t j = want.size(); j < now.size(); ++j) past += written[j] || now[j] != run.before[j];
    env.check(past == 0, what + ": " + std::to_string(past) + " bytes past sig_bytes changed");
  } else {
    env.check(static_cast<Status>(c.status) == Status::kFault && c.out_bytes == 0,
              what + ": status " + std::to_string(c.status) + " with " + std::to_string(c.out_bytes) + " output bytes");
    size_t nonzero = 0, changed = 0;
    for (size_t j = 0; j < now.size(); ++j) {
      if (written[j]) nonzero += now[j] != 0;
      else changed += now[j] != run.before[j];
    }
    env.check(nonzero == 0, what + ": " + std::to_string(nonzero) + " written bytes not zero after the FAULT");
    env.check(changed == 0, what + ": " + std::to_string(changed) + " bytes changed that the engine never wrote");
  }
  std::printf("%s: status %u, %zu of %u buffer bytes written\n", what.c_str(), c.status, wrote, run.job.sig_len);
}

Register r_pattern("fault_pattern_sign", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  Bytes seed(b.seed.begin(), b.seed.begin() + b.d.lb), salt(b.salt.begin(), b.salt.begin() + 2 * b.d.lb);

  // a message whose signature ends in a zero tail
  SignedMsg s;
  Bytes want;
  size_t tail = 0;
  for (uint64_t k = 0; k < 64 && !tail; ++k) {
    s = b.message(env.seed * 100 + 30 + k, 90);
    want = cel::sign(b.ps, b.key, seed, salt, s.msg);
    for (const cel::Field& f : cel::layout(b.ps, want))
      if (f.kind == cel::FieldKind::kTail) tail = f.length;
  }
  env.check(tail > 0, "no message of 64 gives a signature with a zero tail");
  std::printf("zero tail of %zu bytes\n", tail);

  auto post = [&](Status status, const std::string& what) {
    PatternRun run;
    run.job = plain_job(env, CEL_OP_SIGN, 0, 0);
    run.job.flags = CEL_FLAG_VERIFY_AFTER_SIGN;
    run.job.msg_addr = env.place(s.msg);
    run.job.msg_len = static_cast<uint32_t>(s.msg.size());
    run.job.sig_len = b.d.sig_bytes + 21;
    run.before = pattern(run.job.sig_len);
    run.job.sig_addr = env.place(run.before);
    run.writes_from = env.mem.write_log.size();
    env.post(run.job, expect_status(status, what, status == Status::kOk ? b.d.sig_bytes : 0));
    return run;
  };
  auto keygen = [&] {
    if (env.read(CEL_REG_SLOT_VALID) & 1u) return;
    b.keygen(0, 0, Status::kOk, "KEYGEN");
    ring_and_drain(env);
  };
  auto clear_alarm = [&](uint32_t cause, const std::string& what) {
    uint32_t got = env.read(CEL_REG_ALARM_CAUSE);
    env.check((got & cause) == cause, what + ": ALARM_CAUSE " + hex32(got) + ", expected bit " + hex32(cause));
    env.write(CEL_REG_ALARM_CAUSE, got);
    env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
  };

  // OK: the model's signature with its zero tail over the pattern
  keygen();
  size_t from = env.completions.size();
  PatternRun ok = post(Status::kOk, "SIGN over a filled buffer");
  ring_and_drain(env);
  check_pattern(env, ok, env.completions.at(from), want, "OK over a filled buffer");

  // FAULT before any signature write: a shadow Keccak bit in the round loop
  keygen();
  from = env.completions.size();
  PatternRun early = post(Status::kFault, "SIGN with an early Keccak fault");
  auto lockstep = std::make_shared<fault::Signal>(kDut + ".u_shake.lockstep_q");
  unsigned seen = 0;
  auto round1 = in_round(1);
  FlopUpset keccak(env, kDut + ".u_shake.u_shadow.state_q", fixed({321}),
                   [&] { return round1(env) && lockstep->bit(0) && ++seen == 2; });
  run_with(env, [&] { keccak.poll(); });
  env.check(keccak.fired(), "the early Keccak upset happened");
  check_pattern(env, early, env.completions.at(from), want, "FAULT before the first write");
  clear_alarm(CEL_ALARM_KECCAK, "early Keccak fault");

  // FAULT between writes: a job register bit once the first data burst has its response
  keygen();
  from = env.completions.size();
  PatternRun middle = post(Status::kFault, "SIGN with a job register fault after its first write");
  FlopUpset job_bit(env, kDut + ".u_seq.u_job.job_q", fixed({171}), [&, first = after_first_write()] { return first(env); });
  run_with(env, [&] { job_bit.poll(); });
  env.check(job_bit.fired(), "the job register upset happened");
  check_pattern(env, middle, env.completions.at(from), want, "FAULT after the first write");
  clear_alarm(CEL_ALARM_PARITY, "job register fault");

  // FAULT after the zero tail: verify after sign rejects a body byte changed in host memory
  keygen();
  from = env.completions.size();
  PatternRun late = post(Status::kFault, "SIGN whose signature changes in host memory");
  uint64_t flipped = 0;
  auto chained = env.mem.on_write_done;
  env.mem.on_write_done = [&, chained](const WriteBurst& wb) {
    if (chained) chained(wb);
    if (flipped || wb.id != 1) return;
    for (size_t k = 0; k < wb.strobe.size(); ++k) {
      uint64_t a = wb.addr + k;
      if (!wb.strobe[k] || a < late.job.sig_addr || a >= late.job.sig_addr + b.d.sig_bytes) continue;
      env.mem.write(a, Bytes{static_cast<uint8_t>(env.mem.byte(a) ^ 0x10)});
      flipped = a;
      return;
    }
  };
  ring_and_drain(env);
  env.mem.on_write_done = chained;
  env.check(flipped != 0, "a signature byte was changed after its write");
  check_pattern(env, late, env.completions.at(from), want, "FAULT by the verify after sign");
  clear_alarm(CEL_ALARM_VERIFY_REJECT, "verify after sign reject");
  // the tail was written before the check, so the FAULT had to zero it again
  bool tail_written = false;
  size_t tail_from = b.d.sig_bytes - tail;
  for (size_t j = late.writes_from; j < env.mem.write_log.size() && !tail_written; ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    for (size_t k = 0; k < wb.strobe.size(); ++k)
      if (wb.id == 1 && wb.strobe[k] && wb.addr + k >= late.job.sig_addr + tail_from &&
          wb.addr + k < late.job.sig_addr + b.d.sig_bytes)
        tail_written = true;
  }
  env.check(tail_written, "the rejected SIGN wrote no byte of its zero tail");

  expect_next_jobs(b, 1, "after the filled-buffer SIGNs");
});

// RESULT WAITING FOR THE JOB QUEUE

// A command register's valid pair broken while a PRESIGN's result waits: the
// PRESIGN keeps its OK, and the fault is one outside a job, so the just
// parked presign goes and its working memory is scrubbed. The fault comes from
// no key slot check, so both keys are kept.
Register r_result_presign("fault_result_wait_presign", [](Env& env) {
  Bench b(env, "tiny-r-t128");
  b.keygen(0, 0, Status::kOk, "KEYGEN");
  Key other = key_for(b.ps, env.seed * 10 + 18);
  env.import_pk(0, 3, other.pk, Status::kOk, "IMPORT_PK into slot 3");
  ring_and_drain(env);
  expect_slots(env, 1u | 1u << 3, "before the PRESIGN");
  FlopUpset upset(env, kDut + ".u_seq.u_issue.u_arith_reg.valid_n_q", fixed({0}), in_result(env));
  env.post(plain_job(env, CEL_OP_PRESIGN, 0, 0), expect_status(Status::kOk, "PRESIGN with an upset in its result"));
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), "the PRESIGN's result never waited");
  expect_alarm(env, CEL_ALARM_PARITY, "parity upset while the PRESIGN result waits");
  expect_slots(env, 1u | 1u << 3, "parity upset while the PRESIGN result waits");
  env.check(!(env.read(CEL_REG_PRESIGN) & CEL_PRESIGN_PARKED), "the presign is still parked after the upset");
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 20000, "STATUS.IDLE after the scrub");
  expect_cleared(b, "parity upset while the PRESIGN result waits");
  Job sign = plain_job(env, CEL_OP_SIGN, 0, 0);
  sign.flags = CEL_FLAG_USE_PRESIGN;
  sign.sig_len = b.d.sig_bytes;
  sign.sig_addr = env.alloc(sign.sig_len);
  env.post(sign, expect_status(Status::kNoPresign, "SIGN with use presign after the discard"));
  ring_and_drain(env);
  expect_next_jobs(b, 1, "after the upset in the PRESIGN result");
});

// The same upset while a SIGN's result waits: the signature is in host memory
// with every write response, so the SIGN keeps its OK and its bytes, and both
// keys are kept.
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
  FlopUpset upset(env, kDut + ".u_seq.u_issue.u_arith_reg.valid_n_q", fixed({0}), in_result(env));
  env.post(job, e);
  run_with(env, [&] { upset.poll(); });
  env.check(upset.fired(), "the SIGN's result never waited");
  expect_alarm(env, CEL_ALARM_PARITY, "parity upset while the SIGN result waits");
  expect_slots(env, 1u | 1u << 3, "parity upset while the SIGN result waits");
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
  // main and shadow state, the suspended contexts, the absorb and squeeze buffers and the output queue
  Group keccak{"keccak", {}, {}};
  for (const char* name : {".u_shake.u_main.state_q", ".u_shake.u_shadow.state_q"})
    keccak.flops.push_back({kDut + name, 1600, 0});
  auto state = fault::find(kDut + ".u_shake", [](const std::string& leaf, const std::string& full) {
    bool context = leaf == "state_q" && full.find(".u_ctx.") != std::string::npos;
    bool buffer = leaf == "buffer_q" || leaf == "part_q" || leaf == "queue_q";
    return context || buffer;
  });
  for (const char* part : {".u_ctx.", ".u_absorb.", ".u_squeeze."})
    if (std::none_of(state.begin(), state.end(), [&](const fault::Target& t) { return t.name.find(part) != std::string::npos; }))
      throw Fatal(std::string("no Keccak group flops in ") + part);
  keccak.flops.insert(keccak.flops.end(), state.begin(), state.end());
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
  unsigned index = 0;           // row of a batch
  std::function<bool()> when;   // a directed run: the first cycle from `cycle` on where this holds
};

// A batch forks one child per upset at the upset's cycle, so each child holds
// exactly the state a fresh run has there, and the boot, the KEYGEN and the
// SIGN up to the upset run once. At most `jobs` children run at a time, and
// the parent waits while they do.
class Forker {
 public:
  Forker(unsigned jobs, std::string logs, unsigned wall, double child_wall)
      : child_wall_limit(child_wall), jobs_(std::max(jobs, 1u)), logs_(std::move(logs)), wall_(wall) {}

  double child_wall_limit;  // the harness's own limit, as in a fresh run

  // true in the child, whose output goes to its own log
  bool spawn(const Upset& u) {
    while (running_.size() >= jobs_) reap(true);
    std::fflush(stdout);
    std::fflush(stderr);
    pid_t pid = fork();
    if (pid < 0) throw Fatal("fork failed for upset " + std::to_string(u.index));
    if (pid == 0) {
      std::string log = logs_ + "/" + std::to_string(u.index) + ".log";
      if (!std::freopen(log.c_str(), "w", stdout)) _exit(3);
      dup2(fileno(stdout), fileno(stderr));
      alarm(wall_);
      return true;
    }
    running_[pid] = u.index;
    return false;
  }

  void reap(bool block) {
    int status = 0;
    pid_t pid = waitpid(-1, &status, block ? 0 : WNOHANG);
    if (pid <= 0) return;
    auto it = running_.find(pid);
    if (it == running_.end()) return;
    std::printf("DONE %u\n", it->second);
    std::fflush(stdout);
    running_.erase(it);
  }

  void wait_all() {
    while (!running_.empty()) reap(true);
  }

 private:
  unsigned jobs_;
  std::string logs_;
  unsigned wall_;
  std::map<pid_t, unsigned> running_;
};

std::string run_upsets(Env& env, const std::string& job_name, const std::string& set, const std::string& sig,
                       const std::vector<Upset>& upsets, Forker* forker) {
  Bench b(env, set);
  bool golden = upsets.empty();
  std::vector<Group> all = golden ? groups() : std::vector<Group>{};
  fault::Snapshot swept([&] {
    std::vector<fault::Target> arrays;
    for (const Group& g : all) arrays.insert(arrays.end(), g.arrays.begin(), g.arrays.end());
    return arrays;
  }());

  // every name is checked here, so a bad row fails the run before any child starts
  std::vector<const Upset*> order;
  for (const Upset& u : upsets) {
    fault::Signal check(u.target, u.word);
    if (u.bit >= check.width()) throw Fatal(check.name() + " has no bit " + std::to_string(u.bit));
    order.push_back(&u);
  }
  std::stable_sort(order.begin(), order.end(), [](const Upset* x, const Upset* y) { return x->cycle < y->cycle; });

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
    if (sig == "invalid") {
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
  const Upset* mine = nullptr;  // the upset this process runs; none in a batch's parent
  size_t next = 0;
  auto poll = [&] {
    if (!start) start = env.cycle;
    uint64_t at = env.cycle - start;
    if (golden && at % 64 == 0)
      for (auto w : swept.changes()) live.insert(w);
    while (!mine && next < order.size() && order[next]->cycle <= at && (!order[next]->when || order[next]->when())) {
      const Upset& u = *order[next++];
      if (forker && !forker->spawn(u)) continue;
      mine = &u;
      fault::Signal flop(u.target, u.word);
      std::string before = flop.width() <= 64 ? fault::hex(flop.get()) : "wide";
      flop.flip(u.bit);
      env.dut()->eval();
      std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s)\n", env.cycle, u.bit, flop.name().c_str(), before.c_str());
      std::printf("sequencer at the flip: state %s round %s loop %s pc %s\n",
                  fault::hex(fault::Signal(kDut + ".u_seq.state_q").get()).c_str(),
                  fault::hex(fault::Signal(kDut + ".u_seq.round_q").get()).c_str(),
                  fault::hex(fault::Signal(kDut + ".u_seq.loop_q").get()).c_str(),
                  fault::hex(fault::Signal(kDut + ".u_seq.u_pc.pc_q").get()).c_str());
      if (forker) {
        env.restart_wall_clock();
        env.wall_limit = forker->child_wall_limit;
      }
    }
    if (forker && !mine && at % 64 == 0) forker->reap(false);
  };
  try {
    run_with(env, poll, 600000);
  } catch (const Fatal& f) {
    outcome = "hang";
    std::printf("%s\n", f.what());
  }
  uint64_t length = env.cycle - start;
  // a directed run aimed by the design's state must reach that state
  if (!forker && !order.empty() && order[0]->when)
    env.check(mine != nullptr, "the directed upset of " + order[0]->target + " never landed");
  bool parent = forker && !mine;
  if (parent) {
    for (; next < order.size(); ++next) std::printf("MISSED %u\n", order[next]->index);
    forker->wait_all();
  }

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
      Key next_key = key_for(b.ps, env.seed * 10 + 11);
      SignedMsg n = sign_for(b.ps, next_key, env.seed * 10 + 12, 33);
      env.import_pk(0, 5, next_key.pk, Status::kOk, "IMPORT_PK after the upset");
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
  if (parent) {
    // the parent ran the job with no upset, so it must end like the golden run
    env.check(outcome == "ok", "the batch's run without an upset ends " + outcome);
    std::printf("BATCH job=%s cycles=%" PRIu64 " upsets=%zu outcome=%s\n", job_name.c_str(), length, order.size(),
                outcome.c_str());
    return outcome;
  }
  if (!mine) throw Fatal("the upset's cycle was never reached");
  std::printf("UPSET job=%s target=%s word=%d bit=%u cycle=%" PRIu64 " ended=%" PRIu64 " outcome=%s class=%s\n",
              job_name.c_str(), mine->target.c_str(), mine->word, mine->bit, mine->cycle, env.cycle, outcome.c_str(),
              handled ? "handled" : "escape");
  if (forker) {
    std::fflush(stdout);
    _exit(0);
  }
  // an escape is the campaign's finding, not a harness failure
  env.errors = std::min(env.errors, errors_before);
  return outcome;
}

std::string run_upset(Env& env, const Upset& u) {
  if (u.target == "none") return run_upsets(env, u.job, u.set, u.sig, {}, nullptr);
  return run_upsets(env, u.job, u.set, u.sig, {u}, nullptr);
}

Register r_upset("fault_upset", [](Env& env) {
  run_upset(env, {plusarg(env, "job", "sign"), plusarg(env, "set", "tiny-r-t128"), plusarg(env, "sig", "valid"),
                  plusarg(env, "target", "none"), std::stoi(plusarg(env, "word", "-1")),
                  static_cast<unsigned>(std::stoul(plusarg(env, "bit", "0"))),
                  std::stoull(plusarg(env, "cycle", "0"))});
});

// Rows of "index target word bit cycle" from +upsets, each in a child of its own.
Register r_batch("fault_batch", [](Env& env) {
  std::string job = plusarg(env, "job", "sign"), set = plusarg(env, "set", "tiny-r-t128");
  std::string sig = plusarg(env, "sig", "valid"), file = plusarg(env, "upsets", "");
  std::FILE* f = std::fopen(file.c_str(), "r");
  if (!f) throw Fatal("cannot read the upset list " + file);
  std::vector<Upset> upsets;
  char target[512];
  int word;
  unsigned index, bit;
  unsigned long long cycle;
  while (std::fscanf(f, "%u %511s %d %u %llu", &index, target, &word, &bit, &cycle) == 5)
    upsets.push_back({job, set, sig, target, word, bit, cycle, index});
  bool whole = std::feof(f);
  std::fclose(f);
  if (!whole || upsets.empty()) throw Fatal("the upset list " + file + " has a row that does not parse, or none");
  // the parent runs the whole campaign, so only the children keep the per-run wall-clock limit
  double wall = env.wall_limit;
  env.wall_limit = 1e9;
  Forker forker(static_cast<unsigned>(std::stoul(plusarg(env, "jobs", "1"))), plusarg(env, "logs", "."),
                static_cast<unsigned>(std::stoul(plusarg(env, "wall", "900"))), wall);
  run_upsets(env, job, set, sig, upsets, &forker);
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
// The campaign's flip came 2,051 cycles after the doorbell of a one-path
// VERIFY, in round 14 of its loop. The paths2 VERIFY has left that loop by
// then, so the flip waits for the round register to read 14 in both builds,
// which with two paths is the pair of rounds 14 and 15.
Register r_stale_write("fault_stale_write_verify", [](Env& env) {
  auto round = in_round(14);
  Upset u{"verify", "tiny-r-t128", "invalid", kDut + ".u_seq.u_issue.u_write_reg.valid_q", -1, 0, 2051};
  if (env.paths() > 1) u.cycle = 0;
  u.when = [round, &env] { return round(env); };
  escape_case(env, u);
});

// SCOREBOARD COUNT AROUND THE TAKE

// The campaign's VERIFY of a mutated signature under the key imported into
// slot 0, with bit 17 of the scoreboard count (a count bit of unit 4, which
// is idle, so its parity fails) flipped when `when` first holds. Returns the
// cycles of the flip and of the take.
std::pair<uint64_t, uint64_t> count_verify(Bench& b, Status want, const std::function<bool(Env&)>& when,
                                           const std::string& what) {
  Env& env = b.env;
  SignedMsg s = b.message(env.seed * 10 + 9, 97);
  env.import_pk(0, 0, b.key.pk, Status::kOk, "IMPORT_PK before the VERIFY");
  ring_and_drain(env);
  expect_slots(env, 1, what + ": before the VERIFY");
  for (const cel::Mutant& mutant : cel::mutants(b.ps, s.sig, env.seed))
    if (mutant.sig.size() == s.sig.size() && mutant.name.find("y") != std::string::npos) {
      s.sig = mutant.sig;
      break;
    }
  env.check(cel::verify(b.ps, b.key.pk, s.msg, s.sig) == Status::kInvalid, what + ": the model accepts the mutant");
  env.verify_job(0, 0, s.msg, s.sig, want, "VERIFY with " + what);

  fault::Signal valid(kDut + ".u_seq.job_valid_i"), ready(kDut + ".u_seq.job_ready_o");
  uint64_t taken = 0, flipped = 0;
  FlopUpset upset(env, kDut + ".u_seq.u_board.count_q", fixed({17}), [&] {
    if (!when(env)) return false;
    flipped = env.cycle;
    return true;
  });
  run_with(env, [&] {
    if (!taken && valid.bit(0) && ready.bit(0)) taken = env.cycle;
    upset.poll();
  });
  env.check(upset.fired(), what + ": the upset never happened");
  env.check(taken != 0, what + ": the sequencer never took the VERIFY");
  std::printf("%s: flipped in cycle %" PRIu64 ", VERIFY taken in cycle %" PRIu64 "\n", what.c_str(), flipped, taken);
  return {flipped, taken};
}

// The campaign's aim, 8 cycles after the VERIFY's doorbell, lands while the
// descriptor is still on its way to the sequencer, which is between jobs. The
// scoreboard is held at zero there, so the count is restored and counted in
// CORR_COUNT with no alarm, and the VERIFY ends with the model's verdict.
Register r_count_start("fault_count_start_verify", [](Env& env) {
  const std::string what = "a scoreboard count bit flipped 8 cycles after the doorbell";
  Bench b(env, "tiny-r-t128");
  env.write(CEL_REG_CORR_COUNT, 0);
  auto [flipped, taken] = count_verify(b, Status::kInvalid, after(8), what);
  env.check(flipped < taken, what + ": the upset came after the take");
  expect_no_alarm(env, what);
  expect_slots(env, 1, what);
  uint32_t count = env.read(CEL_REG_CORR_COUNT);
  env.check(count == 1, what + ": CORR_COUNT " + std::to_string(count) + ", expected 1");
  env.wait_until([&] { return (env.read(CEL_REG_STATUS) & CEL_STATUS_IDLE) != 0; }, 20000, what + ": STATUS.IDLE");
  expect_next_jobs(b, 1, what);
});

// The same count flipped 8 cycles after the sequencer takes the VERIFY: a
// fault of the running job, which ends FAULT with zero output bytes. A VERIFY
// holds no secret, so slot 0 keeps its key.
Register r_count_taken("fault_count_taken_verify", [](Env& env) {
  const std::string what = "a scoreboard count bit flipped 8 cycles after the take";
  Bench b(env, "tiny-r-t128");
  auto [flipped, taken] = count_verify(b, Status::kFault, after_take(8), what);
  env.check(flipped == taken + 8, what + ": flipped " + std::to_string(flipped - taken) + " cycles after the take");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  expect_slots(env, 1, what);
  expect_cleared(b, what);
  expect_next_jobs(b, 1, what);
});

// SHAKE OUTPUT QUEUE

// The queue never holds two beats in a SIGN of this harness, so a beat behind
// the head is reached only in the unit test. Here its level is flipped from
// empty to one beat, which offers a stale entry with good parity, and from one
// beat to empty, which drops a beat. Either must end in FAULT or in the
// model's signature.
void queue_level(Env& env, uint32_t level) {
  auto signal = std::make_shared<fault::Signal>(kDut + ".u_shake.u_squeeze.queue_level_q");
  Upset u{"sign", "tiny-r-t128", "valid", signal->name(), -1, 0, 3000};
  u.when = [signal, level] { return signal->get()[0] == level; };
  escape_case(env, u);
}
Register r_queue_phantom("fault_shake_queue_phantom_sign", [](Env& env) { queue_level(env, 0); });
Register r_queue_lost("fault_shake_queue_lost_sign", [](Env& env) { queue_level(env, 1); });

}  // namespace
}  // namespace tb

#endif
