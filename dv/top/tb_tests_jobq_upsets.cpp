// Only the fault build (simulator VPI on every variable) defines CEL_FAULT_BUILD.
#ifdef CEL_FAULT_BUILD

#include <cinttypes>
#include <cstdio>
#include <memory>

#include "tb_fault_util.h"

namespace tb {
namespace {

using cel::Status;

const std::string kJobq = kDut + ".u_jobq";

// codes of the job queue's state register (D3_CODE[1], [2], [4] and [5])
const uint32_t kStateIdle = 0x07;
const uint32_t kStateOffer = 0x19;
const uint32_t kStateCplWait = 0x2A;
const uint32_t kStateCplSend = 0x2D;
// record beats handed over, bits 4:3 of the send progress
const unsigned kSendBeatsLsb = 3;

// prefetch entry, from bit 0: bus error copy, bus error, bad address copy,
// bad address, 8 parity bits, pk_len, pk_addr, sig_len, sig_addr, msg_len,
// msg_addr, tag
const unsigned kEntryPkAddrLsb = 44;
const unsigned kEntryTagLsb = 228;

uint64_t bits_of(const std::vector<uint32_t>& value, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  for (unsigned b = 0; b < width; ++b) {
    unsigned at = lsb + b;
    if (at / 32 < value.size() && (value[at / 32] >> (at % 32) & 1u)) v |= 1ull << b;
  }
  return v;
}

// BENCH

// The fault bench on tiny-r-t128, so every KEYGEN from the test seeds makes one key.
struct Rig : FaultBench {
  explicit Rig(Env& e) : FaultBench(e, cel::test_set("tiny-r-t128"), 41) {}

  Job keygen_job(unsigned slot) {
    Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot);
    job.pk_addr = env.alloc(d.pk_bytes);
    job.pk_len = d.pk_bytes;
    return job;
  }

  Expect keygen_ok(const Job& job, const std::string& what) {
    Expect e = expect_status(Status::kOk, what, d.pk_bytes);
    Bytes pk = key.pk;
    uint64_t addr = job.pk_addr;
    Env* envp = &env;
    e.check = [envp, pk, addr, what] {
      envp->check(envp->mem.read(addr, pk.size()) == pk, what + ": public key differs from the model");
    };
    return e;
  }
};

// the ring runs on: a KEYGEN and a VERIFY under its key, both against the model
void expect_next_jobs(Rig& r, unsigned slot, const std::string& what) {
  Job job = r.keygen_job(slot);
  r.env.post(job, r.keygen_ok(job, what + ": next KEYGEN"));
  SignedMsg s = r.message(r.env.seed * 10 + 7, 45);
  r.env.verify_job(0, slot, s.msg, s.sig, Status::kOk, what + ": next VERIFY");
  ring_and_drain(r.env);
  expect_no_alarm(r.env, what + ": next jobs");
}

// JOB QUEUE REGISTERS

enum class Moment {
  kWait,     // the first cycle in which the completion waits in JOB_CPL_WAIT
  kBetween,  // the record's first beat is handed to the DMA and its last is not
  kOffer     // the job waits for the sequencer to take it
};

const char* moment_name(Moment m) {
  switch (m) {
    case Moment::kWait:
      return "while its completion waits";
    case Moment::kBetween:
      return "between the record's two beats";
    default:
      return "while it is offered to the sequencer";
  }
}

// A KEYGEN into `slot` with one bit of a job queue register flipped at
// `moment` of that job. When the register is checked then, the KEYGEN's
// record reads FAULT with zero bytes, PARITY is set, the fault is one
// outside a job (every slot zeroized) and a record whose first beat had
// gone out is written again. When the register holds nothing then, the
// upset changes nothing: the record is the model's and no alarm is raised.
// Returns the slots valid afterwards.
uint32_t keygen_with_flip(Rig& r, const std::string& flop, unsigned bit, Moment moment, bool checked,
                          uint32_t slots_before, unsigned slot) {
  Env& env = r.env;
  std::string what = "KEYGEN with bit " + std::to_string(bit) + " of " + flop + " flipped " + moment_name(moment);
  Job job = r.keygen_job(slot);
  Expect e = checked ? expect_status(Status::kFault, what) : r.keygen_ok(job, what);
  if (checked && moment == Moment::kBetween) e.rewrites = 1;
  size_t records_before = env.completions.size();
  unsigned index = env.post(job, e) & CEL_RING_IDX_MASK;

  fault::Signal state(kJobq + ".state_q");
  fault::Signal run_idx(kJobq + ".u_run_idx.value_q");
  fault::Signal send(kJobq + ".u_send.value_q");
  fault::Signal target(kJobq + "." + flop);
  uint64_t flipped = 0;
  run_with(env, [&] {
    if (flipped || run_idx.get()[0] != index) return;
    uint32_t now = state.get()[0];
    bool at = false;
    switch (moment) {
      case Moment::kWait:
        at = now == kStateCplWait;
        break;
      case Moment::kBetween:
        at = now == kStateCplSend && (send.get()[0] >> kSendBeatsLsb & 3u) == 1;
        break;
      default:
        at = now == kStateOffer;
    }
    if (!at) return;
    std::string before = fault::hex(target.get());
    target.flip(bit);
    env.dut()->eval();
    flipped = env.cycle;
    std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s)\n", env.cycle, bit, target.name().c_str(),
                before.c_str());
  });
  env.check(flipped != 0, what + ": the moment never came");

  // every write of the job's record
  std::vector<Completion> records;
  for (size_t j = records_before; j < env.completions.size(); ++j)
    if (env.completions[j].index_byte == ((index & 0x7F) | ((index >> 6 & 1u) << 7)))
      records.push_back(env.completions[j]);
  unsigned want_writes = (checked && moment == Moment::kBetween) ? 2 : 1;
  env.check(records.size() == want_writes, what + ": " + std::to_string(records.size()) +
                                               " writes of the record, expected " + std::to_string(want_writes));
  if (records.size() == 2) {
    // the first write went out before the check failed: its status beat is the decided one
    const Completion& first = records.front();
    std::printf("first write of the record: status %u, %u bytes\n", first.status, first.out_bytes);
    env.check(first.status == static_cast<uint8_t>(Status::kOk),
              what + ": the first write's status " + std::to_string(first.status) +
                  ", so the flip did not land between the beats");
    env.check(records.back().aw_cycle > first.aw_cycle, what + ": the record was not written again");
  }

  if (!checked) {
    expect_no_alarm(env, what);
    uint32_t slots = slots_before | 1u << slot;
    expect_slots(env, slots, what);
    return slots;
  }
  expect_alarm(env, CEL_ALARM_PARITY, what);
  // A fault outside a job keeps the other keys. A KEYGEN whose record reads
  // FAULT after it committed its slot has the slot revoked.
  uint32_t slots = slots_before & ~(1u << slot);
  expect_slots(env, slots, what);
  return slots;
}

// One KEYGEN flipped while its completion waits and one between its record's
// beats, then the ring runs on.
void register_flip(Env& env, const std::string& flop, unsigned bit, bool checked_wait, bool checked_between) {
  Rig r(env);
  Job first = r.keygen_job(0);
  env.post(first, r.keygen_ok(first, "KEYGEN into slot 0"));
  ring_and_drain(env);
  uint32_t slots = 1;
  slots = keygen_with_flip(r, flop, bit, Moment::kWait, checked_wait, slots, 1);
  slots = keygen_with_flip(r, flop, bit, Moment::kBetween, checked_between, slots, 2);
  expect_next_jobs(r, 3, flop + " flips");
}

Register r_state("fault_jobq_state_keygen", [](Env& env) { register_flip(env, "state_q", 2, true, true); });
Register r_send("fault_jobq_send_keygen", [](Env& env) { register_flip(env, "u_send.copy_q", 0, true, true); });
Register r_flags("fault_jobq_flags_keygen", [](Env& env) { register_flip(env, "u_flags.value_q", 3, true, true); });
Register r_cpl_count("fault_jobq_cpl_count_keygen",
                     [](Env& env) { register_flip(env, "u_cpl_count.copy_q", 4, true, true); });
Register r_fetch_count("fault_jobq_fetch_count_keygen",
                       [](Env& env) { register_flip(env, "u_fetch.u_count.value_q", 5, true, true); });
Register r_ring_base("fault_jobq_ring_base_keygen",
                     [](Env& env) { register_flip(env, "u_ring_base.parity_q", 0, true, true); });
Register r_sum_wait("fault_jobq_sum_wait_keygen",
                    [](Env& env) { register_flip(env, "cpl_sum_wait_copy_q", 1, true, true); });
// the address steps hold the record address only until it is taken, and the
// record address holds it only once it is taken
Register r_sum_copy("fault_jobq_sum_copy_keygen",
                    [](Env& env) { register_flip(env, "cpl_high_copy_q", 3, true, false); });
Register r_cpl_addr("fault_jobq_cpl_addr_keygen",
                    [](Env& env) { register_flip(env, "u_cpl_addr.value_q", 5, false, true); });
// the offered job's parity holds nothing once the sequencer has the job
Register r_job_parity("fault_jobq_job_parity_keygen",
                      [](Env& env) { register_flip(env, "job_parity_q", 0, false, false); });

// The parity of the offered job flipped while the job waits for the
// sequencer: the job ends with FAULT and zero bytes and PARITY is set.
void offered_flip(Env& env) {
  Rig r(env);
  Job first = r.keygen_job(0);
  env.post(first, r.keygen_ok(first, "KEYGEN into slot 0"));
  ring_and_drain(env);
  std::string what = "KEYGEN with its offered job's parity flipped";
  Job job = r.keygen_job(1);
  unsigned index = env.post(job, expect_status(Status::kFault, what)) & CEL_RING_IDX_MASK;
  fault::Signal state(kJobq + ".state_q");
  fault::Signal run_idx(kJobq + ".u_run_idx.value_q");
  fault::Signal target(kJobq + ".job_parity_q");
  uint64_t flipped = 0;
  run_with(env, [&] {
    if (flipped || run_idx.get()[0] != index || state.get()[0] != kStateOffer) return;
    target.flip(4);
    env.dut()->eval();
    flipped = env.cycle;
    std::printf("[%" PRIu64 "] flipped bit 4 of %s while the job is offered\n", env.cycle, target.name().c_str());
  });
  env.check(flipped != 0, what + ": the job was never offered");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  uint32_t slots = env.read(CEL_REG_SLOT_VALID);
  std::printf("SLOT_VALID %s after the fault\n", hex32(slots).c_str());
  env.check(!(slots & 2u), what + ": the KEYGEN's slot is valid");
  expect_next_jobs(r, 3, what);
}
Register r_offered("fault_jobq_job_parity_offered_keygen", [](Env& env) { offered_flip(env); });

// PREFETCHED DESCRIPTOR

// A KEYGEN whose descriptor waits in the prefetch buffer behind a running
// KEYGEN gets bit `bit` of its public key buffer address flipped there. When
// the queue takes it, the descriptor fails its parity: the job ends with
// FAULT, zero bytes and its own tag, PARITY is set as a fault outside a job,
// the key of the KEYGEN ahead is kept, neither the buffer nor the one at the
// flipped address is written, and the ring runs on.
void descriptor_flip(Env& env, unsigned bit) {
  Rig r(env);
  std::string what = "KEYGEN with bit " + std::to_string(bit) + " of its prefetched public key address flipped";
  Job ahead = r.keygen_job(0);
  env.post(ahead, r.keygen_ok(ahead, "KEYGEN running while the next descriptor waits"));

  Job job = plain_job(env, CEL_OP_KEYGEN, 0, 1);
  job.pk_len = r.d.pk_bytes;
  job.pk_addr = env.place(Bytes(r.d.pk_bytes, 0xEE), false);
  uint64_t other = job.pk_addr ^ (1ull << bit);
  env.mem.write(other, Bytes(r.d.pk_bytes, 0xEE));
  unsigned index = env.post(job, expect_status(Status::kFault, what)) & CEL_RING_IDX_MASK;

  fault::Signal state(kJobq + ".state_q");
  fault::Signal cons(kJobq + ".u_cons.value_q");
  std::vector<fault::Target> found =
      fault::find(kJobq + ".u_fetch", [](const std::string& leaf, const std::string&) { return leaf == "entry_q"; });
  env.check(found.size() == 1 && found[0].words >= 2, what + ": prefetch buffer not found");
  if (found.size() != 1) return;
  std::vector<std::unique_ptr<fault::Signal>> entries;
  for (unsigned k = 0; k < found[0].words; ++k)
    entries.push_back(std::make_unique<fault::Signal>(found[0].name, static_cast<int>(k)));
  uint64_t flipped = 0;
  run_with(env, [&] {
    // the KEYGEN ahead is held, so the waiting one is not taken at the coming edge
    if (flipped || state.get()[0] == kStateIdle || cons.get()[0] != index) return;
    for (auto& entry : entries) {
      std::vector<uint32_t> v = entry->get();
      if (bits_of(v, kEntryTagLsb, 32) != job.tag || bits_of(v, kEntryPkAddrLsb, 40) != job.pk_addr) continue;
      entry->flip(kEntryPkAddrLsb + bit);
      env.dut()->eval();
      flipped = env.cycle;
      std::printf("[%" PRIu64 "] flipped bit %u of the public key address in %s\n", env.cycle, bit,
                  entry->name().c_str());
      return;
    }
  });
  env.check(flipped != 0, what + ": the descriptor never waited in the prefetch buffer");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  expect_slots(env, 1u, what);
  Bytes untouched(r.d.pk_bytes, 0xEE);
  env.check(env.mem.read(job.pk_addr, r.d.pk_bytes) == untouched, what + ": the public key buffer was written");
  env.check(env.mem.read(other, r.d.pk_bytes) == untouched, what + ": the buffer at the flipped address was written");
  expect_next_jobs(r, 2, what);
}
Register r_desc_low("fault_jobq_desc_pk_addr_keygen", [](Env& env) { descriptor_flip(env, 12); });
Register r_desc_high("fault_jobq_desc_pk_addr_high_keygen", [](Env& env) { descriptor_flip(env, 33); });

// The read address of a KEYGEN's descriptor flipped while its read request
// is offered and no job is held: the read still goes to the ring entry, the
// upset is a fault outside a job (PARITY, slot 0 kept), and the KEYGEN then
// ends OK.
void read_address_flip(Env& env, unsigned bit) {
  Rig r(env);
  Job first = r.keygen_job(0);
  env.post(first, r.keygen_ok(first, "KEYGEN into slot 0"));
  ring_and_drain(env);
  std::string what = "KEYGEN with bit " + std::to_string(bit) + " of its descriptor read address flipped";
  Job job = r.keygen_job(1);
  unsigned index = env.post(job, r.keygen_ok(job, what)) & CEL_RING_IDX_MASK;

  // the fetch positions with DESC_PREFETCH 4, from bit 0: settle (2 bits),
  // request stale, request, reads stale (3), reads in flight (3), beat (3),
  // head slot (2), fill slot (2), fill index (7), fetch index (7), offered
  fault::Signal count(kJobq + ".u_fetch.u_count.value_q");
  fault::Signal state(kJobq + ".state_q");
  fault::Signal target(kJobq + ".u_fetch.req_addr_q");
  env.check(count.width() == 32, what + ": the fetch positions are " + std::to_string(count.width()) +
                                     " bits wide, not those of DESC_PREFETCH 4");
  uint64_t flipped = 0;
  run_with(env, [&] {
    if (flipped || state.get()[0] != kStateIdle) return;
    std::vector<uint32_t> v = count.get();
    bool waiting = bits_of(v, 3, 1) && !bits_of(v, 2, 1);
    if (!waiting || ((bits_of(v, 24, 7) - 1) & CEL_RING_IDX_MASK) != index) return;
    std::string before = fault::hex(target.get());
    target.flip(bit);
    env.dut()->eval();
    flipped = env.cycle;
    std::printf("[%" PRIu64 "] flipped bit %u of %s (was %s)\n", env.cycle, bit, target.name().c_str(),
                before.c_str());
  });
  env.check(flipped != 0, what + ": the read request never waited");
  expect_alarm(env, CEL_ALARM_PARITY, what);
  expect_slots(env, 1u | 1u << 1, what);
  expect_next_jobs(r, 2, what);
}
Register r_read_addr("fault_jobq_desc_read_addr_keygen", [](Env& env) { read_address_flip(env, 20); });

}  // namespace
}  // namespace tb

#endif
