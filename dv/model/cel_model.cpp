#include "cel_model.h"

#include <openssl/evp.h>

#include <algorithm>
#include <cctype>
#include <cstdio>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>

namespace cel {

namespace {

uint32_t pow_mod(uint32_t base, uint32_t exp, uint32_t mod) {
  uint64_t result = 1 % mod;
  uint64_t b = base % mod;
  while (exp) {
    if (exp & 1) result = result * b % mod;
    b = b * b % mod;
    exp >>= 1;
  }
  return static_cast<uint32_t>(result);
}

Bytes cat(std::initializer_list<const Bytes*> parts) {
  Bytes out;
  for (const Bytes* part : parts) out.insert(out.end(), part->begin(), part->end());
  return out;
}

Bytes slice(const Bytes& b, size_t offset, size_t len) {
  if (offset + len > b.size()) throw std::out_of_range("slice past end");
  return Bytes(b.begin() + offset, b.begin() + offset + len);
}

// Reads candidates from the bit string of a budget, least significant bit first.
class BitReader {
 public:
  BitReader(const Bytes& bytes, size_t offset, size_t len)
      : bytes_(bytes), pos_(8 * offset), end_(8 * (offset + len)) {}

  bool next(unsigned width, uint32_t& value) {
    if (pos_ + width > end_) return false;
    value = 0;
    for (unsigned b = 0; b < width; ++b, ++pos_) {
      value |= static_cast<uint32_t>((bytes_[pos_ >> 3] >> (pos_ & 7)) & 1u) << b;
    }
    return true;
  }

 private:
  const Bytes& bytes_;
  size_t pos_;
  size_t end_;
};

Vec sample_part(const Bytes& stream, size_t offset, size_t len, unsigned count,
                unsigned width, uint32_t low, uint32_t high, const char* what) {
  BitReader reader(stream, offset, len);
  Vec out;
  out.reserve(count);
  while (out.size() < count) {
    uint32_t candidate;
    if (!reader.next(width, candidate)) throw BudgetFault(what);
    if (candidate >= low && candidate <= high) out.push_back(candidate);
  }
  return out;
}

// Unpacks count elements; checks range and the padding bits up to the byte end.
bool unpack_checked(const Bytes& b, size_t offset, unsigned count, unsigned width,
                    uint32_t bound, Vec& out) {
  bool ok = true;
  out.assign(count, 0);
  for (unsigned j = 0; j < count; ++j) {
    out[j] = get_element(b, offset, j, width);
    if (out[j] >= bound) ok = false;
  }
  size_t bytes = (static_cast<size_t>(count) * width + 7) / 8;
  for (size_t bit = static_cast<size_t>(count) * width; bit < 8 * bytes; ++bit) {
    if ((b[offset + bit / 8] >> (bit % 8)) & 1u) ok = false;
  }
  return ok;
}

struct Matrices {
  std::vector<Vec> vt;  // k rows of n - k
  std::vector<Vec> w;   // m rows of n - m
};

// x H^T with H^T = [V^T ; I_{n-k}]
Vec mul_ht(const ParamSet& ps, const Matrices& mat, const Vec& x) {
  unsigned cols = ps.n - ps.k;
  Vec out(cols);
  for (unsigned c = 0; c < cols; ++c) {
    uint64_t acc = x[ps.k + c];
    for (unsigned r = 0; r < ps.k; ++r) acc += static_cast<uint64_t>(x[r]) * mat.vt[r][c];
    out[c] = static_cast<uint32_t>(acc % ps.p);
  }
  return out;
}

// x M with M = [W | I_m], x in F_z^m
Vec mul_m(const ParamSet& ps, const Matrices& mat, const Vec& x) {
  unsigned cols = ps.n - ps.m;
  Vec out(ps.n);
  for (unsigned c = 0; c < cols; ++c) {
    uint64_t acc = 0;
    for (unsigned r = 0; r < ps.m; ++r) acc += static_cast<uint64_t>(x[r]) * mat.w[r][c];
    out[c] = static_cast<uint32_t>(acc % ps.z);
  }
  for (unsigned r = 0; r < ps.m; ++r) out[cols + r] = x[r];
  return out;
}

Vec g_pow(const ParamSet& ps, const Vec& x) {
  Vec out(x.size());
  for (size_t j = 0; j < x.size(); ++j) out[j] = pow_mod(ps.g, x[j], ps.p);
  return out;
}

Bytes u16(unsigned v) { return Bytes{static_cast<uint8_t>(v & 0xFF), static_cast<uint8_t>(v >> 8)}; }

// Expansion of V^T (and W) from seed_pk: KeyGen step 3.
Matrices expand_public(const ParamSet& ps, const Bytes& seed_pk) {
  Derived d = derive(ps);
  Matrices mat;
  bool g_variant = ps.variant == Variant::kRsdpG;
  size_t b_w = g_variant ? ps.budget.w : 0;
  Bytes out = csprng(ps.lambda, seed_pk, 3 * ps.t + 2, b_w + ps.budget.v);
  if (g_variant) {
    Vec flat = sample_part(out, 0, b_w, ps.m * (ps.n - ps.m), d.wz, 0, ps.z - 1, "budget W");
    mat.w.assign(ps.m, Vec(ps.n - ps.m));
    for (unsigned r = 0; r < ps.m; ++r)
      for (unsigned c = 0; c < ps.n - ps.m; ++c) mat.w[r][c] = flat[r * (ps.n - ps.m) + c];
  }
  Vec flat = sample_part(out, b_w, ps.budget.v, ps.k * (ps.n - ps.k), d.wp, 0, ps.p - 1, "budget V");
  mat.vt.assign(ps.k, Vec(ps.n - ps.k));
  for (unsigned r = 0; r < ps.k; ++r)
    for (unsigned c = 0; c < ps.n - ps.k; ++c) mat.vt[r][c] = flat[r * (ps.n - ps.k) + c];
  return mat;
}

struct Secret {
  Vec e_bar;    // F_z^n
  Vec e_g_bar;  // F_z^m (RSDP(G))
};

// KeyGen step 4: e-bar (and e_G-bar) from seed_e.
Secret expand_secret(const ParamSet& ps, const Matrices& mat, const Bytes& seed_e) {
  Derived d = derive(ps);
  Secret sec;
  Bytes out = csprng(ps.lambda, seed_e, 3 * ps.t + 3, ps.budget.e);
  if (ps.variant == Variant::kRsdpG) {
    sec.e_g_bar = sample_part(out, 0, ps.budget.e, ps.m, d.wz, 0, ps.z - 1, "budget E");
    sec.e_bar = mul_m(ps, mat, sec.e_g_bar);
  } else {
    sec.e_bar = sample_part(out, 0, ps.budget.e, ps.n, d.wz, 0, ps.z - 1, "budget E");
  }
  return sec;
}

// pack_z(e-bar), pack_p(e) and pack_z(e_G-bar)
std::vector<Bytes> error_packings(const ParamSet& ps, const Secret& sec) {
  Derived d = derive(ps);
  std::vector<Bytes> out = {pack(sec.e_bar, d.wz), pack(g_pow(ps, sec.e_bar), d.wp)};
  if (ps.variant == Variant::kRsdpG) out.push_back(pack(sec.e_g_bar, d.wz));
  return out;
}

SecretListener& secret_listener() {
  static SecretListener listener;
  return listener;
}

// TREES

// Truncated tree: heap node of round i, and the inverse.
unsigned leaf_node(const ParamSet& ps, unsigned depth, unsigned round) {
  unsigned q = 1u << depth;
  unsigned c = 2 * ps.t - q;
  if (round < c) return q - 1 + round;
  return q / 2 - 1 + c / 2 + (round - c);
}

std::vector<int> round_of_node(const ParamSet& ps, unsigned depth) {
  std::vector<int> map(2 * ps.t - 1, -1);
  for (unsigned i = 0; i < ps.t; ++i) map[leaf_node(ps, depth, i)] = static_cast<int>(i);
  return map;
}

// Fast tree: first round and size of middle group g.
void fast_group(unsigned t, unsigned g, unsigned& first, unsigned& size) {
  first = 0;
  for (unsigned j = 0; j < g; ++j) first += t / 4 + (j < t % 4 ? 1 : 0);
  size = t / 4 + (g < t % 4 ? 1 : 0);
}

struct CoverNode {
  unsigned node;        // heap node (truncated) or round (fast)
  unsigned first_round;  // leftmost round below it
};

// Cover of the revealed rounds, in left-to-right order.
std::vector<CoverNode> cover(const ParamSet& ps, const std::vector<uint8_t>& chall2) {
  std::vector<CoverNode> result;
  if (ps.tree == TreeShape::kFast) {
    for (unsigned i = 0; i < ps.t; ++i)
      if (chall2[i]) result.push_back({i, i});
    return result;
  }
  unsigned depth = derive(ps).depth;
  std::vector<int> rounds = round_of_node(ps, depth);
  unsigned nodes = 2 * ps.t - 1;
  std::vector<uint8_t> full(nodes, 0);
  for (int j = static_cast<int>(nodes) - 1; j >= 0; --j) {
    if (static_cast<unsigned>(j) >= ps.t - 1)
      full[j] = chall2[rounds[j]];
    else
      full[j] = full[2 * j + 1] && full[2 * j + 2];
  }
  for (unsigned j = 0; j < nodes; ++j) {
    if (!full[j] || (j > 0 && full[(j - 1) / 2])) continue;
    unsigned leaf = j;
    while (leaf < ps.t - 1) leaf = 2 * leaf + 1;
    result.push_back({j, static_cast<unsigned>(rounds[leaf])});
  }
  std::sort(result.begin(), result.end(),
            [](const CoverNode& a, const CoverNode& b) { return a.first_round < b.first_round; });
  return result;
}

// Seed tree of Sign: every node (truncated) or every round seed (fast).
struct SeedTree {
  std::vector<Bytes> node;   // truncated: 2t - 1 nodes
  std::vector<Bytes> round;  // seed[i]
};

SeedTree build_seed_tree(const ParamSet& ps, const Bytes& seed, const Bytes& salt) {
  Derived d = derive(ps);
  SeedTree tree;
  tree.round.resize(ps.t);
  if (ps.tree == TreeShape::kFast) {
    Bytes mids = csprng(ps.lambda, cat({&seed, &salt}), 0, 4 * d.lb);
    for (unsigned g = 0; g < 4; ++g) {
      unsigned first, size;
      fast_group(ps.t, g, first, size);
      Bytes mid = slice(mids, g * d.lb, d.lb);
      Bytes out = csprng(ps.lambda, cat({&mid, &salt}), 1 + g, static_cast<size_t>(size) * d.lb);
      for (unsigned j = 0; j < size; ++j) tree.round[first + j] = slice(out, j * d.lb, d.lb);
    }
    return tree;
  }
  tree.node.resize(2 * ps.t - 1);
  tree.node[0] = seed;
  for (unsigned j = 0; j + 1 < ps.t; ++j) {
    Bytes out = csprng(ps.lambda, cat({&tree.node[j], &salt}), j, 2 * d.lb);
    tree.node[2 * j + 1] = slice(out, 0, d.lb);
    tree.node[2 * j + 2] = slice(out, d.lb, d.lb);
  }
  std::vector<int> rounds = round_of_node(ps, d.depth);
  for (unsigned j = ps.t - 1; j < 2 * ps.t - 1; ++j) tree.round[rounds[j]] = tree.node[j];
  return tree;
}

// Merkle root from a node oracle: known(j) gives a node value when it is a
// cover node, leaves give cmt_0 of their round.
Bytes merkle_root_truncated(const ParamSet& ps, const std::vector<Bytes>& cmt0,
                            const std::map<unsigned, Bytes>& given, std::vector<Bytes>* all) {
  unsigned depth = derive(ps).depth;
  std::vector<int> rounds = round_of_node(ps, depth);
  unsigned nodes = 2 * ps.t - 1;
  std::vector<Bytes> value(nodes);
  for (int j = static_cast<int>(nodes) - 1; j >= 0; --j) {
    auto it = given.find(static_cast<unsigned>(j));
    if (it != given.end())
      value[j] = it->second;
    else if (static_cast<unsigned>(j) >= ps.t - 1)
      value[j] = cmt0[rounds[j]];
    else
      value[j] = hash(ps.lambda, cat({&value[2 * j + 1], &value[2 * j + 2]}), j + 1);
  }
  if (all) *all = value;
  return value[0];
}

Bytes merkle_root_fast(const ParamSet& ps, const std::vector<Bytes>& cmt0) {
  Bytes mids;
  for (unsigned g = 0; g < 4; ++g) {
    unsigned first, size;
    fast_group(ps.t, g, first, size);
    Bytes in;
    for (unsigned j = 0; j < size; ++j) in.insert(in.end(), cmt0[first + j].begin(), cmt0[first + j].end());
    Bytes mid = hash(ps.lambda, in, 2 + g);
    mids.insert(mids.end(), mid.begin(), mid.end());
  }
  return hash(ps.lambda, mids, 1);
}

// Round i of CSPRNG_{2t-1+i}(seed[i] || salt): e'-bar (or e'_G-bar) and u'.
void round_randomness(const ParamSet& ps, const Bytes& seed_i, const Bytes& salt, unsigned i,
                      Vec& e_prime, Vec& u_prime) {
  Derived d = derive(ps);
  Bytes out = csprng(ps.lambda, cat({&seed_i, &salt}), 2 * ps.t - 1 + i,
                     static_cast<size_t>(ps.budget.eround) + ps.budget.uround);
  e_prime = sample_part(out, 0, ps.budget.eround, d.nv, d.wz, 0, ps.z - 1, "budget EROUND");
  u_prime = sample_part(out, ps.budget.eround, ps.budget.uround, ps.n, d.wp, 0, ps.p - 1,
                        "budget UROUND");
}

Vec response_y(const ParamSet& ps, const Matrices& mat, const Vec& u_prime, const Vec& e_prime,
               uint32_t c) {
  Vec e_full = ps.variant == Variant::kRsdpG ? mul_m(ps, mat, e_prime) : e_prime;
  Vec ge = g_pow(ps, e_full);
  Vec y(ps.n);
  for (unsigned j = 0; j < ps.n; ++j) y[j] = static_cast<uint32_t>((u_prime[j] + static_cast<uint64_t>(c) * ge[j]) % ps.p);
  return y;
}

struct Challenges {
  Bytes dig_chall1;
  Vec chall1;
  std::vector<uint8_t> chall2;
};

Bytes chall1_digest(const ParamSet& ps, const Bytes& msg, const Bytes& dig_cmt, const Bytes& salt) {
  Bytes dig_msg = hash(ps.lambda, msg, 0);
  return hash(ps.lambda, cat({&dig_msg, &dig_cmt, &salt}), 0);
}

Vec chall1_vector(const ParamSet& ps, const Bytes& dig_chall1) {
  Derived d = derive(ps);
  Bytes out = csprng(ps.lambda, dig_chall1, 3 * ps.t - 1, ps.budget.c1);
  return sample_part(out, 0, ps.budget.c1, ps.t, d.wp, 1, ps.p - 1, "budget C1");
}

std::vector<uint8_t> chall2_vector(const ParamSet& ps, const Bytes& dig_chall2) {
  Bytes out = csprng(ps.lambda, dig_chall2, 3 * ps.t, ps.budget.c2);
  return sample_chall2(out, ps.t, ps.w);
}

unsigned ceil_div(unsigned a, unsigned b) { return (a + b - 1) / b; }

}  // namespace

void set_secret_listener(SecretListener listener) { secret_listener() = std::move(listener); }

// PARAMETERS

unsigned bit_length(uint32_t x) {
  unsigned bits = 0;
  while (x) {
    ++bits;
    x >>= 1;
  }
  return bits;
}

Derived derive(const ParamSet& ps) {
  Derived d{};
  d.lb = ps.lambda / 8;
  d.wp = bit_length(ps.p - 1);
  d.wz = bit_length(ps.z - 1);
  d.nv = ps.variant == Variant::kRsdp ? ps.n : ps.m;
  d.depth = 0;
  while ((1u << d.depth) < ps.t) ++d.depth;
  d.y_bytes = ceil_div(ps.n * d.wp, 8);
  d.v_bytes = ceil_div(d.nv * d.wz, 8);
  d.s_bytes = ceil_div((ps.n - ps.k) * d.wp, 8);
  d.resp_bytes = d.y_bytes + d.v_bytes + 2 * d.lb;
  d.nodes_max = ps.tree == TreeShape::kFast ? ps.w : std::min(ps.w, (ps.t - ps.w) * d.depth);
  d.sig_bytes = 6 * d.lb + (ps.t - ps.w) * d.resp_bytes + 3 * d.lb * d.nodes_max;
  d.pk_bytes = 2 * d.lb + d.s_bytes;
  return d;
}

Budgets default_budgets(const ParamSet& ps) {
  Derived d = derive(ps);
  auto rule = [](uint64_t bits) { return static_cast<unsigned>((2 * bits + 7) / 8 + 16); };
  Budgets b;
  b.v = rule(static_cast<uint64_t>(ps.k) * (ps.n - ps.k) * d.wp);
  b.w = ps.variant == Variant::kRsdpG ? rule(static_cast<uint64_t>(ps.m) * (ps.n - ps.m) * d.wz) : 0;
  b.e = rule(static_cast<uint64_t>(d.nv) * d.wz);
  b.eround = b.e;
  b.uround = rule(static_cast<uint64_t>(ps.n) * d.wp);
  b.c1 = rule(static_cast<uint64_t>(ps.t) * d.wp);
  uint64_t c2_bits = 0;
  for (unsigned i = 1; i < ps.t; ++i) c2_bits += bit_length(i);
  b.c2 = rule(c2_bits);
  return b;
}

ParamSet make_set(const std::string& name, Variant variant, TreeShape tree, unsigned lambda,
                  unsigned p, unsigned z, unsigned g, unsigned n, unsigned k, unsigned m,
                  unsigned t, unsigned w) {
  ParamSet ps;
  ps.name = name;
  ps.variant = variant;
  ps.tree = tree;
  ps.lambda = lambda;
  ps.p = p;
  ps.z = z;
  ps.g = g;
  ps.n = n;
  ps.k = k;
  ps.m = variant == Variant::kRsdpG ? m : 0;
  ps.t = t;
  ps.w = w;
  ps.budget = default_budgets(ps);
  return ps;
}

// TEST INPUTS

#ifndef CEL_CASES_DIR
#error "CEL_CASES_DIR must name the tests/cases folder of the repository"
#endif

std::string case_path(const std::string& file) { return std::string(CEL_CASES_DIR) + "/" + file; }

namespace {

struct CaseFile {
  std::string path;
  std::ifstream in;
  unsigned line_number = 0;

  explicit CaseFile(const std::string& file) : path(case_path(file)), in(path) {
    if (!in) throw std::runtime_error("cannot open test input file " + path);
  }
  [[noreturn]] void fail(const std::string& what) const {
    throw std::runtime_error(path + ":" + std::to_string(line_number) + ": " + what);
  }
  // next line without its comment, false at the end
  bool next(std::string& line) {
    if (!std::getline(in, line)) return false;
    ++line_number;
    size_t hash_mark = line.find('#');
    if (hash_mark != std::string::npos) line.erase(hash_mark);
    while (!line.empty() && std::isspace(static_cast<unsigned char>(line.back()))) line.pop_back();
    return true;
  }
};

unsigned parse_number(const CaseFile& file, const std::string& text) {
  if (text.empty() || text.size() > 6 || text.find_first_not_of("0123456789") != std::string::npos)
    file.fail("not a number: '" + text + "'");
  return static_cast<unsigned>(std::stoul(text));
}

std::vector<ParamSet> read_sets() {
  CaseFile file("param_sets.txt");
  std::vector<ParamSet> sets;
  std::string line;
  while (file.next(line)) {
    std::istringstream fields(line);
    std::vector<std::string> f;
    for (std::string word; fields >> word;) f.push_back(word);
    if (f.empty()) continue;
    if (f.size() != 12) file.fail("expected 12 columns, found " + std::to_string(f.size()));
    Variant variant = f[1] == "rsdp" ? Variant::kRsdp : Variant::kRsdpG;
    if (f[1] != "rsdp" && f[1] != "rsdp-g") file.fail("variant must be rsdp or rsdp-g");
    TreeShape tree = f[2] == "truncated" ? TreeShape::kTruncated : TreeShape::kFast;
    if (f[2] != "truncated" && f[2] != "fast") file.fail("tree must be truncated or fast");
    if ((variant == Variant::kRsdp) != (f[9] == "-")) file.fail("m is '-' exactly for rsdp");
    unsigned m = variant == Variant::kRsdp ? 0 : parse_number(file, f[9]);
    for (const ParamSet& other : sets)
      if (other.name == f[0]) file.fail("set " + f[0] + " listed twice");
    sets.push_back(make_set(f[0], variant, tree, parse_number(file, f[3]), parse_number(file, f[4]),
                            parse_number(file, f[5]), parse_number(file, f[6]), parse_number(file, f[7]),
                            parse_number(file, f[8]), m, parse_number(file, f[10]), parse_number(file, f[11])));
  }
  if (sets.empty()) file.fail("no parameter set listed");
  return sets;
}

// name = value, where a value is hex digits or a double-quoted ASCII string and
// indented lines continue the value above
std::map<std::string, Bytes> read_inputs() {
  CaseFile file("test_inputs.txt");
  std::map<std::string, Bytes> inputs;
  std::string line, current;
  auto add = [&](const std::string& text) {
    Bytes& value = inputs[current];
    if (text.size() >= 2 && text.front() == '"' && text.back() == '"') {
      value.insert(value.end(), text.begin() + 1, text.end() - 1);
      return;
    }
    if (text.empty() || text.size() % 2 || text.find_first_not_of("0123456789abcdefABCDEF") != std::string::npos)
      file.fail("value of " + current + " is neither hex bytes nor a quoted string");
    Bytes bytes = from_hex(text);
    value.insert(value.end(), bytes.begin(), bytes.end());
  };
  while (file.next(line)) {
    if (line.empty()) continue;
    if (std::isspace(static_cast<unsigned char>(line[0]))) {
      if (current.empty()) file.fail("continuation line with no value above");
      add(line.substr(line.find_first_not_of(" \t")));
      continue;
    }
    size_t equals = line.find(" = ");
    if (equals == std::string::npos) file.fail("expected 'name = value'");
    current = line.substr(0, equals);
    if (current.find_first_of(" \t") != std::string::npos) file.fail("name with a space: '" + current + "'");
    if (inputs.count(current)) file.fail(current + " listed twice");
    add(line.substr(equals + 3));
  }
  return inputs;
}

}  // namespace

const std::vector<ParamSet>& test_sets() {
  static const std::vector<ParamSet> sets = read_sets();
  return sets;
}

const Bytes& test_input(const std::string& name) {
  static const std::map<std::string, Bytes> inputs = read_inputs();
  auto it = inputs.find(name);
  if (it == inputs.end()) throw std::invalid_argument("no test input " + name + " in " + case_path("test_inputs.txt"));
  return it->second;
}

const ParamSet& test_set(const std::string& name) {
  for (const ParamSet& ps : test_sets())
    if (ps.name == name) return ps;
  throw std::invalid_argument("unknown parameter set " + name);
}

std::vector<std::string> small_set_names() {
  return {"tiny-r-t128", "tiny-g-f128", "small-r-f192", "small-g-t192", "small-r-t256", "small-g-f256"};
}

LoadResult check_load(const ParamSet& ps) {
  bool g_variant = ps.variant == Variant::kRsdpG;
  bool ok = (ps.lambda == 128 || ps.lambda == 192 || ps.lambda == 256);
  ok = ok && ps.p >= 3 && ps.p <= 1021;
  ok = ok && ps.z >= 3 && ps.z < ps.p && (ps.p - 1) % ps.z == 0;
  ok = ok && ps.g >= 2 && ps.g < ps.p;
  ok = ok && ps.n >= 2 && ps.n <= 256;
  ok = ok && ps.k >= 1 && ps.k < ps.n;
  ok = ok && (!g_variant || (ps.m >= 1 && ps.m < ps.n));
  unsigned t_min = ps.tree == TreeShape::kFast ? 4 : 2;
  ok = ok && ps.t >= t_min && ps.t <= 1024;
  ok = ok && ps.w >= 1 && ps.w < ps.t;
  const Budgets& b = ps.budget;
  for (unsigned v : {b.v, b.e, b.eround, b.uround, b.c1, b.c2}) ok = ok && v >= 1 && v <= 65535;
  if (g_variant) ok = ok && b.w >= 1 && b.w <= 65535;
  if (!ok) return LoadResult::kRange;
  if (pow_mod(ps.g, ps.z, ps.p) != 1) return LoadResult::kOrder;
  for (unsigned x = 1; x < ps.z; ++x)
    if (pow_mod(ps.g, x, ps.p) == 1) return LoadResult::kOrder;
  return LoadResult::kOk;
}

const char* status_name(Status s) {
  static const char* names[] = {"OK", "INVALID", "FAULT", "ABORTED", "BUS_ERROR", "BAD_JOB", "KEY_POLICY", "NO_PRESIGN", "NO_ENTROPY"};
  unsigned v = static_cast<unsigned>(s);
  return v < 9 ? names[v] : "UNKNOWN";
}

// SHAKE

Bytes shake(unsigned lambda, const Bytes& input, size_t out_len) {
  std::unique_ptr<EVP_MD_CTX, decltype(&EVP_MD_CTX_free)> ctx(EVP_MD_CTX_new(), EVP_MD_CTX_free);
  const EVP_MD* md = lambda == 128 ? EVP_shake128() : EVP_shake256();
  Bytes out(out_len);
  if (!ctx || EVP_DigestInit_ex(ctx.get(), md, nullptr) != 1 ||
      EVP_DigestUpdate(ctx.get(), input.data(), input.size()) != 1 ||
      (out_len && EVP_DigestFinalXOF(ctx.get(), out.data(), out_len) != 1))
    throw std::runtime_error("libcrypto SHAKE failed");
  return out;
}

// CSPRNG_i(x) = SHAKE(x || u16(i)) and Hash_i(x) = SHAKE(x || u16(2^15 + i)),
// the domain separation of the reference paper's Section 2.2.
Bytes csprng(unsigned lambda, const Bytes& input, unsigned i, size_t out_len) {
  Bytes ds = u16(i);
  return shake(lambda, cat({&input, &ds}), out_len);
}

Bytes hash(unsigned lambda, const Bytes& input, unsigned i) {
  Bytes ds = u16(0x8000u + i);
  return shake(lambda, cat({&input, &ds}), lambda / 4);
}

Bytes pack(const Vec& elements, unsigned width) {
  Bytes out((elements.size() * width + 7) / 8, 0);
  for (size_t j = 0; j < elements.size(); ++j) set_element(out, 0, static_cast<unsigned>(j), width, elements[j]);
  return out;
}

Vec sample_range(const Bytes& stream, unsigned count, unsigned width, uint32_t low, uint32_t high) {
  return sample_part(stream, 0, stream.size(), count, width, low, high, "budget");
}

std::vector<uint8_t> sample_chall2(const Bytes& stream, unsigned t, unsigned w) {
  std::vector<uint8_t> bits(t, 0);
  for (unsigned i = 0; i < w; ++i) bits[i] = 1;
  BitReader reader(stream, 0, stream.size());
  for (unsigned i = t - 1; i >= 1; --i) {
    unsigned width = bit_length(i);
    uint32_t r;
    do {
      if (!reader.next(width, r)) throw BudgetFault("budget C2");
    } while (r > i);
    std::swap(bits[i], bits[r]);
  }
  return bits;
}

// KEYGEN (reference paper Section 2.2, Algorithm 1)

Key keygen_expanded(const ParamSet& ps, const Bytes& seed_e, const Bytes& seed_pk) {
  Derived d = derive(ps);
  Matrices mat = expand_public(ps, seed_pk);
  Secret sec = expand_secret(ps, mat, seed_e);
  Key key;
  key.seed_e = seed_e;
  key.seed_pk = seed_pk;
  key.s = mul_ht(ps, mat, g_pow(ps, sec.e_bar));
  Bytes packed = pack(key.s, d.wp);
  key.pk = cat({&seed_pk, &packed});
  if (secret_listener()) {
    std::string tag = " of key " + hex(slice(seed_pk, 0, 4));
    secret_listener()(SecretKind::kSeed, "seed_e" + tag, seed_e);
    for (const Bytes& e : error_packings(ps, sec)) secret_listener()(SecretKind::kErrorVector, "packed e" + tag, e);
  }
  return key;
}

std::vector<Bytes> packed_errors(const ParamSet& ps, const Key& key) {
  Matrices mat = expand_public(ps, key.seed_pk);
  return error_packings(ps, expand_secret(ps, mat, key.seed_e));
}

Key keygen(const ParamSet& ps, const Bytes& seed_sk) {
  Derived d = derive(ps);
  if (seed_sk.size() != 2 * d.lb) throw std::invalid_argument("seed_sk length");
  Bytes expanded = csprng(ps.lambda, seed_sk, 3 * ps.t + 1, 4 * d.lb);
  Key key = keygen_expanded(ps, slice(expanded, 0, 2 * d.lb), slice(expanded, 2 * d.lb, 2 * d.lb));
  key.seed_sk = seed_sk;
  if (secret_listener()) secret_listener()(SecretKind::kSeed, "seed_sk of key " + hex(slice(key.seed_pk, 0, 4)), seed_sk);
  return key;
}

// SIGN (reference paper Section 2.2, Algorithm 2)

struct Commitment {
  Key key;
  Bytes salt;
  Matrices mat;
  Secret sec;
  SeedTree seeds;
  std::vector<Vec> e_prime, u_prime, v;
  std::vector<Bytes> cmt0, cmt1, merkle;
  Bytes dig_cmt;
};

std::shared_ptr<const Commitment> sign_commit(const ParamSet& ps, const Key& key, const Bytes& seed,
                                              const Bytes& salt) {
  Derived d = derive(ps);
  if (seed.size() != d.lb || salt.size() != 2 * d.lb) throw std::invalid_argument("seed or salt length");
  bool g_variant = ps.variant == Variant::kRsdpG;
  auto c = std::make_shared<Commitment>();
  c->key = key;
  c->salt = salt;
  c->mat = expand_public(ps, key.seed_pk);
  c->sec = expand_secret(ps, c->mat, key.seed_e);
  c->seeds = build_seed_tree(ps, seed, salt);
  if (ps.tree == TreeShape::kFast) {
    // root and middle nodes ahead of the round seeds
    Bytes mids = csprng(ps.lambda, cat({&seed, &salt}), 0, 4 * d.lb);
    c->seeds.node = {seed};
    for (unsigned g = 0; g < 4; ++g) c->seeds.node.push_back(slice(mids, g * d.lb, d.lb));
    c->seeds.node.insert(c->seeds.node.end(), c->seeds.round.begin(), c->seeds.round.end());
  }

  // commitments
  c->e_prime.resize(ps.t);
  c->u_prime.resize(ps.t);
  c->v.resize(ps.t);
  c->cmt0.resize(ps.t);
  c->cmt1.resize(ps.t);
  for (unsigned i = 0; i < ps.t; ++i) {
    round_randomness(ps, c->seeds.round[i], salt, i, c->e_prime[i], c->u_prime[i]);
    Vec e_prime_full = g_variant ? mul_m(ps, c->mat, c->e_prime[i]) : c->e_prime[i];
    Vec v_bar(ps.n);
    for (unsigned j = 0; j < ps.n; ++j) v_bar[j] = (c->sec.e_bar[j] + ps.z - e_prime_full[j]) % ps.z;
    if (g_variant) {
      c->v[i].resize(ps.m);
      for (unsigned j = 0; j < ps.m; ++j) c->v[i][j] = (c->sec.e_g_bar[j] + ps.z - c->e_prime[i][j]) % ps.z;
    } else {
      c->v[i] = v_bar;
    }
    Vec gv = g_pow(ps, v_bar);
    Vec u(ps.n);
    for (unsigned j = 0; j < ps.n; ++j)
      u[j] = static_cast<uint32_t>(static_cast<uint64_t>(gv[j]) * c->u_prime[i][j] % ps.p);
    Bytes s_packed = pack(mul_ht(ps, c->mat, u), d.wp);
    Bytes v_packed = pack(c->v[i], d.wz);
    c->cmt0[i] = hash(ps.lambda, cat({&s_packed, &v_packed, &salt}), 2 * ps.t - 1 + i);
    c->cmt1[i] = hash(ps.lambda, cat({&c->seeds.round[i], &salt}), 2 * ps.t - 1 + i);
  }

  Bytes dig_cmt0 = ps.tree == TreeShape::kFast ? merkle_root_fast(ps, c->cmt0)
                                                : merkle_root_truncated(ps, c->cmt0, {}, &c->merkle);
  Bytes all_cmt1;
  for (const Bytes& cmt : c->cmt1) all_cmt1.insert(all_cmt1.end(), cmt.begin(), cmt.end());
  Bytes dig_cmt1 = hash(ps.lambda, all_cmt1, 0);
  c->dig_cmt = hash(ps.lambda, cat({&dig_cmt0, &dig_cmt1}), 0);
  return c;
}

SignTrace sign_finish(const ParamSet& ps, const Commitment& c, const Bytes& msg, bool chall2_only) {
  Derived d = derive(ps);
  SignTrace trace;
  trace.salt = c.salt;
  trace.dig_cmt = c.dig_cmt;

  // first challenge and responses
  trace.dig_chall1 = chall1_digest(ps, msg, c.dig_cmt, c.salt);
  trace.chall1 = chall1_vector(ps, trace.dig_chall1);
  std::vector<Vec> y(ps.t);
  Bytes y_all;
  for (unsigned i = 0; i < ps.t; ++i) {
    y[i] = response_y(ps, c.mat, c.u_prime[i], c.e_prime[i], trace.chall1[i]);
    Bytes packed = pack(y[i], d.wp);
    y_all.insert(y_all.end(), packed.begin(), packed.end());
  }
  trace.dig_chall2 = hash(ps.lambda, cat({&y_all, &trace.dig_chall1}), 0);
  trace.chall2 = chall2_vector(ps, trace.dig_chall2);
  if (chall2_only) return trace;

  // signature
  Bytes sig = cat({&c.salt, &c.dig_cmt, &trace.dig_chall2});
  std::vector<CoverNode> nodes = cover(ps, trace.chall2);
  size_t next_node = 0;
  for (unsigned i = 0; i < ps.t; ++i) {
    if (!trace.chall2[i]) {
      Bytes py = pack(y[i], d.wp);
      Bytes pv = pack(c.v[i], d.wz);
      Bytes body = cat({&py, &pv, &c.cmt1[i]});
      sig.insert(sig.end(), body.begin(), body.end());
    } else if (next_node < nodes.size() && nodes[next_node].first_round == i) {
      const CoverNode& cn = nodes[next_node++];
      const Bytes& seed_node = ps.tree == TreeShape::kFast ? c.seeds.round[cn.node] : c.seeds.node[cn.node];
      const Bytes& merkle_node = ps.tree == TreeShape::kFast ? c.cmt0[cn.node] : c.merkle[cn.node];
      sig.insert(sig.end(), seed_node.begin(), seed_node.end());
      sig.insert(sig.end(), merkle_node.begin(), merkle_node.end());
    }
  }
  if (sig.size() > d.sig_bytes) throw std::logic_error("signature body past sig_bytes");
  sig.resize(d.sig_bytes, 0);
  trace.sig = sig;

  // seed-tree nodes and the ones the path gives away
  trace.seed_node = c.seeds.node;
  trace.round_seed = c.seeds.round;
  trace.cmt0 = c.cmt0;
  trace.cmt1 = c.cmt1;
  trace.revealed.assign(trace.seed_node.size(), 0);
  if (ps.tree == TreeShape::kFast) {
    for (unsigned i = 0; i < ps.t; ++i) trace.revealed[5 + i] = trace.chall2[i];
  } else {
    std::vector<int> rounds = round_of_node(ps, d.depth);
    for (int j = static_cast<int>(trace.seed_node.size()) - 1; j >= 0; --j) {
      if (static_cast<unsigned>(j) >= ps.t - 1)
        trace.revealed[j] = trace.chall2[rounds[j]];
      else
        trace.revealed[j] = trace.revealed[2 * j + 1] && trace.revealed[2 * j + 2];
    }
  }
  if (secret_listener()) {
    std::string tag = hex(slice(c.salt, 0, 4));
    for (size_t j = 0; j < trace.seed_node.size(); ++j)
      secret_listener()(trace.revealed[j] ? SecretKind::kRevealedNode : SecretKind::kTreeNode,
                        "seed-tree node " + std::to_string(j) + " of salt " + tag, trace.seed_node[j]);
  }
  return trace;
}

SignTrace sign_trace(const ParamSet& ps, const Key& key, const Bytes& seed, const Bytes& salt, const Bytes& msg) {
  return sign_finish(ps, *sign_commit(ps, key, seed, salt), msg);
}

Bytes sign(const ParamSet& ps, const Key& key, const Bytes& seed, const Bytes& salt, const Bytes& msg) {
  return sign_trace(ps, key, seed, salt, msg).sig;
}

// VERIFY (reference paper Section 2.2, Algorithm 3)

Status check_public_key(const ParamSet& ps, const Bytes& pk) {
  Derived d = derive(ps);
  if (pk.size() != d.pk_bytes) return Status::kInvalid;
  Vec s;
  return unpack_checked(pk, 2 * d.lb, ps.n - ps.k, d.wp, ps.p, s) ? Status::kOk : Status::kInvalid;
}

Status verify(const ParamSet& ps, const Bytes& pk, const Bytes& msg, const Bytes& sig) {
  Derived d = derive(ps);
  if (sig.size() != d.sig_bytes) return Status::kInvalid;
  if (check_public_key(ps, pk) != Status::kOk) return Status::kInvalid;
  bool g_variant = ps.variant == Variant::kRsdpG;
  size_t digest = 2 * d.lb;
  Bytes seed_pk = slice(pk, 0, digest);
  Vec s;
  unpack_checked(pk, digest, ps.n - ps.k, d.wp, ps.p, s);
  Bytes salt = slice(sig, 0, digest);
  Bytes dig_cmt = slice(sig, digest, digest);
  Bytes dig_chall2 = slice(sig, 2 * digest, digest);

  try {
    Matrices mat = expand_public(ps, seed_pk);
    Bytes dig_chall1 = chall1_digest(ps, msg, dig_cmt, salt);
    Vec chall1 = chall1_vector(ps, dig_chall1);
    std::vector<uint8_t> chall2 = chall2_vector(ps, dig_chall2);
    std::vector<CoverNode> nodes = cover(ps, chall2);

    // parse the body
    bool well_formed = true;
    std::vector<Vec> y(ps.t), v(ps.t);
    std::vector<Bytes> cmt1(ps.t), cmt0(ps.t);
    std::vector<Bytes> node_seed(nodes.size()), node_merkle(nodes.size());
    size_t pos = 3 * digest;
    size_t next_node = 0;
    for (unsigned i = 0; i < ps.t; ++i) {
      if (!chall2[i]) {
        well_formed &= unpack_checked(sig, pos, ps.n, d.wp, ps.p, y[i]);
        pos += d.y_bytes;
        well_formed &= unpack_checked(sig, pos, d.nv, d.wz, ps.z, v[i]);
        pos += d.v_bytes;
        cmt1[i] = slice(sig, pos, digest);
        pos += digest;
      } else if (next_node < nodes.size() && nodes[next_node].first_round == i) {
        node_seed[next_node] = slice(sig, pos, d.lb);
        node_merkle[next_node] = slice(sig, pos + d.lb, digest);
        pos += 3 * d.lb;
        ++next_node;
      }
    }
    for (; pos < sig.size(); ++pos) well_formed &= sig[pos] == 0;
    if (!well_formed) return Status::kInvalid;

    // seeds of revealed rounds
    std::vector<Bytes> round_seed(ps.t);
    std::map<unsigned, Bytes> given_merkle;
    if (ps.tree == TreeShape::kFast) {
      for (size_t c = 0; c < nodes.size(); ++c) {
        round_seed[nodes[c].node] = node_seed[c];
        cmt0[nodes[c].node] = node_merkle[c];
      }
    } else {
      std::vector<int> rounds = round_of_node(ps, d.depth);
      for (size_t c = 0; c < nodes.size(); ++c) {
        given_merkle[nodes[c].node] = node_merkle[c];
        std::vector<std::pair<unsigned, Bytes>> stack{{nodes[c].node, node_seed[c]}};
        while (!stack.empty()) {
          auto [j, value] = stack.back();
          stack.pop_back();
          if (j >= ps.t - 1) {
            round_seed[rounds[j]] = value;
            continue;
          }
          Bytes out = csprng(ps.lambda, cat({&value, &salt}), j, 2 * d.lb);
          stack.push_back({2 * j + 2, slice(out, d.lb, d.lb)});
          stack.push_back({2 * j + 1, slice(out, 0, d.lb)});
        }
      }
    }

    // rounds
    Bytes y_all;
    for (unsigned i = 0; i < ps.t; ++i) {
      if (chall2[i]) {
        Vec e_prime, u_prime;
        round_randomness(ps, round_seed[i], salt, i, e_prime, u_prime);
        y[i] = response_y(ps, mat, u_prime, e_prime, chall1[i]);
        cmt1[i] = hash(ps.lambda, cat({&round_seed[i], &salt}), 2 * ps.t - 1 + i);
      } else {
        Vec v_bar = g_variant ? mul_m(ps, mat, v[i]) : v[i];
        Vec gv = g_pow(ps, v_bar);
        Vec x(ps.n);
        for (unsigned j = 0; j < ps.n; ++j) x[j] = static_cast<uint32_t>(static_cast<uint64_t>(gv[j]) * y[i][j] % ps.p);
        Vec s_prime = mul_ht(ps, mat, x);
        for (unsigned c = 0; c < ps.n - ps.k; ++c)
          s_prime[c] = static_cast<uint32_t>((s_prime[c] + static_cast<uint64_t>(ps.p - chall1[i]) * s[c]) % ps.p);
        Bytes s_packed = pack(s_prime, d.wp);
        Bytes v_packed = pack(v[i], d.wz);
        cmt0[i] = hash(ps.lambda, cat({&s_packed, &v_packed, &salt}), 2 * ps.t - 1 + i);
      }
      Bytes packed = pack(y[i], d.wp);
      y_all.insert(y_all.end(), packed.begin(), packed.end());
    }

    Bytes dig_cmt0 = ps.tree == TreeShape::kFast ? merkle_root_fast(ps, cmt0)
                                                  : merkle_root_truncated(ps, cmt0, given_merkle, nullptr);
    Bytes all_cmt1;
    for (const Bytes& c : cmt1) all_cmt1.insert(all_cmt1.end(), c.begin(), c.end());
    Bytes dig_cmt1 = hash(ps.lambda, all_cmt1, 0);
    Bytes calc_cmt = hash(ps.lambda, cat({&dig_cmt0, &dig_cmt1}), 0);
    Bytes calc_chall2 = hash(ps.lambda, cat({&y_all, &dig_chall1}), 0);
    return calc_cmt == dig_cmt && calc_chall2 == dig_chall2 ? Status::kOk : Status::kInvalid;
  } catch (const BudgetFault&) {
    return Status::kFault;
  }
}

// LAYOUT

const char* field_name(FieldKind kind) {
  switch (kind) {
    case FieldKind::kSalt: return "salt";
    case FieldKind::kDigCmt: return "dig_cmt";
    case FieldKind::kDigChall2: return "dig_chall2";
    case FieldKind::kY: return "y";
    case FieldKind::kV: return "v";
    case FieldKind::kCmt1: return "cmt_1";
    case FieldKind::kSeedNode: return "seed_node";
    case FieldKind::kMerkleNode: return "merkle_node";
    case FieldKind::kTail: return "tail";
  }
  return "?";
}

std::vector<Field> layout(const ParamSet& ps, const Bytes& sig) {
  Derived d = derive(ps);
  size_t digest = 2 * d.lb;
  std::vector<Field> fields = {{FieldKind::kSalt, 0, digest, 0},
                               {FieldKind::kDigCmt, digest, digest, 0},
                               {FieldKind::kDigChall2, 2 * digest, digest, 0}};
  std::vector<uint8_t> chall2 = chall2_vector(ps, slice(sig, 2 * digest, digest));
  std::vector<CoverNode> nodes = cover(ps, chall2);
  size_t pos = 3 * digest;
  size_t next_node = 0;
  for (unsigned i = 0; i < ps.t; ++i) {
    if (!chall2[i]) {
      fields.push_back({FieldKind::kY, pos, d.y_bytes, i});
      fields.push_back({FieldKind::kV, pos + d.y_bytes, d.v_bytes, i});
      fields.push_back({FieldKind::kCmt1, pos + d.y_bytes + d.v_bytes, digest, i});
      pos += d.resp_bytes;
    } else if (next_node < nodes.size() && nodes[next_node].first_round == i) {
      fields.push_back({FieldKind::kSeedNode, pos, d.lb, i});
      fields.push_back({FieldKind::kMerkleNode, pos + d.lb, digest, i});
      pos += 3 * d.lb;
      ++next_node;
    }
  }
  if (pos < d.sig_bytes) fields.push_back({FieldKind::kTail, pos, d.sig_bytes - pos, ps.t});
  return fields;
}

// MUTATIONS

void flip_bit(Bytes& sig, size_t byte, unsigned bit) { sig.at(byte) ^= static_cast<uint8_t>(1u << bit); }

void set_element(Bytes& b, size_t offset, unsigned index, unsigned width, uint32_t value) {
  size_t bit = 8 * offset + static_cast<size_t>(index) * width;
  for (unsigned j = 0; j < width; ++j, ++bit) {
    uint8_t mask = static_cast<uint8_t>(1u << (bit % 8));
    if ((value >> j) & 1u)
      b.at(bit / 8) |= mask;
    else
      b.at(bit / 8) &= static_cast<uint8_t>(~mask);
  }
}

uint32_t get_element(const Bytes& b, size_t offset, unsigned index, unsigned width) {
  size_t bit = 8 * offset + static_cast<size_t>(index) * width;
  uint32_t value = 0;
  for (unsigned j = 0; j < width; ++j, ++bit) value |= static_cast<uint32_t>((b.at(bit / 8) >> (bit % 8)) & 1u) << j;
  return value;
}

std::vector<Mutant> mutants(const ParamSet& ps, const Bytes& sig, uint64_t seed) {
  Derived d = derive(ps);
  std::mt19937_64 rng(seed);
  auto pick = [&](size_t n) { return static_cast<size_t>(rng() % n); };
  std::vector<Field> fields = layout(ps, sig);
  std::vector<Mutant> out;
  auto first_of = [&](FieldKind kind) -> const Field* {
    std::vector<const Field*> all;
    for (const Field& f : fields)
      if (f.kind == kind) all.push_back(&f);
    return all.empty() ? nullptr : all[pick(all.size())];
  };
  auto flip_in = [&](FieldKind kind) {
    const Field* f = first_of(kind);
    if (!f) return;
    Mutant mu{std::string("flip ") + field_name(kind), sig};
    flip_bit(mu.sig, f->offset + pick(f->length), static_cast<unsigned>(pick(8)));
    out.push_back(mu);
  };

  // header, body and node fields
  for (FieldKind kind : {FieldKind::kSalt, FieldKind::kDigCmt, FieldKind::kDigChall2, FieldKind::kY,
                         FieldKind::kV, FieldKind::kCmt1, FieldKind::kSeedNode, FieldKind::kMerkleNode})
    flip_in(kind);

  // out-of-range entries
  if (const Field* f = first_of(FieldKind::kY)) {
    Mutant mu{"y entry equal to p", sig};
    set_element(mu.sig, f->offset, static_cast<unsigned>(pick(ps.n)), d.wp, ps.p);
    out.push_back(mu);
  }
  if (const Field* f = first_of(FieldKind::kV)) {
    Mutant mu{"v entry equal to z", sig};
    set_element(mu.sig, f->offset, static_cast<unsigned>(pick(d.nv)), d.wz, ps.z);
    out.push_back(mu);
  }

  // padding bits of packed vectors
  if (const Field* f = first_of(FieldKind::kY); f && ps.n * d.wp < 8 * d.y_bytes) {
    Mutant mu{"y padding bit", sig};
    size_t bit = ps.n * d.wp + pick(8 * d.y_bytes - ps.n * d.wp);
    flip_bit(mu.sig, f->offset + bit / 8, bit % 8);
    out.push_back(mu);
  }
  if (const Field* f = first_of(FieldKind::kV); f && d.nv * d.wz < 8 * d.v_bytes) {
    Mutant mu{"v padding bit", sig};
    size_t bit = d.nv * d.wz + pick(8 * d.v_bytes - d.nv * d.wz);
    flip_bit(mu.sig, f->offset + bit / 8, bit % 8);
    out.push_back(mu);
  }

  // tail padding
  if (const Field* f = first_of(FieldKind::kTail)) {
    Mutant mu{"tail padding byte", sig};
    mu.sig[f->offset + pick(f->length)] = static_cast<uint8_t>(1u + pick(255));
    out.push_back(mu);
    Mutant last{"last tail byte", sig};
    last.sig.back() = 0x80;
    out.push_back(last);
  }

  // length
  Mutant shorter{"truncated by one byte", sig};
  shorter.sig.pop_back();
  out.push_back(shorter);
  Mutant longer{"extended by one zero byte", sig};
  longer.sig.push_back(0);
  out.push_back(longer);
  return out;
}

std::vector<Mutant> bad_public_keys(const ParamSet& ps, const Bytes& pk) {
  Derived d = derive(ps);
  std::vector<Mutant> out;
  Mutant range{"s entry equal to p", pk};
  set_element(range.sig, 2 * d.lb, 0, d.wp, ps.p);
  out.push_back(range);
  unsigned used = (ps.n - ps.k) * d.wp;
  if (used < 8 * d.s_bytes) {
    Mutant pad{"s padding bit", pk};
    flip_bit(pad.sig, 2 * d.lb + (8 * d.s_bytes - 1) / 8, 7);
    out.push_back(pad);
  }
  return out;
}

std::string hex(const Bytes& b) {
  static const char* digits = "0123456789abcdef";
  std::string s;
  for (uint8_t v : b) {
    s.push_back(digits[v >> 4]);
    s.push_back(digits[v & 15]);
  }
  return s;
}

Bytes from_hex(const std::string& s) {
  Bytes out;
  for (size_t j = 0; j + 1 < s.size(); j += 2) out.push_back(static_cast<uint8_t>(std::stoul(s.substr(j, 2), nullptr, 16)));
  return out;
}

Bytes test_bytes(uint64_t seed, size_t len) {
  std::mt19937_64 rng(seed * 0x9E3779B97F4A7C15ull + 1);
  Bytes out(len);
  for (uint8_t& v : out) v = static_cast<uint8_t>(rng());
  return out;
}

}  // namespace cel
