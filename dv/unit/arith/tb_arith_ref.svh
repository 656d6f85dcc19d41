// ---------------------------------------------------------------------------
// REFERENCE MODEL
// ---------------------------------------------------------------------------
typedef int vec_t[$];

typedef struct {
  string name;
  bit rsdpg;
  int p;
  int z;
  int g;
  int n;
  int k;
  int m;
  int t;
} tset_t;

// matrices and vectors of the set whose bank is loaded
int ref_vt[256][256];
int ref_w[256][256];
int ref_s[256];
int ref_chall1[1024];

function automatic int mod_pow(int base, int exponent, int modulus);
  int result = 1;
  for (int i = 0; i < exponent; i++) result = (result * base) % modulus;
  return result;
endfunction

function automatic bit order_ok(int p, int z, int g);
  int power = 1;
  for (int x = 1; x < z; x++) begin
    power = (power * g) % p;
    if (power == 1) return 1'b0;
  end
  return ((power * g) % p) == 1;
endfunction

function automatic int nv_of(tset_t s);
  return s.rsdpg ? s.m : s.n;
endfunction

// x M = [x W, x] over F_z for RSDP(G), x itself for RSDP
function automatic vec_t expand_z(tset_t s, vec_t x);
  vec_t out;
  if (!s.rsdpg) return x;
  for (int c = 0; c < s.n - s.m; c++) begin
    int acc = 0;
    for (int r = 0; r < s.m; r++) acc = (acc + x[r] * ref_w[r][c]) % s.z;
    out.push_back(acc);
  end
  for (int r = 0; r < s.m; r++) out.push_back(x[r]);
  return out;
endfunction

// s' = (g^v * y) H^T - c s
function automatic vec_t ref_verify_zero(tset_t s, int c, vec_t y, vec_t v);
  vec_t vbar, u, out;
  vbar = expand_z(s, v);
  for (int j = 0; j < s.n; j++) u.push_back((mod_pow(s.g, vbar[j], s.p) * y[j]) % s.p);
  for (int col = 0; col < s.n - s.k; col++) begin
    int acc = u[s.k+col];
    for (int r = 0; r < s.k; r++) acc = (acc + u[r] * ref_vt[r][col]) % s.p;
    acc = (acc + (s.p - c) * ref_s[col]) % s.p;
    out.push_back(acc);
  end
  return out;
endfunction

// y = u' + c g^e'
function automatic vec_t ref_response(tset_t s, int c, vec_t e, vec_t u);
  vec_t ebar, out;
  ebar = expand_z(s, e);
  for (int j = 0; j < s.n; j++) out.push_back((u[j] + c * mod_pow(s.g, ebar[j], s.p)) % s.p);
  return out;
endfunction

function automatic vec_t random_vec(int count, int modulus, int low = 0);
  vec_t out;
  for (int i = 0; i < count; i++) out.push_back(low + ($urandom % (modulus - low)));
  return out;
endfunction

function automatic int bit_length(int value);
  int bits = 0;
  while (value > 0) begin
    bits++;
    value = value >> 1;
  end
  return bits;
endfunction

function automatic set_cfg_t make_cfg(tset_t s, int gen);
  set_cfg_t c;
  c = '0;
  c.desc.variant = s.rsdpg ? VARIANT_RSDPG : VARIANT_RSDP;
  c.desc.lambda = LAMBDA_256;
  c.desc.p = ELEM_W'(s.p);
  c.desc.z = ELEM_W'(s.z);
  c.desc.g = ELEM_W'(s.g);
  c.desc.n = N_W'(s.n);
  c.desc.k = N_W'(s.k);
  c.desc.m = N_W'(s.rsdpg ? s.m : 0);
  c.desc.t = T_W'(s.t);
  c.desc.w = T_W'(1);
  c.gen = GEN_W'(gen);
  c.lambda_bytes = 6'd32;
  c.width_p = 4'(bit_length(s.p - 1));
  c.width_z = 4'(bit_length(s.z - 1));
  c.n_minus_k = N_W'(s.n - s.k);
  c.n_minus_m = N_W'(s.rsdpg ? s.n - s.m : 0);
  c.v_count = N_W'(nv_of(s));
  return c;
endfunction
