#ifndef CEL_MODEL_H
#define CEL_MODEL_H

#include <cstddef>
#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

namespace cel {

using Bytes = std::vector<uint8_t>;
using Vec = std::vector<uint32_t>;

// PARAMETER SETS

enum class Variant : unsigned { kRsdp = 0, kRsdpG = 1 };
enum class TreeShape : unsigned { kTruncated = 0, kFast = 1 };

struct Budgets {
  unsigned v = 0;       // V^T
  unsigned w = 0;       // W
  unsigned e = 0;       // e or e_G
  unsigned eround = 0;  // e'[i] or e'_G[i]
  unsigned uround = 0;  // u'[i]
  unsigned c1 = 0;
  unsigned c2 = 0;
};

struct ParamSet {
  std::string name;
  Variant variant = Variant::kRsdp;
  TreeShape tree = TreeShape::kTruncated;
  unsigned lambda = 128;
  unsigned p = 0, z = 0, g = 0;
  unsigned n = 0, k = 0, m = 0;
  unsigned t = 0, w = 0;
  Budgets budget;
};

struct Derived {
  unsigned lb;     // lambda / 8
  unsigned wp;     // bit length of p - 1
  unsigned wz;     // bit length of z - 1
  unsigned nv;     // elements of v: n or m
  unsigned depth;  // ceil(log2 t)
  unsigned y_bytes, v_bytes, s_bytes, resp_bytes;
  unsigned nodes_max;
  uint32_t sig_bytes;
  uint32_t pk_bytes;
};

unsigned bit_length(uint32_t x);
Derived derive(const ParamSet& ps);

// Budgets of the test sets: ceil(2 count width / 8) + 16 bytes per object.
Budgets default_budgets(const ParamSet& ps);
ParamSet make_set(const std::string& name, Variant variant, TreeShape tree,
                  unsigned lambda, unsigned p, unsigned z, unsigned g,
                  unsigned n, unsigned k, unsigned m, unsigned t, unsigned w);

// TEST INPUTS
// Files of tests/cases. A file that is missing or does not parse throws.
std::string case_path(const std::string& file);
const std::vector<ParamSet>& test_sets();  // param_sets.txt
const ParamSet& test_set(const std::string& name);
std::vector<std::string> small_set_names();
// Named seeds, salts and messages of test_inputs.txt.
const Bytes& test_input(const std::string& name);

enum class LoadResult : unsigned { kOk = 0, kSetBusy = 1, kRange = 2, kOrder = 3, kNotReady = 4 };

// Range and order checks of a parameter-set load (no primality test).
LoadResult check_load(const ParamSet& ps);

// JOB RESULTS

enum class Status : uint8_t {
  kOk = 0,
  kInvalid = 1,
  kFault = 2,
  kAborted = 3,
  kBusError = 4,
  kBadJob = 5,
  kKeyPolicy = 6,
  kNoPresign = 7,
  kNoEntropy = 8
};
const char* status_name(Status s);

struct BudgetFault : std::runtime_error {
  explicit BudgetFault(const std::string& what) : std::runtime_error(what) {}
};

// PRIMITIVES

struct Key {
  Bytes seed_sk;  // empty for a key built from seed_e and seed_pk
  Bytes seed_e;
  Bytes seed_pk;
  Vec s;
  Bytes pk;  // seed_pk || pack_p(s)
};

// KeyGen from seed_sk (2 LB bytes). Throws BudgetFault.
Key keygen(const ParamSet& ps, const Bytes& seed_sk);
// KeyGen steps 3 to 6 from given seed_e and seed_pk (two keys can share seed_pk).
Key keygen_expanded(const ParamSet& ps, const Bytes& seed_e, const Bytes& seed_pk);

// Sign with seed (LB bytes) and salt (2 LB bytes). Throws BudgetFault.
Bytes sign(const ParamSet& ps, const Key& key, const Bytes& seed, const Bytes& salt,
           const Bytes& msg);

// SIGN INTERNALS

// Sign up to dig_cmt, which needs no message. Throws BudgetFault.
struct Commitment;
std::shared_ptr<const Commitment> sign_commit(const ParamSet& ps, const Key& key, const Bytes& seed,
                                              const Bytes& salt);

struct SignTrace {
  Bytes sig;
  Bytes salt, dig_cmt, dig_chall1, dig_chall2;
  Vec chall1;
  std::vector<uint8_t> chall2;
  // seed tree: heap nodes 0 to 2t - 2 (truncated), or the root, middle nodes 1 to 4 and the t round seeds (fast)
  std::vector<Bytes> seed_node;
  std::vector<uint8_t> revealed;  // per seed node: given by the signature's path
  std::vector<Bytes> round_seed;
  std::vector<Bytes> cmt0, cmt1;
};

// The rest of Sign for one message; with chall2_only the trace stops at chall2.
SignTrace sign_finish(const ParamSet& ps, const Commitment& commitment, const Bytes& msg, bool chall2_only = false);
SignTrace sign_trace(const ParamSet& ps, const Key& key, const Bytes& seed, const Bytes& salt, const Bytes& msg);

// Packed error vectors of a key: pack_z(e-bar), pack_p(e) and, for RSDP(G), pack_z(e_G-bar).
std::vector<Bytes> packed_errors(const ParamSet& ps, const Key& key);

// SECRETS

// keygen, keygen_expanded and sign report every secret they make, so a
// testbench can look for it on the bus. A revealed seed-tree node is public.
enum class SecretKind { kSeed, kErrorVector, kTreeNode, kRevealedNode };
using SecretListener = std::function<void(SecretKind kind, const std::string& label, const Bytes& bytes)>;
void set_secret_listener(SecretListener listener);

// Verify: kOk, kInvalid, or kFault when a squeeze budget is exhausted.
Status verify(const ParamSet& ps, const Bytes& pk, const Bytes& msg, const Bytes& sig);

// IMPORT_PK check of a key of pk_bytes: kOk or kInvalid (s out of range or padding).
Status check_public_key(const ParamSet& ps, const Bytes& pk);

// SHAKE building blocks, exposed for unit tests
Bytes shake(unsigned lambda, const Bytes& input, size_t out_len);
Bytes csprng(unsigned lambda, const Bytes& input, unsigned i, size_t out_len);
Bytes hash(unsigned lambda, const Bytes& input, unsigned i);
Bytes pack(const Vec& elements, unsigned width);
// Samples count elements of width bits in [low, high] from budget bytes.
Vec sample_range(const Bytes& stream, unsigned count, unsigned width, uint32_t low,
                 uint32_t high);
std::vector<uint8_t> sample_chall2(const Bytes& stream, unsigned t, unsigned w);

// SIGNATURE LAYOUT

enum class FieldKind { kSalt, kDigCmt, kDigChall2, kY, kV, kCmt1, kSeedNode, kMerkleNode, kTail };

struct Field {
  FieldKind kind;
  size_t offset;
  size_t length;
  unsigned round;  // body fields: round that carries them
};

// Fields of a signature of sig_bytes, found from its header's dig_chall2.
std::vector<Field> layout(const ParamSet& ps, const Bytes& sig);
const char* field_name(FieldKind kind);

// MUTATIONS

void flip_bit(Bytes& sig, size_t byte, unsigned bit);
// Writes element index of the vector packed at offset with the given width.
void set_element(Bytes& sig, size_t offset, unsigned index, unsigned width, uint32_t value);
uint32_t get_element(const Bytes& sig, size_t offset, unsigned index, unsigned width);

struct Mutant {
  std::string name;
  Bytes sig;
};

// One mutant per rule: a bit of every header field, a y byte, a y entry equal
// to p, a v entry equal to z, each padding bit kind present, cmt_1, a seed
// node, a Merkle node, tail padding, truncation and extension. All must be
// rejected.
std::vector<Mutant> mutants(const ParamSet& ps, const Bytes& sig, uint64_t seed);
// A public key with an s entry equal to p, or a set padding bit when present.
std::vector<Mutant> bad_public_keys(const ParamSet& ps, const Bytes& pk);

std::string hex(const Bytes& b);
Bytes from_hex(const std::string& s);
// Deterministic filler bytes for tests.
Bytes test_bytes(uint64_t seed, size_t len);

}  // namespace cel

#endif
