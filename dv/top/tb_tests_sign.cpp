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
  Bytes seed = cel::test_bytes(31, 64), salt = cel::test_bytes(32, 64);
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

}  // namespace
}  // namespace tb
