#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "tb_util.h"

namespace tb {
namespace {

using cel::Derived;
using cel::Key;
using cel::ParamSet;
using cel::SignTrace;
using cel::Status;

// FIRMWARE HELPERS

void boot_sets(Env& env, const std::vector<const ParamSet*>& sets, unsigned ring_size = 16) {
  env.boot();
  for (unsigned j = 0; j < sets.size(); ++j)
    env.check(env.load_set(j, *sets[j]) == cel::LoadResult::kOk, "load of " + sets[j]->name + " into set " + std::to_string(j));
  env.ring_setup(ring_size);
}

void load_test_seeds(Env& env, const Bytes& seed, const Bytes& salt) {
  for (unsigned j = 0; j < CEL_TEST_WORDS; ++j) {
    uint32_t word_seed = 0, word_salt = 0;
    for (unsigned b = 0; b < 4; ++b) {
      word_seed |= static_cast<uint32_t>(seed[4 * j + b]) << (8 * b);
      word_salt |= static_cast<uint32_t>(salt[4 * j + b]) << (8 * b);
    }
    env.check(!env.write(CEL_REG_TEST_SEED(j), word_seed), "TEST_SEED write in TEST");
    env.check(!env.write(CEL_REG_TEST_SALT(j), word_salt), "TEST_SALT write in TEST");
  }
}

void use_test_seeds(Env& env, bool on) {
  uint32_t ctrl = env.read(CEL_REG_CTRL);
  env.write(CEL_REG_CTRL, on ? ctrl | CEL_CTRL_TEST_SEEDS : ctrl & ~CEL_CTRL_TEST_SEEDS);
}

Bytes head(const Bytes& b, size_t len) { return Bytes(b.begin(), b.begin() + len); }

// KEYGEN from the test seed, checked against the model
unsigned keygen_job(Env& env, unsigned set, unsigned slot, const ParamSet& ps, const Key& key, const std::string& what) {
  Derived d = cel::derive(ps);
  Job job = plain_job(env, CEL_OP_KEYGEN, set, slot);
  job.pk_addr = env.alloc(d.pk_bytes);
  job.pk_len = d.pk_bytes;
  Expect e = expect_status(Status::kOk, what, d.pk_bytes);
  uint64_t addr = job.pk_addr;
  Bytes pk = key.pk;
  e.check = [&env, addr, pk, what] { env.check(env.mem.read(addr, pk.size()) == pk, what + ": public key differs from the model"); };
  return env.post(job, e);
}

// SECRET SCAN SELF-TEST

// a run of e may start before the plant when the byte ahead of it matches too
bool has_hit(const std::vector<SecretHit>& hits, const std::string& prefix, uint64_t addr, unsigned slack = 0) {
  for (const SecretHit& h : hits)
    if (h.label.rfind(prefix, 0) == 0 && h.addr <= addr && h.addr + slack >= addr) return true;
  return false;
}

void print_hits(const std::vector<SecretHit>& hits) {
  for (const SecretHit& h : hits) std::printf("scan flagged %s at %s\n", h.label.c_str(), hex_addr(h.addr).c_str());
}

// Secrets planted into the engine's own write data through the memory model
// must be flagged, and near misses must not.
void top_secret_scan(Env& env) {
  const ParamSet& ps = cel::test_set("small-r-t256");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps});
  Bytes seed = cel::test_input("secret_scan.seed"), salt = cel::test_input("secret_scan.salt");
  load_test_seeds(env, seed, salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, head(seed, 2 * d.lb));
  std::vector<Bytes> errors = cel::packed_errors(ps, key);
  env.check(errors.size() == 2 && errors[0].size() >= 10, "packed error vectors of an RSDP key");

  // one KEYGEN per plant, each into a fresh slot
  unsigned slot = 0;
  auto run = [&](const std::vector<std::pair<unsigned, Bytes>>& plants, const std::string& what) {
    Derived dd = cel::derive(ps);
    Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot++);
    job.pk_addr = env.alloc(dd.pk_bytes);
    job.pk_len = dd.pk_bytes;
    Bytes want = key.pk;
    for (const auto& [offset, bytes] : plants) {
      env.mem.plant(job.pk_addr + offset, bytes);
      std::copy(bytes.begin(), bytes.end(), want.begin() + offset);
    }
    Expect e = expect_status(Status::kOk, what, dd.pk_bytes);
    uint64_t addr = job.pk_addr;
    e.check = [&env, addr, want, what] {
      env.check(env.mem.read(addr, want.size()) == want, what + ": public key with the planted bytes");
    };
    env.post(job, e);
    ring_and_drain(env);
    env.check(env.mem.plants_pending() == 0, what + ": every planted byte went out on the write channel");
    return addr;
  };

  // nothing planted: nothing flagged
  run({}, "KEYGEN without a plant");
  std::vector<SecretHit> hits = env.secret_hits();
  print_hits(hits);
  env.check(hits.empty(), "the scan flags nothing in a clean public key");

  // a whole seed
  uint64_t addr = run({{5, key.seed_e}}, "KEYGEN carrying seed_e");
  hits = env.secret_hits();
  print_hits(hits);
  env.check(hits.size() == 1 && has_hit(hits, "seed_e", addr + 5), "the scan flags seed_e, and only it");

  addr = run({{2, key.seed_sk}}, "KEYGEN carrying seed_sk");
  hits = env.secret_hits();
  print_hits(hits);
  env.check(hits.size() == 1 && has_hit(hits, "seed_sk", addr + 2), "the scan flags seed_sk, and only it");

  // eight bytes of packed e-bar, then of packed e
  Bytes run8(errors[0].begin() + 2, errors[0].begin() + 10);
  addr = run({{40, run8}}, "KEYGEN carrying 8 bytes of packed e-bar");
  hits = env.secret_hits();
  print_hits(hits);
  env.check(hits.size() == 1 && has_hit(hits, "packed e", addr + 40, 7), "the scan flags an 8-byte run of packed e-bar at " + hex_addr(addr + 40));
  Bytes run8e(errors[1].end() - 8, errors[1].end());
  addr = run({{70, run8e}}, "KEYGEN carrying the last 8 bytes of packed e");
  hits = env.secret_hits();
  print_hits(hits);
  env.check(hits.size() == 1 && has_hit(hits, "packed e", addr + 70, 7), "the scan flags the last 8 bytes of packed e");

  // near misses: a seed short of one byte, seven bytes of e
  run({{0, head(key.seed_sk, key.seed_sk.size() - 1)}, {66, Bytes(errors[0].begin() + 1, errors[0].begin() + 8)}},
      "KEYGEN carrying near misses");
  hits = env.secret_hits();
  print_hits(hits);
  env.check(hits.empty(), "the scan flags neither 63 bytes of seed_sk nor 7 bytes of packed e");

  // seed-tree nodes of a signature the test makes only after the write: the
  // scan goes over the log again, and a node the path reveals is public
  Job job = plain_job(env, CEL_OP_KEYGEN, 0, slot++);
  job.pk_addr = env.alloc(d.pk_bytes);
  job.pk_len = d.pk_bytes;
  Bytes msg = cel::test_bytes(33, 40);
  // a root seed of its own, as test seeds make the root the first half of seed_sk
  Bytes root = cel::test_bytes(34, d.lb);
  env.listen_for_secrets(false);
  SignTrace probe = cel::sign_trace(ps, key, root, head(salt, 2 * d.lb), msg);
  env.listen_for_secrets(true);
  size_t hidden = 0, shown = 0;
  while (hidden < probe.seed_node.size() && probe.revealed[hidden]) ++hidden;
  while (shown < probe.seed_node.size() && !probe.revealed[shown]) ++shown;
  env.check(hidden < probe.seed_node.size() && shown < probe.seed_node.size(), "the signature has hidden and revealed nodes");
  env.mem.plant(job.pk_addr + 1, probe.seed_node[hidden]);
  env.mem.plant(job.pk_addr + 1 + d.lb + 3, probe.seed_node[shown]);
  Expect e = expect_status(Status::kOk, "KEYGEN carrying a hidden and a revealed seed-tree node", d.pk_bytes);
  env.post(job, e);
  ring_and_drain(env);
  hits = env.secret_hits();
  env.check(hits.empty(), "nodes of a signature the test has not made yet are not known");
  cel::sign_trace(ps, key, root, head(salt, 2 * d.lb), msg);
  hits = env.secret_hits();
  print_hits(hits);
  env.check(hits.size() == 1 && has_hit(hits, "seed-tree node " + std::to_string(hidden) + " ", job.pk_addr + 1),
            "the scan flags the hidden node " + std::to_string(hidden) + " found after the write, not the revealed node " +
                std::to_string(shown));
  std::printf("scan self-test: %zu secrets known\n", env.secrets.secrets());
}
Register r_secret_scan("top_secret_scan", top_secret_scan);


// SIGN JOBS

struct TestSeeds {
  Bytes seed = cel::test_input("sign_tests.seed");
  Bytes salt = cel::test_input("sign_tests.salt");
  Bytes root(const ParamSet& ps) const { return head(seed, cel::derive(ps).lb); }
  Bytes salt_of(const ParamSet& ps) const { return head(salt, 2 * cel::derive(ps).lb); }
  Bytes seed_sk(const ParamSet& ps) const { return head(seed, 2 * cel::derive(ps).lb); }
};

struct SignBuffer {
  uint64_t addr = 0;
  size_t len = 0;
  Bytes before;
};

// an unaligned buffer longer than the signature, with its contents kept
SignBuffer sig_buffer(Env& env, uint32_t sig_bytes) {
  SignBuffer buf;
  buf.len = sig_bytes + 9 + env.rng() % 24;
  buf.addr = env.alloc(buf.len);
  buf.before = env.mem.read(buf.addr, buf.len);
  return buf;
}

// After a failed SIGN every byte of the buffer is either untouched or zero.
void check_no_signature(Env& env, const SignBuffer& buf, const std::string& what) {
  Bytes now = env.mem.read(buf.addr, buf.len);
  size_t left = 0, first = buf.len;
  for (size_t j = 0; j < buf.len; ++j)
    if (now[j] != buf.before[j] && now[j] != 0) {
      ++left;
      first = std::min(first, j);
    }
  env.check(left == 0, what + ": " + std::to_string(left) + " signature bytes left in memory, the first at offset " +
                           std::to_string(first));
}

struct SignJob {
  unsigned index = 0;
  SignBuffer buf;
  Bytes msg;
  Bytes got;  // the engine's signature once the job ends with OK
};

// A SIGN checked against the model: the signature byte for byte, sig_bytes
// output bytes, and the buffer past sig_bytes untouched. The expected
// signature is computed when the job ends, since TRNG seeds are known only then.
SignJob& post_sign(Env& env, std::deque<SignJob>& jobs, const ParamSet& ps, unsigned set, unsigned slot, uint8_t flags,
                   const Bytes& msg, std::function<Bytes()> expected, const std::string& what,
                   Status status = Status::kOk) {
  Derived d = cel::derive(ps);
  jobs.emplace_back();
  SignJob& sj = jobs.back();
  sj.msg = msg;
  sj.buf = sig_buffer(env, d.sig_bytes);
  Job job = plain_job(env, CEL_OP_SIGN, set, slot);
  job.flags = flags;
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = sj.buf.addr;
  job.sig_len = static_cast<uint32_t>(sj.buf.len);
  Expect e = expect_status(status, what, status == Status::kOk ? d.sig_bytes : 0);
  SignJob* target = &sj;
  uint32_t sig_bytes = d.sig_bytes;
  e.check = [&env, target, expected, what, status, sig_bytes] {
    const SignBuffer& buf = target->buf;
    if (status != Status::kOk) {
      check_no_signature(env, buf, what);
      return;
    }
    Bytes want = expected();
    Bytes now = env.mem.read(buf.addr, buf.len);
    Bytes got(now.begin(), now.begin() + sig_bytes);
    env.check(want.size() == sig_bytes, what + ": model signature length");
    if (got != want) {
      size_t j = 0;
      while (j < want.size() && got[j] == want[j]) ++j;
      env.error(what + ": signature differs from the model from byte " + std::to_string(j) + " of " +
                std::to_string(sig_bytes));
    }
    env.check(std::equal(now.begin() + sig_bytes, now.end(), buf.before.begin() + sig_bytes),
              what + ": bytes past sig_bytes changed");
    target->got = got;
  };
  sj.index = env.post(job, e);
  return sj;
}

// cycles from the doorbell to the completion's AW handshake, with the ring otherwise idle
uint64_t run_alone(Env& env, uint64_t timeout = 1500000) {
  uint64_t start = env.cycle;
  size_t before = env.completions.size();
  env.doorbell();
  env.drain(timeout);
  if (env.completions.size() == before) return 0;
  return env.completions.back().aw_cycle - start;
}

// SEED BYTES FROM THE TRNG

// SIGN takes LB seed bytes then 2 LB salt bytes, KEYGEN 2 LB bytes, in arrival order
struct EntropyCursor {
  size_t bytes = 0;
  Bytes take(Env& env, size_t len) {
    Bytes out = env.trng.bytes_from(env.trng.first_since_reset + bytes / 4, len);
    bytes += len;
    return out;
  }
};

// SIGN ON ONE SET

struct SignFigures {
  uint64_t sign = 0, sign_vas = 0, verify = 0;
};

// The large sets run only the SIGN with verify after sign here; their SIGN
// without it is the one the SHAKE-busy tests measure.
SignFigures sign_set(Env& env, const ParamSet& ps, bool small) {
  Derived d = cel::derive(ps);
  if (!small) {
    env.cycle_limit = 4000000;
    env.wall_limit = std::max(env.wall_limit, 1500.0);
  }
  boot_sets(env, {&ps});
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  keygen_job(env, 0, 0, ps, key, "KEYGEN from test seeds");
  ring_and_drain(env);

  std::deque<SignJob> jobs;
  SignFigures fig;
  Bytes msg = cel::test_bytes(env.seed * 100 + 1, 1 + env.rng() % 200);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
  env.check(cel::verify(ps, key.pk, msg, sig) == Status::kOk, ps.name + ": the model accepts its own signature");
  if (small) {
    post_sign(env, jobs, ps, 0, 0, 0, msg, [sig] { return sig; }, "SIGN from test seeds");
    fig.sign = run_alone(env, 4000000);
  }
  post_sign(env, jobs, ps, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, msg, [sig] { return sig; },
            "SIGN from test seeds with verify after sign");
  fig.sign_vas = run_alone(env, 4000000);

  if (small) {
    use_test_seeds(env, false);
    EntropyCursor cursor;
    for (uint8_t flags : {uint8_t(0), uint8_t(CEL_FLAG_VERIFY_AFTER_SIGN)}) {
      Bytes other = cel::test_bytes(env.seed * 100 + 2 + flags, 1 + env.rng() % 300);
      size_t at = cursor.bytes;
      cursor.bytes += 3 * d.lb;
      post_sign(env, jobs, ps, 0, 0, flags, other,
                [&env, ps, key, other, at, d] {
                  EntropyCursor c{at};
                  Bytes root = c.take(env, d.lb), salt = c.take(env, 2 * d.lb);
                  return cel::sign(ps, key, root, salt, other);
                },
                flags ? "SIGN from the TRNG with verify after sign" : "SIGN from the TRNG");
      ring_and_drain(env);
    }
  }

  // every signature the engine made passes VERIFY on the engine and in the model
  bool first = true;
  std::vector<Bytes> verified;
  for (const SignJob& sj : jobs) {
    if (sj.got.empty() || std::count(verified.begin(), verified.end(), sj.got)) continue;
    verified.push_back(sj.got);
    env.check(cel::verify(ps, key.pk, sj.msg, sj.got) == Status::kOk, ps.name + ": the model accepts the engine's signature");
    env.verify_job(0, 0, sj.msg, sj.got, Status::kOk, "VERIFY of the engine's signature");
    if (first) fig.verify = run_alone(env, 4000000);
    first = false;
  }
  ring_and_drain(env, 4000000);
  env.check(!first, ps.name + ": no SIGN produced a signature to verify");
  std::string plain = small ? "SIGN " + std::to_string(fig.sign) + " cycles, " : "";
  std::printf("figure %s: %sSIGN with verify after sign %" PRIu64 " cycles, VERIFY %" PRIu64
              " cycles (doorbell to completion write)\n",
              ps.name.c_str(), plain.c_str(), fig.sign_vas, fig.verify);
  return fig;
}

// Bus events of one SIGN, as cycles
struct SignEvents {
  uint64_t doorbell = 0, first_busy = 0, msg_ar_first = 0, msg_ar_last = 0, sig_aw_first = 0;
};

// Follows AR and AW handshakes against one job's message and signature buffers.
void watch_sign(Env& env, SignEvents& ev, uint64_t msg_addr, size_t msg_len, uint64_t sig_addr, size_t sig_len) {
  env.mem.on_ar = [&env, &ev, msg_addr, msg_len](const ReadBurst& rb) {
    if (rb.id == 1 && rb.addr < msg_addr + msg_len && rb.addr + 8ull * (rb.len + 1) > msg_addr) {
      if (!ev.msg_ar_first) ev.msg_ar_first = env.cycle;
      ev.msg_ar_last = env.cycle;
    }
  };
  env.mem.on_aw = [&env, &ev, sig_addr, sig_len](const WriteBurst& wb) {
    if (wb.id == 1 && wb.addr < sig_addr + sig_len && wb.addr + 8ull * (wb.len + 1) > sig_addr && !ev.sig_aw_first)
      ev.sig_aw_first = env.cycle;
  };
}

// SHAKE BUSY IN THE ROUND LOOPS

// Cycles of one loop, and those in which the SHAKE works or permutes
struct LoopCount {
  uint64_t start = 0, cycles = 0, busy = 0, perm = 0, tail = 0;
  std::vector<uint8_t> profile;  // bit 0 busy, bit 1 permutation, per cycle
};

double share_of(uint64_t part, uint64_t whole) { return whole ? static_cast<double>(part) / static_cast<double>(whole) : 0.0; }

// A SIGN without verify after sign runs four loops over the rounds: the
// first and second round loops, then the body and path loops that write the
// signature. A round loop is measured from its loop start until the SHAKE
// reports done on the first SHAKE command that the sequencer issues after the
// loop, which is the last SHAKE work of round t - 1 (its cmt_0 hash after the
// first loop, the absorb of y[t - 1] after the second). The body and path
// loops are measured while the sequencer's loop state is not LOOP_OFF. The
// SHAKE busy probe counts permutations, absorbs, fast-forwards, squeezes and
// context moves, and the permutation probe counts permutations alone. The
// target applies to SHAKE busy in the two round loops; the rest is printed for
// the record.
const char* const kSignLoops[] = {"first loop", "second loop", "body loop", "path loop"};
constexpr size_t kRoundLoops = 2;
void shake_busy(Env& env, const ParamSet& ps) {
  env.cycle_limit = 4000000;
  env.wall_limit = std::max(env.wall_limit, 1500.0);
  boot_sets(env, {&ps});
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  keygen_job(env, 0, 0, ps, key, "KEYGEN");
  ring_and_drain(env);
  Bytes msg = cel::test_bytes(990, 100);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
  std::deque<SignJob> jobs;
  post_sign(env, jobs, ps, 0, 0, 0, msg, [sig] { return sig; }, "SIGN under the loop probes");

  // window phases: outside, in the loop state, or after a round loop until
  // the SHAKE command of its last round is done
  enum class Phase { Off, Loop, Tail };
  std::vector<LoopCount> loops;
  Phase phase = Phase::Off;
  uint64_t shake_issued = 0, shake_done = 0, ticket = 0, tails_open = 0;
  env.hooks.push_back([&] {
    bool on = env.dut()->seq_loop_o;
    bool issue = env.dut()->seq_shake_issue_o;
    shake_issued += issue;
    shake_done += env.dut()->seq_shake_done_o;

    if (on && phase != Phase::Loop) {
      tails_open += phase == Phase::Tail;
      loops.emplace_back();
      loops.back().start = env.cycle;
      phase = Phase::Loop;
    } else if (!on && phase == Phase::Loop) {
      phase = loops.size() <= kRoundLoops ? Phase::Tail : Phase::Off;
      ticket = 0;
    }
    if (phase == Phase::Tail && ticket == 0 && issue) ticket = shake_issued;

    if (phase != Phase::Off) {
      LoopCount& l = loops.back();
      bool busy = env.dut()->shake_busy_o, perm = env.dut()->shake_perm_o;
      ++l.cycles;
      l.tail += phase == Phase::Tail;
      l.busy += busy;
      l.perm += perm;
      l.profile.push_back(static_cast<uint8_t>(busy | perm << 1));
    }
    if (phase == Phase::Tail && ticket != 0 && shake_done >= ticket) phase = Phase::Off;
  });
  uint64_t doorbell = env.cycle;
  env.doorbell();
  env.drain(3000000);
  env.hooks.pop_back();
  uint64_t total = env.completions.back().aw_cycle - doorbell;

  constexpr size_t kLoops = sizeof(kSignLoops) / sizeof(kSignLoops[0]);
  env.check(loops.size() == kLoops, ps.name + ": the SIGN ran " + std::to_string(loops.size()) + " loops, not " +
                                        std::to_string(kLoops));
  env.check(tails_open == 0 && phase != Phase::Tail,
            ps.name + ": a round loop's last SHAKE command was not done before the next loop or the completion");
  auto name = [](size_t i) { return i < kLoops ? std::string(kSignLoops[i]) : "loop " + std::to_string(i + 1); };
  for (size_t i = 0; i < loops.size(); ++i) {
    const LoopCount& l = loops[i];
    for (unsigned tenth = 0; tenth < 10; ++tenth) {
      size_t from = l.profile.size() * tenth / 10, to = l.profile.size() * (tenth + 1) / 10;
      uint64_t busy = 0, perm = 0;
      for (size_t c = from; c < to; ++c) {
        busy += l.profile[c] & 1;
        perm += l.profile[c] >> 1 & 1;
      }
      std::printf("%s %s, tenth %u: SHAKE busy %.1f%%, permutation %.1f%% over %zu cycles\n", ps.name.c_str(),
                  name(i).c_str(), tenth, 100 * share_of(busy, to - from), 100 * share_of(perm, to - from), to - from);
    }
  }
  for (size_t i = 0; i < loops.size(); ++i) {
    const LoopCount& l = loops[i];
    std::printf("figure %s: SIGN %" PRIu64 " cycles; %s from cycle %" PRIu64 " of the SIGN over %" PRIu64
                " cycles (%" PRIu64 " after the loop state): SHAKE busy %.1f%%%s, permutation %.1f%%\n",
                ps.name.c_str(), total, name(i).c_str(), l.start - doorbell, l.cycles, l.tail,
                100 * share_of(l.busy, l.cycles),
                i < kRoundLoops ? " (target 85%)" : "", 100 * share_of(l.perm, l.cycles));
    if (i < kRoundLoops)
      env.check(share_of(l.busy, l.cycles) >= 0.85, ps.name + ": SHAKE busy " + std::to_string(100 * share_of(l.busy, l.cycles)) +
                                                         "% in the " + name(i) + ", target 85%");
  }
}

Register r_r4("top_r4_shake_busy_large_r", [](Env& env) { shake_busy(env, cel::test_set("large-r")); });
Register r_r5("top_r5_shake_busy_large_g", [](Env& env) { shake_busy(env, cel::test_set("large-g")); });

Register r_s1("top_sign_tiny_r_t128", [](Env& env) { sign_set(env, cel::test_set("tiny-r-t128"), true); });
Register r_s2("top_sign_tiny_g_f128", [](Env& env) { sign_set(env, cel::test_set("tiny-g-f128"), true); });
Register r_s3("top_sign_small_r_f192", [](Env& env) { sign_set(env, cel::test_set("small-r-f192"), true); });
Register r_s4("top_sign_small_g_t192", [](Env& env) { sign_set(env, cel::test_set("small-g-t192"), true); });
Register r_s5("top_sign_small_r_t256", [](Env& env) { sign_set(env, cel::test_set("small-r-t256"), true); });
Register r_s6("top_sign_small_g_f256", [](Env& env) { sign_set(env, cel::test_set("small-g-f256"), true); });
// R3: at n = 256 and t = 1024 e no longer fits beside the e' store
Register r_r3("top_r3_sign_large_r", [](Env& env) { sign_set(env, cel::test_set("large-r"), false); });
Register r_sg("top_sign_large_g", [](Env& env) { sign_set(env, cel::test_set("large-g"), false); });

// SEQUENCES OF SIGN JOBS

// KEYGEN, SIGN and VERIFY on one slot, back-to-back SIGNs under one key,
// alternating keys and sets, empty, one-byte and long messages
void top_sign_sequence(Env& env) {
  const ParamSet& ps0 = cel::test_set("tiny-r-t128");
  const ParamSet& ps1 = cel::test_set("tiny-g-f128");
  boot_sets(env, {&ps0, &ps1}, 32);
  env.mem.cfg.aw_ready_pct = 70;
  env.mem.cfg.w_ready_pct = 60;
  env.mem.cfg.b_valid_pct = 50;
  env.mem.cfg.r_valid_pct = 70;
  env.mem.cfg.ar_ready_pct = 80;
  env.mem.cfg.interleave = true;

  // three keys: two on set 0, one on set 1
  struct Slot {
    unsigned set, slot;
    const ParamSet* ps;
    Key key;
  };
  std::vector<Slot> slots;
  TestSeeds seeds;
  use_test_seeds(env, true);
  for (unsigned j = 0; j < 3; ++j) {
    const ParamSet& ps = j == 2 ? ps1 : ps0;
    Bytes seed = cel::test_bytes(500 + j, 64);
    load_test_seeds(env, seed, seeds.salt);
    Key key = cel::keygen(ps, head(seed, 2 * cel::derive(ps).lb));
    keygen_job(env, j == 2 ? 1 : 0, 4 + j, ps, key, "KEYGEN of key " + std::to_string(j));
    ring_and_drain(env);
    slots.push_back({j == 2 ? 1u : 0u, 4 + j, &ps, key});
  }
  load_test_seeds(env, seeds.seed, seeds.salt);

  struct Step {
    unsigned key;
    size_t msg_len;
    uint8_t flags;
  };
  const Step steps[] = {{0, 0, 0},    {0, 1, 0},     {0, 5000, 0}, {0, 77, 1},  {1, 33, 0}, {2, 0, 0},
                        {0, 1, 0},    {2, 4100, 1},  {1, 1, 1},    {2, 200, 0}, {0, 9, 0},  {1, 0, 0}};
  std::deque<SignJob> jobs;
  std::vector<unsigned> key_of;
  unsigned n = 0;
  for (const Step& step : steps) {
    const Slot& s = slots[step.key];
    Bytes msg = cel::test_bytes(600 + n, step.msg_len);
    Bytes sig = cel::sign(*s.ps, s.key, seeds.root(*s.ps), seeds.salt_of(*s.ps), msg);
    post_sign(env, jobs, *s.ps, s.set, s.slot, step.flags, msg, [sig] { return sig; },
              "SIGN " + std::to_string(n) + " with key " + std::to_string(step.key) + ", " +
                  std::to_string(step.msg_len) + "-byte message");
    key_of.push_back(step.key);
    // one VERIFY of another key in the middle of the stream
    if (n == 5) {
      Bytes other = cel::test_bytes(700, 50);
      Bytes other_sig = cel::sign(ps0, slots[1].key, cel::test_bytes(701, 16), cel::test_bytes(702, 32), other);
      env.verify_job(0, slots[1].slot, other, other_sig, Status::kOk, "VERIFY between SIGN jobs");
    }
    ++n;
  }
  ring_and_drain(env, 4000000);

  // each engine signature through VERIFY on the engine and the model
  for (size_t j = 0; j < jobs.size(); ++j) {
    const Slot& s = slots[key_of[j]];
    if (jobs[j].got.empty()) continue;
    env.check(cel::verify(*s.ps, s.key.pk, jobs[j].msg, jobs[j].got) == Status::kOk, "the model accepts signature " + std::to_string(j));
    env.verify_job(s.set, s.slot, jobs[j].msg, jobs[j].got, Status::kOk, "VERIFY of engine signature " + std::to_string(j));
    if (env.pending() >= 24) ring_and_drain(env);
  }
  ring_and_drain(env);
}
Register r_sequence("top_sign_sequence", top_sign_sequence);

// JOB-START CHECKS

void top_sign_policy(Env& env) {
  const ParamSet& ps0 = cel::test_set("tiny-r-t128");
  const ParamSet& ps1 = cel::test_set("tiny-g-f128");
  Derived d = cel::derive(ps0);
  boot_sets(env, {&ps0, &ps1});
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps0, seeds.seed_sk(ps0));
  keygen_job(env, 0, 0, ps0, key, "KEYGEN");
  env.import_pk(0, 3, key.pk, Status::kOk, "IMPORT_PK of the same key");
  ring_and_drain(env);

  std::deque<SignJob> jobs;
  Bytes msg = cel::test_bytes(800, 60);
  Bytes sig = cel::sign(ps0, key, seeds.root(ps0), seeds.salt_of(ps0), msg);

  // a buffer one byte short
  SignBuffer small;
  small.len = d.sig_bytes - 1;
  small.addr = env.alloc(small.len);
  small.before = env.mem.read(small.addr, small.len);
  Job job = plain_job(env, CEL_OP_SIGN, 0, 0);
  job.msg_addr = env.place(msg);
  job.msg_len = static_cast<uint32_t>(msg.size());
  job.sig_addr = small.addr;
  job.sig_len = static_cast<uint32_t>(small.len);
  Expect e = expect_status(Status::kBadJob, "SIGN with sig_len = sig_bytes - 1");
  e.check = [&env, small] {
    env.check(env.mem.read(small.addr, small.len) == small.before, "a short-buffer SIGN leaves its buffer untouched");
  };
  env.post(job, e);

  post_sign(env, jobs, ps0, 0, 3, 0, msg, nullptr, "SIGN on a verify-only slot", Status::kKeyPolicy);
  post_sign(env, jobs, ps0, 0, 9, 0, msg, nullptr, "SIGN on an empty slot", Status::kKeyPolicy);
  post_sign(env, jobs, ps1, 1, 0, 0, msg, nullptr, "SIGN on a slot of another set", Status::kKeyPolicy);
  ring_and_drain(env);
  jobs.clear();
  post_sign(env, jobs, ps0, 0, 0, 0, msg, [sig] { return sig; }, "SIGN after the refused jobs");
  ring_and_drain(env);
  env.check(env.read(CEL_REG_SLOT_VALID) == ((1u << 0) | (1u << 3)), "refused SIGN jobs leave the slots as they were");
}
Register r_policy("top_sign_policy", top_sign_policy);


// CHALL2 CLUSTERED AT EITHER END

unsigned ones_from_start(const std::vector<uint8_t>& c) {
  unsigned n = 0;
  while (n < c.size() && c[n]) ++n;
  return n;
}

unsigned ones_from_end(const std::vector<uint8_t>& c) {
  unsigned n = 0;
  while (n < c.size() && c[c.size() - 1 - n]) ++n;
  return n;
}

// Messages are chosen through the model so that chall2's ones run from the
// first round, or up to the last, for w - 2 rounds or more.
void top_sign_chall2_ends(Env& env) {
  const ParamSet& truncated = cel::test_set("small-g-t192");
  const ParamSet& fast = cel::test_set("small-r-f192");
  boot_sets(env, {&truncated, &fast});
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  std::deque<SignJob> jobs;
  unsigned set = 0;
  for (const ParamSet* ps : {&truncated, &fast}) {
    env.check(ps->t & (ps->t - 1), ps->name + ": t is not a power of two");
    Key key = cel::keygen(*ps, seeds.seed_sk(*ps));
    keygen_job(env, set, set, *ps, key, "KEYGEN on " + ps->name);
    auto commitment = cel::sign_commit(*ps, key, seeds.root(*ps), seeds.salt_of(*ps));
    for (bool at_end : {false, true}) {
      unsigned best = 0;
      Bytes best_msg;
      for (unsigned attempt = 0; attempt < 40000 && best + 2 < ps->w; ++attempt) {
        Bytes msg = cel::test_bytes(900000 + attempt, 24);
        cel::SignTrace tr = cel::sign_finish(*ps, *commitment, msg, true);
        unsigned run = at_end ? ones_from_end(tr.chall2) : ones_from_start(tr.chall2);
        if (run > best) {
          best = run;
          best_msg = msg;
        }
      }
      std::string where = at_end ? "last" : "first";
      std::printf("%s: chall2 ones in the %s %u rounds (w = %u, t = %u)\n", ps->name.c_str(), where.c_str(), best, ps->w, ps->t);
      env.check(best + 2 >= ps->w, ps->name + ": no message found with w - 2 ones at the " + where + " rounds");
      Bytes sig = cel::sign(*ps, key, seeds.root(*ps), seeds.salt_of(*ps), best_msg);
      post_sign(env, jobs, *ps, set, set, CEL_FLAG_VERIFY_AFTER_SIGN, best_msg, [sig] { return sig; },
                ps->name + " SIGN with chall2 ones in the " + where + " rounds");
      env.verify_job(set, set, best_msg, sig, Status::kOk, ps->name + " VERIFY with chall2 ones in the " + where + " rounds");
    }
    ++set;
  }
  ring_and_drain(env);
}
Register r_chall2("top_sign_chall2_ends", top_sign_chall2_ends);

// SQUEEZE BUDGETS IN SIGN

using BudgetField = unsigned cel::Budgets::*;

// The smallest budget of one object for which the model's KEYGEN and SIGN do not fault.
unsigned least_sign_budget(const ParamSet& base, BudgetField field, const TestSeeds& seeds, const Bytes& msg) {
  auto faults = [&](unsigned b) {
    ParamSet ps = base;
    ps.budget.*field = b;
    try {
      Key key = cel::keygen(ps, seeds.seed_sk(ps));
      cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
    } catch (const cel::BudgetFault&) {
      return true;
    }
    return false;
  };
  unsigned lo = 1, hi = base.budget.*field;
  while (lo < hi) {
    unsigned mid = (lo + hi) / 2;
    if (faults(mid))
      lo = mid + 1;
    else
      hi = mid;
  }
  return lo;
}

// Each sampler at the last byte of its budget, then one byte short. V, W and
// E are sampled by KEYGEN from the same seeds first, so there the short
// budget faults the KEYGEN; the per-round and challenge samplers fault the SIGN.
void top_sign_budget(Env& env) {
  struct Object {
    const char* set;
    const char* name;
    BudgetField field;
    bool keygen_faults;
  };
  const Object objects[] = {
      {"tiny-r-t128", "EROUND", &cel::Budgets::eround, false}, {"tiny-r-t128", "UROUND", &cel::Budgets::uround, false},
      {"tiny-r-t128", "C1", &cel::Budgets::c1, false},         {"tiny-r-t128", "C2", &cel::Budgets::c2, false},
      {"tiny-g-f128", "EROUND", &cel::Budgets::eround, false}, {"tiny-r-t128", "V", &cel::Budgets::v, true},
      {"tiny-g-f128", "W", &cel::Budgets::w, true},            {"tiny-g-f128", "E", &cel::Budgets::e, true},
  };
  env.boot();
  env.ring_setup(16);
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  Bytes msg = cel::test_bytes(950, 45);
  unsigned slot = 0;
  for (const Object& object : objects) {
    const ParamSet& base = cel::test_set(object.set);
    unsigned least = least_sign_budget(base, object.field, seeds, msg);
    std::printf("%s budget %s: %u bytes, the model faults below %u\n", object.set, object.name, base.budget.*object.field,
                least);
    env.check(least > 1, std::string(object.set) + " " + object.name + ": the model needs more than one byte");
    for (unsigned budget : {least, least - 1}) {
      ParamSet ps = base;
      ps.budget.*object.field = budget;
      ps.name = std::string(object.set) + " " + object.name + " budget " + std::to_string(budget);
      bool short_budget = budget < least;
      env.check(env.load_set(1, ps) == cel::LoadResult::kOk, "load of " + ps.name);
      std::deque<SignJob> jobs;
      if (short_budget && object.keygen_faults) {
        Derived d = cel::derive(ps);
        Job job = plain_job(env, CEL_OP_KEYGEN, 1, slot);
        job.pk_addr = env.alloc(d.pk_bytes);
        job.pk_len = d.pk_bytes;
        Bytes before = env.mem.read(job.pk_addr, d.pk_bytes);
        Expect e = expect_status(Status::kFault, "KEYGEN under " + ps.name);
        uint64_t addr = job.pk_addr;
        e.check = [&env, addr, before, ps] {
          Bytes now = env.mem.read(addr, before.size());
          for (size_t j = 0; j < now.size(); ++j)
            if (now[j] != before[j] && now[j] != 0) {
              env.error(ps.name + ": public key bytes left after the fault");
              break;
            }
        };
        env.post(job, e);
        ring_and_drain(env, 300000);
      } else {
        Key key = cel::keygen(ps, seeds.seed_sk(ps));
        keygen_job(env, 1, slot, ps, key, "KEYGEN under " + ps.name);
        Status want = short_budget ? Status::kFault : Status::kOk;
        std::function<Bytes()> expected;
        if (!short_budget) {
          Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
          expected = [sig] { return sig; };
        }
        post_sign(env, jobs, ps, 1, slot, 0, msg, expected, "SIGN under " + ps.name, want);
        ring_and_drain(env, 300000);
      }
      uint32_t cause = env.read(CEL_REG_ALARM_CAUSE);
      bool valid = env.read(CEL_REG_SLOT_VALID) & (1u << slot);
      if (short_budget) {
        env.check(cause == CEL_ALARM_BUDGET, ps.name + ": ALARM_CAUSE " + hex32(cause) + " after a budget fault");
        env.check(!valid, ps.name + ": the slot is left valid after the fault");
        env.write(CEL_REG_ALARM_CAUSE, cause);
        env.write(CEL_REG_IRQ_STATUS, CEL_IRQ_ALARM);
      } else {
        env.check(cause == 0, ps.name + ": ALARM_CAUSE " + hex32(cause) + " without a fault");
        env.check(valid, ps.name + ": the slot is not valid after KEYGEN and SIGN");
      }
      ++slot;
    }
  }
  // the ring runs on
  const ParamSet& ps = cel::test_set("tiny-r-t128");
  env.check(env.load_set(0, ps) == cel::LoadResult::kOk, "load with the test budgets");
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  keygen_job(env, 0, 15, ps, key, "KEYGEN after the budget faults");
  std::deque<SignJob> jobs;
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
  post_sign(env, jobs, ps, 0, 15, 0, msg, [sig] { return sig; }, "SIGN after the budget faults");
  ring_and_drain(env);
}
Register r_budget("top_sign_budget", top_sign_budget);

// SLVERR IN A SIGN'S MESSAGE READ

void top_sign_slverr(Env& env) {
  const ParamSet& ps = cel::test_set("tiny-g-f128");
  boot_sets(env, {&ps});
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  keygen_job(env, 0, 0, ps, key, "KEYGEN");
  ring_and_drain(env);
  std::deque<SignJob> jobs;
  Bytes msg = cel::test_bytes(960, 6000);
  SignJob& victim = post_sign(env, jobs, ps, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, msg, nullptr,
                              "SIGN with SLVERR in the middle of its message", Status::kBusError);
  uint64_t msg_addr = desc_field(env, victim.index, CEL_DESC_MSG_ADDR, 8);
  uint64_t middle = (msg_addr + 3000) & ~7ull;
  env.mem.errors.push_back({true, middle, middle + 8, 2, 1});
  ring_and_drain(env);
  env.check(env.read(CEL_REG_SLOT_VALID) & 1u,
            "the slot is erased after a SIGN that ended BUS_ERROR, though only FAULT and ABORTED erase a signing slot");
  Bytes small = cel::test_bytes(961, 20);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), small);
  post_sign(env, jobs, ps, 0, 0, 0, small, [sig] { return sig; }, "SIGN after the bus error");
  ring_and_drain(env);
  env.check(env.mem.errors.back().remaining == 0, "the SLVERR beat was read");
  size_t writes = 0;
  for (const WriteBurst& wb : env.mem.write_log)
    if (wb.addr < victim.buf.addr + victim.buf.len && wb.addr + wb.data.size() > victim.buf.addr) ++writes;
  std::printf("write bursts into the failed SIGN's buffer: %zu\n", writes);
}
Register r_slverr("top_sign_slverr", top_sign_slverr);


// ABORT IN EACH PHASE

// The phases are found from the ports. Expansion is the first SHAKE work of
// the job. The seed tree follows the entropy the job waits for, with the TRNG
// held back until the engine goes quiet. The first loop is taken at 60% of the
// way to the message read of a reference run, where the seed tree (t - 1
// calls) is done and TreeRoot has not started, and the second loop halfway
// between the message read and the first signature write. Output writing is
// caught with signature write responses held back.
void top_sign_abort(Env& env) {
  const ParamSet& ps = cel::test_set("small-r-t256");
  Derived d = cel::derive(ps);
  boot_sets(env, {&ps});
  env.trng.valid_pct = 0;  // nothing buffered until the seed-tree case asks for it
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  Key key = cel::keygen(ps, seeds.seed_sk(ps));
  Key other = key_for(ps, 77);
  env.import_pk(0, 1, other.pk, Status::kOk, "IMPORT_PK of the bystander key");
  ring_and_drain(env);
  SignedMsg bystander = sign_for(ps, other, 7700, 40);
  Bytes msg = cel::test_bytes(970, 700);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
  bool busy = false;
  env.hooks.push_back([&] { busy = env.dut()->shake_busy_o; });
  auto saved_ar = env.mem.on_ar;
  auto saved_aw = env.mem.on_aw;

  // reference run
  keygen_job(env, 0, 0, ps, key, "KEYGEN for the reference SIGN");
  ring_and_drain(env);
  std::deque<SignJob> jobs;
  SignJob& ref = post_sign(env, jobs, ps, 0, 0, 0, msg, [sig] { return sig; }, "reference SIGN");
  SignEvents ev;
  watch_sign(env, ev, desc_field(env, ref.index, CEL_DESC_MSG_ADDR, 8), msg.size(), ref.buf.addr, ref.buf.len);
  ev.doorbell = env.cycle;
  env.doorbell();
  env.drain();
  uint64_t done = env.completions.back().aw_cycle;
  std::printf("reference SIGN: message read from %" PRIu64 " to %" PRIu64 ", signature writes from %" PRIu64
              ", completion %" PRIu64 " cycles after the doorbell\n",
              ev.msg_ar_first - ev.doorbell, ev.msg_ar_last - ev.doorbell, ev.sig_aw_first - ev.doorbell, done - ev.doorbell);
  env.check(ev.msg_ar_first && ev.sig_aw_first && ev.msg_ar_first < ev.sig_aw_first,
            "reference SIGN reads its message before it writes its signature");
  uint64_t first_loop = (ev.msg_ar_first - ev.doorbell) * 6 / 10;
  uint64_t second_loop = (ev.msg_ar_last + ev.sig_aw_first) / 2 - ev.doorbell;

  enum Phase { kExpansion, kSeedTree, kFirstLoop, kSecondLoop, kOutput };
  const char* names[] = {"expansion", "seed tree", "first loop", "second loop", "output writing"};
  env.mem.cfg.read_latency = 150;
  for (int phase = kExpansion; phase <= kOutput; ++phase) {
    std::string what = std::string("SIGN aborted in ") + names[phase];
    env.mem.on_ar = saved_ar;
    env.mem.on_aw = saved_aw;
    use_test_seeds(env, true);
    if (env.read(CEL_REG_SLOT_VALID) & 1u) env.post(plain_job(env, CEL_OP_ZEROIZE_SLOT, 0, 0), expect_status(Status::kOk, "ZEROIZE_SLOT"));
    keygen_job(env, 0, 0, ps, key, "KEYGEN before the " + what);
    ring_and_drain(env);
    use_test_seeds(env, phase != kSeedTree);
    env.mem.cfg.write_latency = phase == kOutput ? 400 : 6;
    jobs.clear();
    SignJob& victim = post_sign(env, jobs, ps, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, msg, nullptr, what, Status::kAborted);
    SignEvents vev;
    watch_sign(env, vev, desc_field(env, victim.index, CEL_DESC_MSG_ADDR, 8), msg.size(), victim.buf.addr, victim.buf.len);
    uint64_t start = env.cycle;
    env.doorbell();
    switch (phase) {
      case kExpansion:
        env.wait_until([&] { return busy; }, 20000, "the first SHAKE work of the SIGN");
        break;
      case kSeedTree: {
        // the job waits for seed and salt once expansion is done
        uint64_t quiet = 0;
        env.wait_until(
            [&] {
              quiet = busy ? 0 : quiet + 1;
              return quiet > 400 && job_running(env, victim.index);
            },
            100000, "the SIGN to wait for entropy");
        env.trng.valid_pct = 100;
        env.wait_until([&] { return busy; }, 20000, "the seed tree to start");
        env.run(60);
        break;
      }
      case kFirstLoop:
        env.wait_until([&] { return env.cycle >= start + first_loop; }, first_loop + 10, "the first loop");
        break;
      case kSecondLoop:
        env.wait_until([&] { return env.cycle >= start + second_loop; }, second_loop + 10, "the second loop");
        break;
      case kOutput:
        env.wait_until([&] { return vev.sig_aw_first != 0 && env.mem.writes_unanswered(1) > 0; }, 200000,
                       "signature writes waiting for their responses");
        break;
    }
    // a VERIFY behind it, whose descriptor read is in flight at the abort
    env.verify_job(0, 1, bystander.msg, bystander.sig, Status::kOk, "VERIFY after the " + what);
    if (phase != kOutput) {
      env.doorbell();
      env.wait_until([&] { return env.mem.reads_outstanding() > 0; }, 2000, "a read outstanding");
    }
    unsigned reads = env.mem.reads_outstanding(), writes = env.mem.writes_unanswered(1);
    bool in_phase = job_running(env, victim.index);
    env.check(in_phase, what + ": the SIGN is not running at the abort");
    env.check(phase != kFirstLoop || !vev.msg_ar_first, what + ": the message was already read");
    env.check(phase != kSecondLoop || (vev.msg_ar_first && !vev.sig_aw_first), what + ": not between message and output");
    env.check(reads + writes > 0, what + ": no burst outstanding at the abort");
    env.write(CEL_REG_ABORT, victim.index & CEL_RING_IDX_MASK);
    std::printf("%s: abort %" PRIu64 " cycles after the doorbell with %u reads and %u writes outstanding\n", what.c_str(),
                env.cycle - start, reads, writes);
    env.doorbell();
    env.drain();
    env.run(100);
    env.check(env.mem.reads_outstanding() == 0 && env.mem.writes_unanswered(1) == 0, what + ": bursts left after the abort");
    env.check(!(env.read(CEL_REG_SLOT_VALID) & 1u), what + ": the signing slot is not zeroized");
    uint32_t alarm = env.read(CEL_REG_ALARM_CAUSE);
    env.check(alarm == 0, what + ": ALARM_CAUSE " + hex32(alarm));
    if (phase == kSeedTree) env.trng.valid_pct = 0;
  }
  env.mem.on_ar = saved_ar;
  env.mem.on_aw = saved_aw;
  env.mem.cfg.write_latency = 6;

  // the ring and the slot work again
  use_test_seeds(env, true);
  keygen_job(env, 0, 0, ps, key, "KEYGEN after the aborts");
  jobs.clear();
  post_sign(env, jobs, ps, 0, 0, CEL_FLAG_VERIFY_AFTER_SIGN, msg, [sig] { return sig; }, "SIGN after the aborts");
  ring_and_drain(env);
  (void)d;
}
Register r_abort("top_sign_abort", top_sign_abort);

// R6: THE PATH IS WRITTEN LAST

void path_last(Env& env, const ParamSet& ps, unsigned set, const Key& key, const TestSeeds& seeds, uint8_t flags) {
  Derived d = cel::derive(ps);
  std::string what = ps.name + (flags ? " with verify after sign" : "");
  Bytes msg = cel::test_bytes(980 + flags, 90);
  Bytes sig = cel::sign(ps, key, seeds.root(ps), seeds.salt_of(ps), msg);
  std::deque<SignJob> jobs;
  size_t log_from = env.mem.write_log.size(), ar_from = env.mem.ar_log.size();
  SignJob& sj = post_sign(env, jobs, ps, set, set, flags, msg, [sig] { return sig; }, "SIGN on " + what);
  ring_and_drain(env);
  if (sj.got.empty()) return;

  std::vector<uint8_t> is_seed(d.sig_bytes, 0);
  size_t seed_bytes = 0;
  for (const cel::Field& f : cel::layout(ps, sig))
    if (f.kind == cel::FieldKind::kSeedNode) {
      std::fill(is_seed.begin() + f.offset, is_seed.begin() + f.offset + f.length, 1);
      seed_bytes += f.length;
    }
  env.check(seed_bytes > 0, what + ": the signature has seed nodes");
  std::vector<uint64_t> first(d.sig_bytes, UINT64_MAX), last(d.sig_bytes, 0);
  for (size_t j = log_from; j < env.mem.write_log.size(); ++j) {
    const WriteBurst& wb = env.mem.write_log[j];
    for (size_t b = 0; b < wb.data.size(); ++b) {
      uint64_t a = wb.addr + b;
      if (!wb.strobe[b] || a < sj.buf.addr || a >= sj.buf.addr + d.sig_bytes) continue;
      size_t off = a - sj.buf.addr;
      first[off] = std::min(first[off], wb.beat_cycle[b / 8]);
      last[off] = std::max(last[off], wb.beat_cycle[b / 8]);
    }
  }
  uint64_t seed_first = UINT64_MAX, other_last = 0;
  size_t unwritten = 0;
  for (size_t off = 0; off < d.sig_bytes; ++off) {
    if (!last[off]) ++unwritten;
    if (is_seed[off])
      seed_first = std::min(seed_first, first[off]);
    else
      other_last = std::max(other_last, last[off]);
  }
  env.check(unwritten == 0, what + ": " + std::to_string(unwritten) + " signature bytes never written");
  std::printf("%s: seed bytes first written at cycle %" PRIu64 ", every other byte by %" PRIu64 "\n", what.c_str(),
              seed_first, other_last);
  env.check(seed_first > other_last, what + ": a seed byte is written at cycle " + std::to_string(seed_first) +
                                         ", before the last other signature byte at " + std::to_string(other_last));
  if (!flags) return;
  // the check reads the signature back before the path goes out
  uint64_t last_read = 0;
  for (size_t j = ar_from; j < env.mem.ar_log.size(); ++j) {
    const ReadBurst& rb = env.mem.ar_log[j];
    if (rb.id == 1 && rb.addr < sj.buf.addr + d.sig_bytes && rb.addr + 8ull * (rb.len + 1) > sj.buf.addr)
      last_read = std::max(last_read, rb.ar_cycle);
  }
  env.check(last_read > 0, what + ": verify after sign never read the signature back");
  env.check(last_read < seed_first, what + ": the signature is read back at cycle " + std::to_string(last_read) +
                                        ", after the first seed byte went out");
}

void top_r6_path_last(Env& env) {
  const ParamSet& truncated = cel::test_set("small-r-t256");
  const ParamSet& fast = cel::test_set("small-g-f256");
  boot_sets(env, {&truncated, &fast});
  env.mem.cfg.w_ready_pct = 70;
  env.mem.cfg.aw_ready_pct = 80;
  TestSeeds seeds;
  load_test_seeds(env, seeds.seed, seeds.salt);
  use_test_seeds(env, true);
  unsigned set = 0;
  for (const ParamSet* ps : {&truncated, &fast}) {
    Key key = cel::keygen(*ps, seeds.seed_sk(*ps));
    keygen_job(env, set, set, *ps, key, "KEYGEN on " + ps->name);
    ring_and_drain(env);
    path_last(env, *ps, set, key, seeds, 0);
    path_last(env, *ps, set, key, seeds, CEL_FLAG_VERIFY_AFTER_SIGN);
    ++set;
  }
}
Register r_r6("top_r6_path_last", top_r6_path_last);

}  // namespace
}  // namespace tb
