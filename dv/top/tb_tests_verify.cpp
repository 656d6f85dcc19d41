#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Field;
using cel::FieldKind;
using cel::Key;
using cel::ParamSet;
using cel::Status;

// RANDOM VERIFY TRAFFIC

struct Loaded {
  const ParamSet* ps = nullptr;
  Key key;
  unsigned slot = 0;
};

void random_bus(Env& env) {
  AxiConfig& cfg = env.mem.cfg;
  cfg.read_latency = 1 + env.rng() % 120;
  cfg.write_latency = 1 + env.rng() % 40;
  cfg.ar_ready_pct = 30 + env.rng() % 71;
  cfg.aw_ready_pct = 30 + env.rng() % 71;
  cfg.w_ready_pct = 30 + env.rng() % 71;
  cfg.r_valid_pct = 30 + env.rng() % 71;
  cfg.b_valid_pct = 30 + env.rng() % 71;
  cfg.interleave = env.rng() % 2;
  std::printf("bus: read latency %u, write latency %u, ready AR %u AW %u W %u, valid R %u B %u, interleave %d\n",
              cfg.read_latency, cfg.write_latency, cfg.ar_ready_pct, cfg.aw_ready_pct, cfg.w_ready_pct,
              cfg.r_valid_pct, cfg.b_valid_pct, cfg.interleave);
}

void top_verify_random(Env& env) {
  std::vector<std::string> names = cel::small_set_names();
  env.boot();
  ReadFence fence(env);
  unsigned next_slot = 0;
  unsigned jobs = 0, valid = 0, invalid = 0;
  Loaded sets[CEL_PARAM_SETS];
  static const unsigned ring_sizes[] = {2, 4, 8, 16, 32};

  // Each phase reloads some sets (new generation, new slot) and runs a batch under its own bus settings.
  for (unsigned phase = 0; phase < 3; ++phase) {
    std::vector<unsigned> reload;
    if (phase == 0) {
      reload = {0, 1, 2, 3};
    } else {
      unsigned first = static_cast<unsigned>(env.rng() % CEL_PARAM_SETS);
      reload = {first, static_cast<unsigned>((first + 1 + env.rng() % 3) % CEL_PARAM_SETS)};
    }
    env.mem.cfg = AxiConfig{};
    env.ring_setup(16);
    if ((env.read(CEL_REG_STATUS) & CEL_STATUS_RING_STOPPED) || (env.read(CEL_REG_IRQ_STATUS) & CEL_IRQ_RING_ERROR))
      throw Fatal("STATUS.RING_STOPPED or IRQ_STATUS.RING_ERROR set after RING_RESET with no job posted");
    unsigned mark = env.posted();
    for (size_t r = 0; r < reload.size(); ++r) {
      // phases 0 and 1 between them load all six sets
      unsigned set = reload[r];
      const std::string& name = phase == 0 ? names[set] : phase == 1 ? names[4 + r] : names[env.rng() % names.size()];
      const ParamSet& ps = cel::test_set(name);
      unsigned old_slot = sets[set].slot;
      bool had = sets[set].ps != nullptr;
      env.check(env.load_set(set, ps) == cel::LoadResult::kOk, "load of " + name + " into set " + std::to_string(set));
      sets[set].ps = &ps;
      sets[set].key = key_for(ps, env.seed * 100000 + phase * 100 + set);
      sets[set].slot = next_slot++;
      env.import_pk(set, sets[set].slot, sets[set].key.pk, Status::kOk, "IMPORT_PK " + name);
      if (had) {
        SignedMsg s = sign_for(ps, sets[set].key, env.rng(), 10);
        env.verify_job(set, old_slot, s.msg, s.sig, Status::kKeyPolicy, "VERIFY with a key of the set's old generation");
      }
    }
    fence.allow_posted(mark);
    ring_and_drain(env, 150000);
    unsigned ring = ring_sizes[env.rng() % 5];
    env.ring_setup(ring);
    random_bus(env);
    std::printf("phase %u: ring of %u, sets", phase, ring);
    for (const Loaded& l : sets) std::printf(" %s", l.ps->name.c_str());
    std::printf("\n");

    unsigned in_phase = 8;
    while (in_phase) {
      unsigned batch = std::min<unsigned>(in_phase, 1 + env.rng() % ring);
      unsigned mark = env.posted();
      for (unsigned b = 0; b < batch; ++b, --in_phase) {
        unsigned set = static_cast<unsigned>(env.rng() % CEL_PARAM_SETS);
        const Loaded& l = sets[set];
        unsigned roll = env.rng() % 10;
        size_t len = roll == 0 ? 0 : env.rng() % 3001;
        SignedMsg s = sign_for(*l.ps, l.key, env.rng(), len);
        std::string what = l.ps->name + " msg " + std::to_string(len);
        unsigned kind = env.rng() % 20;
        if (kind < 9) {
          what += ", valid";
        } else if (kind < 17 || s.msg.empty()) {
          size_t at = env.rng() % s.sig.size();
          uint8_t mask = static_cast<uint8_t>(1 + env.rng() % 255);
          s.sig[at] ^= mask;
          what += ", signature byte " + std::to_string(at) + " ^ " + std::to_string(mask);
        } else {
          size_t at = env.rng() % s.msg.size();
          s.msg[at] ^= static_cast<uint8_t>(1 + env.rng() % 255);
          what += ", message byte " + std::to_string(at) + " changed";
        }
        Status want = cel::verify(*l.ps, l.key.pk, s.msg, s.sig);
        (want == Status::kOk ? valid : invalid)++;
        ++jobs;
        env.verify_job(set, l.slot, s.msg, s.sig, want, what);
      }
      fence.allow_posted(mark);
      ring_and_drain(env, 150000);
    }
  }

  unsigned data_writes = 0;
  for (const WriteBurst& wb : env.mem.write_log) data_writes += wb.id == 1;
  env.check(data_writes == 0, "VERIFY and IMPORT_PK wrote " + std::to_string(data_writes) + " data bursts");
  std::printf("random VERIFY: %u jobs, %u valid, %u invalid\n", jobs, valid, invalid);
  env.check(valid > 0 && invalid > 0, "both outcomes drawn");
}

Register r_random("top_verify_random", top_verify_random);

// MALFORMED SIGNATURES

struct Malformed {
  std::string name;
  Bytes sig;
  uint32_t sig_len;  // as posted, may differ from the buffer
};

std::vector<const Field*> fields_of(const std::vector<Field>& all, FieldKind kind) {
  std::vector<const Field*> out;
  for (const Field& f : all)
    if (f.kind == kind) out.push_back(&f);
  return out;
}

std::vector<Malformed> malformed_cases(Env& env, const ParamSet& ps, const Bytes& sig) {
  Derived d = cel::derive(ps);
  std::vector<Field> all = cel::layout(ps, sig);
  std::vector<const Field*> ys = fields_of(all, FieldKind::kY), vs = fields_of(all, FieldKind::kV);
  std::vector<const Field*> seeds = fields_of(all, FieldKind::kSeedNode), merkles = fields_of(all, FieldKind::kMerkleNode);
  std::vector<const Field*> tails = fields_of(all, FieldKind::kTail);
  std::vector<Malformed> out;
  auto add = [&](const std::string& name, const Bytes& s) { out.push_back({name, s, static_cast<uint32_t>(s.size())}); };
  env.check(ys.size() >= 2 && seeds.size() >= 2, ps.name + ": the signature has at least two responses and two node pairs");
  if (ys.size() < 2 || seeds.size() < 2) return out;

  // out-of-range entries in the first and last response
  const Field* first_y = ys.front();
  const Field* last_y = ys.back();
  const Field* first_v = vs.front();
  const Field* last_v = vs.back();
  Bytes s = sig;
  cel::set_element(s, first_v->offset, 0, d.wz, ps.z);
  add("v[0] of the first response equal to z", s);
  s = sig;
  cel::set_element(s, last_v->offset, d.nv - 1, d.wz, ps.z);
  add("last v entry of the last response equal to z", s);
  s = sig;
  cel::set_element(s, first_y->offset, ps.n - 1, d.wp, ps.p);
  add("last y entry of the first response equal to p", s);
  s = sig;
  cel::set_element(s, last_y->offset, 0, d.wp, ps.p);
  add("y[0] of the last response equal to p", s);

  // padding bits of y and v: the highest one of y, the lowest one of v
  unsigned y_pad = 8 * d.y_bytes - ps.n * d.wp, v_pad = 8 * d.v_bytes - d.nv * d.wz;
  env.check(y_pad > 0 && v_pad > 0, ps.name + ": y and v both carry padding bits");
  if (y_pad) {
    s = sig;
    cel::flip_bit(s, last_y->offset + d.y_bytes - 1, 7);
    add("highest y padding bit set", s);
  }
  if (v_pad) {
    s = sig;
    cel::flip_bit(s, first_v->offset + (d.nv * d.wz) / 8, (d.nv * d.wz) % 8);
    add("lowest v padding bit set", s);
  }

  // tail padding, present when the cover has fewer nodes than nodes_max
  if (!tails.empty()) {
    s = sig;
    s[tails.front()->offset] = 0x01;
    add("first tail byte nonzero", s);
    s = sig;
    s.back() = 0x80;
    add("last tail byte nonzero", s);
  } else {
    std::printf("%s: no tail padding in this signature (%zu node pairs, nodes_max %u)\n", ps.name.c_str(),
                seeds.size(), d.nodes_max);
  }

  // node pairs
  s = sig;
  cel::flip_bit(s, seeds.front()->offset + env.rng() % d.lb, env.rng() % 8);
  add("bit flipped in the first seed node", s);
  s = sig;
  cel::flip_bit(s, merkles.back()->offset + env.rng() % (2 * d.lb), env.rng() % 8);
  add("bit flipped in the last Merkle node", s);
  s = sig;
  for (unsigned j = 0; j < 3 * d.lb; ++j) std::swap(s[seeds[0]->offset + j], s[seeds[1]->offset + j]);
  add("first two node pairs swapped", s);

  // length
  s = sig;
  s.pop_back();
  add("truncated by one byte", s);
  s = Bytes(sig.begin(), sig.end() - 3 * d.lb);
  add("truncated by one node pair", s);
  s = Bytes(sig.begin(), sig.begin() + 6 * d.lb);
  add("header only", s);
  s = sig;
  s.push_back(0);
  add("one zero byte appended", s);
  s = sig;
  s.insert(s.end(), 3 * d.lb, 0);
  add("one zero node pair appended", s);
  out.push_back({"sig_len 0xFFFFFFFF over a valid signature", sig, 0xFFFFFFFFu});
  return out;
}

void malformed_on(Env& env, const ParamSet& ps, unsigned set, unsigned slot) {
  Derived d = cel::derive(ps);
  env.check(cel::check_load(ps) == cel::LoadResult::kOk, "model accepts descriptor " + ps.name);
  env.check(env.load_set(set, ps) == cel::LoadResult::kOk, "load of " + ps.name);
  Key key = key_for(ps, env.seed * 1000 + set);
  env.import_pk(set, slot, key.pk, Status::kOk, "IMPORT_PK " + ps.name);
  ring_and_drain(env);

  SignedMsg base = sign_for(ps, key, env.seed * 1000 + 50 + set, 1 + env.rng() % 200);
  env.check(cel::verify(ps, key.pk, base.msg, base.sig) == Status::kOk, "model accepts the base signature");
  std::vector<Malformed> cases = malformed_cases(env, ps, base.sig);
  std::printf("%s: %zu malformed cases, sig_bytes %u\n", ps.name.c_str(), cases.size(), d.sig_bytes);
  for (const Malformed& mal : cases) {
    Status want = mal.sig_len == mal.sig.size() ? cel::verify(ps, key.pk, base.msg, mal.sig) : Status::kInvalid;
    env.check(want == Status::kInvalid, ps.name + ": model rejects " + mal.name);
    size_t ar_from = env.mem.ar_log.size();
    Job job = plain_job(env, CEL_OP_VERIFY, set, slot);
    job.msg_addr = env.place(base.msg);
    job.msg_len = static_cast<uint32_t>(base.msg.size());
    job.sig_addr = env.place(mal.sig);
    job.sig_len = mal.sig_len;
    Expect e = expect_status(want, ps.name + ": " + mal.name);
    bool full_length = mal.sig_len == d.sig_bytes;
    uint64_t msg_addr = job.msg_addr, sig_addr = job.sig_addr;
    size_t msg_len = base.msg.size();
    std::string name = e.what;
    e.check = [&env, ar_from, full_length, msg_addr, msg_len, sig_addr, d, name] {
      uint64_t gap = 0;
      if (full_length) {
        env.check(fully_read(env, ar_from, sig_addr, d.sig_bytes, &gap),
                  name + ": signature not read to its end, first byte never read at " + hex_addr(gap));
        env.check(fully_read(env, ar_from, msg_addr, msg_len, &gap),
                  name + ": message not read to its end, first byte never read at " + hex_addr(gap));
      } else {
        env.check(!any_read(env, ar_from, sig_addr, d.sig_bytes + 64) && !any_read(env, ar_from, msg_addr, msg_len),
                  name + ": a VERIFY with sig_len other than sig_bytes read its buffers");
      }
    };
    env.post(job, e);
    // a wrong length reads nothing, so the length cases share one valid VERIFY at the end
    if (full_length) {
      SignedMsg good = sign_for(ps, key, env.rng(), env.rng() % 100);
      env.verify_job(set, slot, good.msg, good.sig, Status::kOk, ps.name + ": valid VERIFY after " + mal.name);
      ring_and_drain(env, 200000);
    }
  }
  SignedMsg good = sign_for(ps, key, env.rng(), env.rng() % 100);
  env.verify_job(set, slot, good.msg, good.sig, Status::kOk, ps.name + ": valid VERIFY after the length cases");
  ring_and_drain(env, 200000);
}

void top_malformed(Env& env) {
  using cel::TreeShape;
  using cel::Variant;
  // n = 17 leaves padding bits in both y and v; the spec's small sets have none in y
  ParamSet trunc = cel::make_set("pad-r-t128", Variant::kRsdp, TreeShape::kTruncated, 128, 127, 7, 2, 17, 8, 0, 16, 10);
  ParamSet fast = cel::make_set("pad-g-f128", Variant::kRsdpG, TreeShape::kFast, 128, 509, 127, 16, 17, 8, 7, 16, 10);
  env.boot();
  env.ring_setup(8);
  malformed_on(env, trunc, 0, 0);
  malformed_on(env, fast, 1, 1);
}

Register r_malformed("top_malformed", top_malformed);

// SQUEEZE BUDGETS

// The smallest budget of one object for which the model's VERIFY does not fault.
unsigned least_budget(const ParamSet& base, unsigned cel::Budgets::*field, const Bytes& pk, const SignedMsg& s) {
  unsigned lo = 1, hi = base.budget.*field;
  auto faults = [&](unsigned b) {
    ParamSet ps = base;
    ps.budget.*field = b;
    return cel::verify(ps, pk, s.msg, s.sig) == Status::kFault;
  };
  while (lo < hi) {
    unsigned mid = (lo + hi) / 2;
    if (faults(mid))
      lo = mid + 1;
    else
      hi = mid;
  }
  return lo;
}

void top_budget(Env& env) {
  struct Object {
    const char* set;
    const char* name;
    unsigned cel::Budgets::*field;
  };
  const Object objects[] = {
      {"tiny-r-t128", "V", &cel::Budgets::v},           {"tiny-r-t128", "C1", &cel::Budgets::c1},
      {"tiny-r-t128", "C2", &cel::Budgets::c2},         {"tiny-r-t128", "EROUND", &cel::Budgets::eround},
      {"tiny-r-t128", "UROUND", &cel::Budgets::uround}, {"tiny-g-f128", "W", &cel::Budgets::w},
      {"tiny-g-f128", "V", &cel::Budgets::v},
  };
  env.boot();
  env.ring_setup(16);
  env.write(CEL_REG_IRQ_ENABLE, CEL_IRQ_ALARM);
  unsigned slot = 0;
  for (const Object& object : objects) {
    const ParamSet& base = cel::test_set(object.set);
    Key key = key_for(base, env.seed * 10 + slot);
    SignedMsg s = sign_for(base, key, env.seed * 1000 + slot, 1 + env.rng() % 64);
    unsigned least = least_budget(base, object.field, key.pk, s);
    env.check(least > 1, std::string(object.set) + " " + object.name + ": the model needs more than one byte");
    std::printf("%s budget %s: %u bytes, the model faults below %u\n", object.set, object.name, base.budget.*object.field,
                least);
    for (unsigned budget : {least, least - 1}) {
      ParamSet ps = base;
      ps.budget.*object.field = budget;
      ps.name = std::string(object.set) + " " + object.name + " budget " + std::to_string(budget);
      Status want = cel::verify(ps, key.pk, s.msg, s.sig);
      env.check((budget == least) == (want != Status::kFault), ps.name + ": model outcome at the boundary");
      env.check(env.load_set(1, ps) == cel::LoadResult::kOk, "load of " + ps.name);
      env.import_pk(1, slot, key.pk, Status::kOk, "IMPORT_PK " + ps.name);
      env.verify_job(1, slot, s.msg, s.sig, want, "VERIFY under " + ps.name);
      ring_and_drain(env, 200000);
      uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
      if (want == Status::kFault) {
        env.check(cause == CEL_ALARM_BUDGET, ps.name + ": ALARM_CAUSE " + hex32(cause) + " after a budget fault");
        env.check(env.dut()->alarm_o && env.dut()->irq_o, ps.name + ": alarm_o and irq_o after a budget fault");
        env.check(env.read(CEL_REG_SLOT_VALID) & (1u << slot), ps.name + ": a VERIFY's fault left its slot erased");
        env.write(CEL_REG_ALARM_CAUSE, cause);
        env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
      } else {
        env.check(cause == 0, ps.name + ": ALARM_CAUSE " + hex32(cause) + " without a fault");
      }
      ++slot;
    }
  }
  // the ring runs on after the faults
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  Key key = key_for(ps, 99);
  SignedMsg s = sign_for(ps, key, 9900, 77);
  env.check(env.load_set(1, ps) == cel::LoadResult::kOk, "load with the test budgets");
  env.import_pk(1, 15, key.pk, Status::kOk, "IMPORT_PK with the test budgets");
  env.verify_job(1, 15, s.msg, s.sig, Status::kOk, "VERIFY after the budget faults");
  ring_and_drain(env);
}

Register r_budget("top_budget", top_budget);

}  // namespace
}  // namespace tb
