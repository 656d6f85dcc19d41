// Tree reference for the cel_tree testbench: full seed and Merkle trees built
// from the interface specification, and a sponge for the tree's own commands.
#include <openssl/evp.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_T 1024
#define MAX_NODES (2 * MAX_T - 1)
#define MAX_LB 32
#define SPONGE_BYTES (1 << 17)

// SHAKE

static void shake(int shake256, const uint8_t *in, size_t inlen, uint8_t *out, size_t outlen) {
  EVP_MD_CTX *ctx = EVP_MD_CTX_new();
  if (!ctx || !EVP_DigestInit_ex(ctx, shake256 ? EVP_shake256() : EVP_shake128(), NULL) ||
      !EVP_DigestUpdate(ctx, in, inlen) || !EVP_DigestFinalXOF(ctx, out, outlen)) {
    fprintf(stderr, "tree_ref: SHAKE failed\n");
    exit(2);
  }
  EVP_MD_CTX_free(ctx);
}

// x || u16(ds)
static void shake_ds(int shake256, const uint8_t *in, size_t inlen, unsigned ds, uint8_t *out,
                     size_t outlen) {
  static uint8_t buf[SPONGE_BYTES + 2];
  memcpy(buf, in, inlen);
  buf[inlen] = ds & 0xff;
  buf[inlen + 1] = (ds >> 8) & 0xff;
  shake(shake256, buf, inlen + 2, out, outlen);
}

// SPONGE FOR THE TREE'S OWN COMMANDS
// The absorbed bytes of an open or suspended context are kept and hashed in
// one go at the end, which is equivalent to SHAKE's incremental absorb.

static uint8_t work[SPONGE_BYTES];
static size_t work_len;
static uint8_t saved[3][SPONGE_BYTES];
static size_t saved_len[3];
static uint8_t sponge_out[1 << 14];

void tb_sp_begin(int resume, int ctx) {
  if (resume) {
    memcpy(work, saved[ctx], saved_len[ctx]);
    work_len = saved_len[ctx];
  } else {
    work_len = 0;
  }
}

void tb_sp_absorb(int byte) {
  if (work_len >= SPONGE_BYTES) {
    fprintf(stderr, "tree_ref: sponge input too long\n");
    exit(2);
  }
  work[work_len++] = (uint8_t)byte;
}

void tb_sp_suspend(int ctx) {
  memcpy(saved[ctx], work, work_len);
  saved_len[ctx] = work_len;
}

void tb_sp_finish(int shake256, int append_ds, int ds, int outlen) {
  if (outlen > (int)sizeof(sponge_out)) outlen = sizeof(sponge_out);
  if (append_ds) {
    shake_ds(shake256, work, work_len, (unsigned)ds, sponge_out, (size_t)outlen);
  } else {
    shake(shake256, work, work_len, sponge_out, (size_t)outlen);
  }
}

int tb_sp_out(int k) { return sponge_out[k]; }

// REFERENCE TREES

static struct {
  int fast;
  int lb;
  int t;
  int depth;
  uint8_t salt[2 * MAX_LB];
  uint8_t root_seed[MAX_LB];
  uint8_t seed[MAX_NODES][MAX_LB];         // truncated: by node, fast: by round
  uint8_t merkle[MAX_NODES][2 * MAX_LB];   // truncated: by node
  uint8_t cmt0[MAX_T][2 * MAX_LB];
  uint8_t mid[4][2 * MAX_LB];
  uint8_t root[2 * MAX_LB];
  uint8_t chall2[MAX_T];
  int full[MAX_NODES];
  int starts[MAX_T];
  int cover_of[MAX_T];  // cover node (truncated) of a revealed round
  int covers;
} ref;

static uint64_t rng_state;

static uint64_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static void rng_bytes(uint8_t *out, int n) {
  for (int k = 0; k < n; k++) out[k] = (uint8_t)rng_next();
}

static int leaf_node(int i) {
  int q = 1 << ref.depth;
  int c = 2 * ref.t - q;
  return i < c ? q - 1 + i : q / 2 - 1 + c / 2 + (i - c);
}

static int ceil_log2(int t) {
  int d = 0;
  while ((1 << d) < t) d++;
  return d;
}

// mode 0: random positions, 1: ones at the start, 2: ones at the end
static void make_chall2(int w, int mode) {
  memset(ref.chall2, 0, sizeof(ref.chall2));
  if (mode == 1) {
    for (int i = 0; i < w; i++) ref.chall2[i] = 1;
  } else if (mode == 2) {
    for (int i = ref.t - w; i < ref.t; i++) ref.chall2[i] = 1;
  } else {
    int placed = 0;
    while (placed < w) {
      int i = (int)(rng_next() % (uint64_t)ref.t);
      if (!ref.chall2[i]) {
        ref.chall2[i] = 1;
        placed++;
      }
    }
  }
}

static void build_truncated(void) {
  int t = ref.t, lb = ref.lb, nodes = 2 * t - 1;
  int shake256 = lb != 16;
  uint8_t in[3 * MAX_LB], out[2 * MAX_LB];

  memcpy(ref.seed[0], ref.root_seed, lb);
  for (int j = 0; j < t - 1; j++) {
    memcpy(in, ref.seed[j], lb);
    memcpy(in + lb, ref.salt, 2 * lb);
    shake_ds(shake256, in, 3 * lb, j, out, 2 * lb);
    memcpy(ref.seed[2 * j + 1], out, lb);
    memcpy(ref.seed[2 * j + 2], out + lb, lb);
  }

  for (int i = 0; i < t; i++) memcpy(ref.merkle[leaf_node(i)], ref.cmt0[i], 2 * lb);
  for (int j = t - 2; j >= 0; j--) {
    uint8_t pair[4 * MAX_LB];
    memcpy(pair, ref.merkle[2 * j + 1], 2 * lb);
    memcpy(pair + 2 * lb, ref.merkle[2 * j + 2], 2 * lb);
    shake_ds(shake256, pair, 4 * lb, 0x8000u + j + 1, ref.merkle[j], 2 * lb);
  }
  memcpy(ref.root, ref.merkle[0], 2 * lb);

  // full nodes and the cover, then each cover node's leftmost leaf
  for (int i = 0; i < t; i++) ref.full[leaf_node(i)] = ref.chall2[i];
  for (int j = t - 2; j >= 0; j--) ref.full[j] = ref.full[2 * j + 1] && ref.full[2 * j + 2];
  int round_of[MAX_NODES];
  for (int j = 0; j < nodes; j++) round_of[j] = -1;
  for (int i = 0; i < t; i++) round_of[leaf_node(i)] = i;
  ref.covers = 0;
  for (int j = 0; j < nodes; j++) {
    if (!ref.full[j] || (j > 0 && ref.full[(j - 1) / 2])) continue;
    ref.covers++;
    int leftmost = j;
    while (leftmost < t - 1) leftmost = 2 * leftmost + 1;
    ref.starts[round_of[leftmost]] = 1;
    // every leaf below j belongs to this cover
    for (int i = 0; i < t; i++) {
      int node = leaf_node(i), up = node;
      while (up > j) up = (up - 1) / 2;
      if (up == j) ref.cover_of[i] = j;
    }
  }
}

static void build_fast(void) {
  int t = ref.t, lb = ref.lb;
  int shake256 = lb != 16;
  uint8_t in[3 * MAX_LB], mids[4 * MAX_LB];
  static uint8_t buf[MAX_T * 2 * MAX_LB];
  static uint8_t seeds[MAX_T * MAX_LB];

  memcpy(in, ref.root_seed, lb);
  memcpy(in + lb, ref.salt, 2 * lb);
  shake_ds(shake256, in, 3 * lb, 0, mids, 4 * lb);

  int first = 0;
  for (int g = 0; g < 4; g++) {
    int count = t / 4 + (g < t % 4 ? 1 : 0);
    memcpy(in, mids + g * lb, lb);
    memcpy(in + lb, ref.salt, 2 * lb);
    shake_ds(shake256, in, 3 * lb, 1 + g, seeds, (size_t)count * lb);
    for (int k = 0; k < count; k++) {
      memcpy(ref.seed[first + k], seeds + k * lb, lb);
      memcpy(buf + k * 2 * lb, ref.cmt0[first + k], 2 * lb);
    }
    shake_ds(shake256, buf, (size_t)count * 2 * lb, 0x8000u + 2 + g, ref.mid[g], 2 * lb);
    first += count;
  }
  for (int g = 0; g < 4; g++) memcpy(buf + g * 2 * lb, ref.mid[g], 2 * lb);
  shake_ds(shake256, buf, 8 * lb, 0x8001u, ref.root, 2 * lb);

  ref.covers = 0;
  for (int i = 0; i < t; i++) {
    ref.starts[i] = ref.chall2[i];
    ref.covers += ref.chall2[i];
  }
}

// Returns the number of node pairs in the signature body, or -1 when it
// exceeds the specification's nodes_max.
int tb_ref_build(int fast, int lb, int t, int w, int mode, int seed) {
  memset(&ref, 0, sizeof(ref));
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(unsigned)seed * 0x100000001b3ull);
  if (!rng_state) rng_state = 1;
  ref.fast = fast;
  ref.lb = lb;
  ref.t = t;
  ref.depth = ceil_log2(t);
  rng_bytes(ref.salt, 2 * lb);
  rng_bytes(ref.root_seed, lb);
  for (int i = 0; i < t; i++) rng_bytes(ref.cmt0[i], 2 * lb);
  make_chall2(w, mode);
  if (fast) {
    build_fast();
  } else {
    build_truncated();
  }
  int nodes_max = fast ? w : (w < (t - w) * ref.depth ? w : (t - w) * ref.depth);
  return ref.covers <= nodes_max ? ref.covers : -1;
}

int tb_ref_depth(void) { return ref.depth; }
int tb_ref_chall2(int i) { return ref.chall2[i]; }
int tb_ref_starts(int i) { return ref.starts[i]; }
int tb_ref_salt(int k) { return ref.salt[k]; }
int tb_ref_root_seed(int k) { return ref.root_seed[k]; }
int tb_ref_root(int k) { return ref.root[k]; }
int tb_ref_cmt0(int i, int k) { return ref.cmt0[i][k]; }

int tb_ref_seed(int i, int k) {
  return ref.fast ? ref.seed[i][k] : ref.seed[leaf_node(i)][k];
}

// the signature's node pair at round i: seed_node || merkle_node
int tb_ref_pair(int i, int k) {
  int lb = ref.lb;
  if (ref.fast) return k < lb ? ref.seed[i][k] : ref.cmt0[i][k - lb];
  int node = ref.cover_of[i];
  return k < lb ? ref.seed[node][k] : ref.merkle[node][k - lb];
}

// Hash_0(a || b) of two digests given as byte arrays through a scratch buffer
static uint8_t scratch[4 * MAX_LB];
void tb_scratch_set(int k, int v) { scratch[k] = (uint8_t)v; }
static uint8_t scratch_out[2 * MAX_LB];
void tb_scratch_hash(int shake256, int inlen, int ds, int outlen) {
  shake_ds(shake256, scratch, (size_t)inlen, (unsigned)ds, scratch_out, (size_t)outlen);
}
int tb_scratch_out(int k) { return scratch_out[k]; }

// Tree part of the signature body, laid out as the interface specification's
// "Signature" section gives it: resp_bytes zero bytes stand in for the
// response of each unrevealed round, the node pair of each cover node sits at
// the cover's leftmost round, and zero bytes pad to nodes_max pairs.
static uint8_t body[1 << 18];
static int body_len;

int tb_ref_body(int resp_bytes, int w) {
  int lb = ref.lb, t = ref.t;
  int nodes_max = ref.fast ? w : (w < (t - w) * ref.depth ? w : (t - w) * ref.depth);
  int total = (t - w) * resp_bytes + 3 * lb * nodes_max;
  if (total > (int)sizeof(body)) {
    fprintf(stderr, "tree_ref: body too long\n");
    exit(2);
  }
  memset(body, 0, sizeof(body));
  body_len = 0;
  for (int i = 0; i < t; i++) {
    if (!ref.chall2[i]) {
      body_len += resp_bytes;
    } else if (ref.starts[i]) {
      for (int k = 0; k < 3 * lb; k++) body[body_len + k] = (uint8_t)tb_ref_pair(i, k);
      body_len += 3 * lb;
    }
  }
  body_len = total;
  return body_len;
}

int tb_ref_body_byte(int k) { return body[k]; }

int tb_ref_cover(int i) { return ref.fast ? i : ref.cover_of[i]; }

#ifdef __cplusplus
}
#endif
