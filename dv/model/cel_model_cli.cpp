#include <cstdio>
#include <iostream>
#include <map>
#include <string>

#include "cel_model.h"

using namespace cel;

namespace {

int usage() {
  std::fprintf(stderr,
               "usage: cel_model sizes\n"
               "       cel_model vector SET SEED   (writes a vector and its mutants)\n"
               "       cel_model check SET < VECTORS\n");
  return 2;
}

int sizes() {
  std::printf("%-14s %6s %6s %6s %6s %6s %9s %6s\n", "set", "y", "v", "s", "resp", "nodes", "sig", "pk");
  for (const ParamSet& ps : test_sets()) {
    Derived d = derive(ps);
    std::printf("%-14s %6u %6u %6u %6u %6u %9u %6u\n", ps.name.c_str(), d.y_bytes, d.v_bytes, d.s_bytes,
                d.resp_bytes, d.nodes_max, d.sig_bytes, d.pk_bytes);
  }
  return 0;
}

// One record per vector: set, seed_sk, pk, msg, sig, expected verdict.
void write_vector(const std::string& set, const Bytes& seed_sk, const Bytes& pk, const Bytes& msg,
                  const Bytes& sig, Status expected, const std::string& note) {
  std::printf("set %s\nseed_sk %s\npk %s\nmsg %s\nsig %s\nexpect %s\nnote %s\n\n", set.c_str(),
              hex(seed_sk).c_str(), hex(pk).c_str(), hex(msg).c_str(), hex(sig).c_str(),
              status_name(expected), note.c_str());
}

int vector(const std::string& name, uint64_t seed) {
  const ParamSet& ps = test_set(name);
  Derived d = derive(ps);
  Key key = keygen(ps, test_bytes(seed, 2 * d.lb));
  Bytes msg = test_bytes(seed + 1, 64);
  Bytes sig = sign(ps, key, test_bytes(seed + 2, d.lb), test_bytes(seed + 3, 2 * d.lb), msg);
  write_vector(name, key.seed_sk, key.pk, msg, sig, Status::kOk, "valid");
  for (const Mutant& mu : mutants(ps, sig, seed)) write_vector(name, key.seed_sk, key.pk, msg, mu.sig, Status::kInvalid, mu.name);
  return 0;
}

int check_vectors(const std::string& name) {
  const ParamSet& ps = test_set(name);
  std::map<std::string, std::string> rec;
  std::string line;
  unsigned count = 0, bad = 0;
  auto finish = [&]() {
    if (rec.empty()) return;
    Key key = keygen(ps, from_hex(rec["seed_sk"]));
    Status got = verify(ps, from_hex(rec["pk"]), from_hex(rec["msg"]), from_hex(rec["sig"]));
    bool ok = key.pk == from_hex(rec["pk"]) && rec["expect"] == status_name(got);
    if (!ok) {
      ++bad;
      std::printf("mismatch: %s (expected %s, model %s)\n", rec["note"].c_str(), rec["expect"].c_str(), status_name(got));
    }
    ++count;
    rec.clear();
  };
  while (std::getline(std::cin, line)) {
    if (line.empty()) {
      finish();
      continue;
    }
    size_t space = line.find(' ');
    rec[line.substr(0, space)] = space == std::string::npos ? "" : line.substr(space + 1);
  }
  finish();
  std::printf("%u vectors, %u mismatches\n", count, bad);
  return count && !bad ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) return usage();
  std::string cmd = argv[1];
  if (cmd == "sizes") return sizes();
  if (cmd == "vector" && argc == 4) return vector(argv[2], std::stoull(argv[3]));
  if (cmd == "check" && argc == 3) return check_vectors(argv[2]);
  return usage();
}
