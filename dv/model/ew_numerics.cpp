// =============================================================================
// ew_numerics.cpp
// Bit-exact datapath kernels and constant tables
// =============================================================================

#include "ew_model.h"
#include "ew_numerics_int.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace ew {

// =============================================================================
// Field access
// =============================================================================

static const uint32_t kNan32 = 0x7FC00000u;
static const uint16_t kNan16 = 0x7FC0u;
static const uint32_t kLn2   = 0x3F317218u;
static const uint64_t kSign40 = uint64_t(1) << 39;
static const uint64_t kInf40  = uint64_t(0xFF) << 31;
static const uint64_t kNan40  = 0x7FC0000000ull;

Num decode32(uint32_t bits) {
  Num n;
  n.sign = (bits >> 31) != 0;
  uint32_t e = (bits >> 23) & 0xFFu;
  uint32_t f = bits & 0x7FFFFFu;
  if (e == 0) {
    n.cls = Num::kZero;
  } else if (e == 0xFF) {
    n.cls = f ? Num::kNan : Num::kInf;
  } else {
    n.cls = Num::kFinite;
    n.sig = f | 0x800000u;
    n.exp = int(e) - 150;
  }
  return n;
}

Num decode16(uint16_t bits) {
  Num n;
  n.sign = (bits >> 15) != 0;
  uint32_t e = (bits >> 7) & 0xFFu;
  uint32_t f = bits & 0x7Fu;
  if (e == 0) {
    n.cls = Num::kZero;
  } else if (e == 0xFF) {
    n.cls = f ? Num::kNan : Num::kInf;
  } else {
    n.cls = Num::kFinite;
    n.sig = f | 0x80u;
    n.exp = int(e) - 134;
  }
  return n;
}

static int msb128(u128 x) {
  uint64_t hi = uint64_t(x >> 64);
  if (hi) return 127 - __builtin_clzll(hi);
  return 63 - __builtin_clzll(uint64_t(x));
}

static int msb64(uint64_t x) { return 63 - __builtin_clzll(x); }

// =============================================================================
// Rounding
// =============================================================================

// Rounds mag * 2^exp to an n-bit significand, nearest even, unbounded
// exponent. mag must be nonzero. Any jam bit must sit at least two bits below
// the rounding point.
static void round_sig(u128 mag, int exp, int n, uint64_t *sig, int *sexp) {
  int b = msb128(mag);
  if (b + 1 > n) {
    int sh = b + 1 - n;
    u128 keep = mag >> sh;
    u128 rem = mag - (keep << sh);
    u128 half = u128(1) << (sh - 1);
    if (rem > half || (rem == half && (keep & 1))) keep++;
    if (keep == (u128(1) << n)) {
      keep >>= 1;
      sh++;
    }
    *sig = uint64_t(keep);
    *sexp = exp + sh;
  } else {
    *sig = uint64_t(mag) << (n - b - 1);
    *sexp = exp - (n - b - 1);
  }
}

uint32_t pack32(bool sign, u128 mag, int exp) {
  uint32_t s = sign ? 0x80000000u : 0u;
  if (mag == 0) return s;
  uint64_t sig;
  int sexp;
  round_sig(mag, exp, 24, &sig, &sexp);
  int be = sexp + 23 + 127;
  if (be < 1) return s;
  if (be >= 255) return s | 0x7F800000u;
  return s | (uint32_t(be) << 23) | (uint32_t(sig) & 0x7FFFFFu);
}

uint16_t pack16(bool sign, u128 mag, int exp) {
  uint16_t s = sign ? 0x8000u : 0u;
  if (mag == 0) return s;
  uint64_t sig;
  int sexp;
  round_sig(mag, exp, 8, &sig, &sexp);
  int be = sexp + 7 + 127;
  if (be < 1) return s;
  if (be >= 255) return uint16_t(s | 0x7F80u);
  return uint16_t(s | (uint32_t(be) << 7) | (uint32_t(sig) & 0x7Fu));
}

// rnd40 of sign * mag * 2^exp, with flush and overflow
uint64_t pack40(bool sign, u128 mag, int exp) {
  uint64_t s = sign ? kSign40 : 0u;
  if (mag == 0) return s;
  uint64_t sig;
  int sexp;
  round_sig(mag, exp, 32, &sig, &sexp);
  int be = sexp + 31 + 127;
  if (be < 1) return s;
  if (be >= 255) return s | kInf40;
  return s | (uint64_t(be) << 31) | (sig & 0x7FFFFFFFu);
}

Num decode40(uint64_t bits) {
  Num n;
  n.sign = ((bits >> 39) & 1) != 0;
  uint32_t e = uint32_t(bits >> 31) & 0xFFu;
  uint64_t f = bits & 0x7FFFFFFFu;
  if (e == 0) {
    n.cls = Num::kZero;
  } else if (e == 0xFF) {
    n.cls = f ? Num::kNan : Num::kInf;
  } else {
    n.cls = Num::kFinite;
    n.sig = f | 0x80000000u;
    n.exp = int(e) - 158;
  }
  return n;
}

Wacc wacc_unpack(uint64_t bits) {
  Wacc w;
  w.nan = ((bits >> 60) & 1) != 0;
  w.exp = int(int64_t(bits << 4) >> 52);
  w.man = int64_t(bits << 16) >> 16;
  return w;
}

// Fields wrap like the RTL's. Inside the accurate domain neither field can leave
// its range, and model_unit checks the headroom.
uint64_t wacc_pack(const Wacc &w) {
  return (uint64_t(w.nan) << 60) | ((uint64_t(w.exp) & 0xFFFu) << 48) |
         (uint64_t(w.man) & ((uint64_t(1) << 48) - 1));
}

int64_t asr(int64_t x, int64_t sh) {
  if (sh >= 63) return x < 0 ? -1 : 0;
  return x >> sh;
}

int64_t rsh(int64_t x, int64_t sh) {
  if (sh == 0) return x;
  if (sh >= 62) return 0;
  int64_t q = x >> sh;
  int64_t rem = x - (q << sh);
  int64_t half = int64_t(1) << (sh - 1);
  if (rem > half || (rem == half && (q & 1))) q++;
  return q;
}

// Exact sum of two nonzero finite values, rounded once to 24 bits
static uint32_t add_exact32(bool sa, uint64_t ma, int ea, bool sb, uint64_t mb,
                            int eb) {
  int la = 62 - msb64(ma);
  int lb = 62 - msb64(mb);
  ma <<= la;
  ea -= la;
  mb <<= lb;
  eb -= lb;
  if (ea < eb) {
    bool ts = sa;
    sa = sb;
    sb = ts;
    uint64_t tm = ma;
    ma = mb;
    mb = tm;
    int te = ea;
    ea = eb;
    eb = te;
  }

  // Align with a jam bit for anything shifted out
  int d = ea - eb;
  u128 a = u128(ma) << 64;
  u128 b = u128(mb) << 64;
  if (d >= 128) {
    b = 1;
  } else if (d > 0) {
    u128 lost = b & ((u128(1) << d) - 1);
    b >>= d;
    if (lost) b |= 1;
  }
  int exp = ea - 64;

  if (sa == sb) return pack32(sa, a + b, exp);
  if (a == b) return 0;
  if (a > b) return pack32(sa, a - b, exp);
  return pack32(sb, b - a, exp);
}

// =============================================================================
// Constant tables
// =============================================================================

// Unsigned fixed point, 64 integer and 256 fraction bits
struct Fix {
  static const int kLimbs = 10;
  static const int kFrac = 8;
  uint32_t w[kLimbs];
};

static void fix_zero(Fix *x) { memset(x->w, 0, sizeof(x->w)); }

static void fix_int(Fix *x, uint32_t v) {
  fix_zero(x);
  x->w[Fix::kFrac] = v;
}

static int fix_cmp(const Fix &a, const Fix &b) {
  for (int i = Fix::kLimbs - 1; i >= 0; i--) {
    if (a.w[i] != b.w[i]) return a.w[i] < b.w[i] ? -1 : 1;
  }
  return 0;
}

static Fix fix_mul(const Fix &a, const Fix &b) {
  uint64_t full[2 * Fix::kLimbs + 1];
  memset(full, 0, sizeof(full));
  for (int i = 0; i < Fix::kLimbs; i++) {
    uint64_t carry = 0;
    for (int j = 0; j < Fix::kLimbs; j++) {
      uint64_t t = uint64_t(a.w[i]) * b.w[j] + full[i + j] + carry;
      full[i + j] = t & 0xFFFFFFFFu;
      carry = t >> 32;
    }
    int k = i + Fix::kLimbs;
    while (carry) {
      uint64_t t = full[k] + carry;
      full[k] = t & 0xFFFFFFFFu;
      carry = t >> 32;
      k++;
    }
  }
  Fix r;
  for (int i = 0; i < Fix::kLimbs; i++) r.w[i] = uint32_t(full[i + Fix::kFrac]);
  return r;
}

static void fix_shr1(Fix *x) {
  for (int i = 0; i < Fix::kLimbs; i++) {
    uint32_t hi = (i + 1 < Fix::kLimbs) ? x->w[i + 1] : 0;
    x->w[i] = (x->w[i] >> 1) | (hi << 31);
  }
}

// Largest r with r * r <= x
static Fix fix_sqrt(const Fix &x) {
  Fix r;
  fix_zero(&r);
  for (int bit = 32 * (Fix::kFrac + 1) - 1; bit >= 0; bit--) {
    Fix c = r;
    c.w[bit / 32] |= 1u << (bit % 32);
    Fix sq = fix_mul(c, c);
    if (fix_cmp(sq, x) <= 0) r = c;
  }
  return r;
}

// floor(x * 2^n + 1/2), n <= 62, x < 2^2, with a check that the rounding
// point is far from x
static uint64_t fix_round(const Fix &x, int n, const char *name, int j) {
  // top = x * 2^64 modulo 2^128: two integer limbs and two fraction limbs
  u128 top = 0;
  for (int i = Fix::kLimbs - 1; i >= Fix::kFrac - 2; i--) top = (top << 32) | x.w[i];
  int drop = 64 - n;
  u128 frac = top & ((u128(1) << drop) - 1);
  u128 half = u128(1) << (drop - 1);
  u128 dist = frac > half ? frac - half : half - frac;
  if (dist < 4) {
    fprintf(stderr, "ew_model: table %s entry %d too close to a tie\n", name, j);
    abort();
  }
  return uint64_t((top + half) >> drop);
}

static uint32_t fix_round30(const Fix &x, const char *name, int j) {
  return uint32_t(fix_round(x, 30, name, j));
}

struct Tables {
  uint64_t exp2_coarse[1024];
  uint32_t exp2_fine[1025];
  uint32_t recip[1025];
  uint32_t log2[1025];
};

static Tables *build_tables() {
  Tables *t = new Tables;

  // root[k] = 2^(2^-k), k = 0..20
  Fix root[21];
  fix_int(&root[0], 2);
  for (int k = 1; k <= 20; k++) root[k] = fix_sqrt(root[k - 1]);

  // T1[j] = floor(2^(j/1024) * 2^40 + 1/2), j = 0..1023
  for (int j = 0; j < 1024; j++) {
    Fix v;
    fix_int(&v, 1);
    for (int b = 0; b < 10; b++) {
      if ((j >> b) & 1) v = fix_mul(v, root[10 - b]);
    }
    t->exp2_coarse[j] = (j == 0) ? (uint64_t(1) << 40) : fix_round(v, 40, "T1", j);
  }

  // D2[k] = floor((2^(k/2^20) - 1) * 2^40 + 1/2), k = 0..1024
  for (int k = 0; k <= 1024; k++) {
    Fix v;
    fix_int(&v, 1);
    for (int b = 0; b <= 10; b++) {
      if ((k >> b) & 1) v = fix_mul(v, root[20 - b]);
    }
    v.w[Fix::kFrac] -= 1;
    t->exp2_fine[k] = (k == 0) ? 0u : uint32_t(fix_round(v, 40, "D2", k));
  }

  // R[j] = floor(2^24 / (1 + j/1024) + 1/2)
  for (int j = 0; j <= 1024; j++) {
    uint64_t den = 1024u + uint64_t(j);
    uint64_t num = uint64_t(1) << 34;
    t->recip[j] = uint32_t((2 * num + den) / (2 * den));
  }

  // G[j] = floor(log2(1 + j/1024) * 2^30 + 1/2), fraction bits by squaring
  t->log2[0] = 0;
  t->log2[1024] = 1u << 30;
  Fix two;
  fix_int(&two, 2);
  for (int j = 1; j < 1024; j++) {
    Fix y;
    fix_zero(&y);
    y.w[Fix::kFrac] = 1;
    y.w[Fix::kFrac - 1] = uint32_t(j) << 22;
    Fix lg;
    fix_zero(&lg);
    for (int bit = 1; bit <= 96; bit++) {
      y = fix_mul(y, y);
      if (fix_cmp(y, two) >= 0) {
        fix_shr1(&y);
        int pos = 32 * Fix::kFrac - bit;
        lg.w[pos / 32] |= 1u << (pos % 32);
      }
    }
    t->log2[j] = fix_round30(lg, "G", j);
  }
  return t;
}

const Tables &tables() {
  static const Tables *t = build_tables();
  return *t;
}

uint64_t table_exp2_coarse(int j) { return tables().exp2_coarse[j]; }
uint32_t table_exp2_fine(int k) { return tables().exp2_fine[k]; }
uint32_t table_recip(int j) { return tables().recip[j]; }
uint32_t table_log2(int j) { return tables().log2[j]; }

// y = 2^(f / 2^32) * 2^40 by the two tables, 2^40 <= y < 2^41
uint64_t exp2_y(uint32_t f) {
  uint32_t j = f >> 22;
  uint32_t k = (f >> 12) & 0x3FFu;
  uint32_t u = f & 0xFFFu;
  const Tables &t = tables();
  uint64_t d2 = t.exp2_fine[k];
  uint64_t d2n = t.exp2_fine[k + 1];
  uint64_t v = d2 + (((d2n - d2) * u) >> 12);
  uint64_t t1 = t.exp2_coarse[j];
  return t1 + uint64_t((u128(t1 >> 9) * v) >> 31);
}

// =============================================================================
// Scores
// =============================================================================

// Products aligned to E = eqmax + ekmax and truncated toward zero, summed
// exactly. One LSB weighs 2^(E - 290).
int64_t score_sum(const uint16_t *q, const uint16_t *k, int d, int eqmax, int ekmax) {
  int64_t sum = 0;
  for (int i = 0; i < d; i++) {
    int eq = (q[i] >> 7) & 0xFF;
    int ek = (k[i] >> 7) & 0xFF;
    if (eq == 0 || ek == 0) continue;
    int sh = (eqmax - eq) + (ekmax - ek);
    if (sh >= 38) continue;
    uint64_t mq = (q[i] & 0x7Fu) | 0x80u;
    uint64_t mk = (k[i] & 0x7Fu) | 0x80u;
    int64_t a = int64_t((mq * mk << 22) >> sh);
    sum += ((q[i] ^ k[i]) & 0x8000u) ? -a : a;
  }
  return sum;
}

Scale combined_scale(uint32_t c_fp32, uint32_t ks_fp32, bool fp8) {
  Num c = decode32(c_fp32);
  Num ks = fp8 ? decode32(ks_fp32) : decode32(0x3F800000u);
  Scale cs;
  cs.sign = c.sign != ks.sign;
  bool c_bad = c.cls == Num::kNan || c.cls == Num::kInf;
  bool ks_bad = ks.cls == Num::kNan || ks.cls == Num::kInf;
  if (c_bad || ks_bad) {
    cs.nonfinite = true;
    return cs;
  }
  if (c.cls == Num::kZero || ks.cls == Num::kZero) {
    cs.zero = true;
    return cs;
  }
  if (!fp8) {
    cs.man = uint32_t(c.sig) << 8;
    cs.exp = c.exp - 8;
    return cs;
  }

  // rnd40u: nearest even, no flush and no overflow
  uint64_t sig;
  int sexp;
  round_sig(u128(c.sig) * ks.sig, c.exp + ks.exp, 32, &sig, &sexp);
  cs.man = uint32_t(sig);
  cs.exp = sexp;
  return cs;
}

uint64_t cs_pack(const Scale &cs) {
  uint64_t bits = (uint64_t(cs.sign) << 32) | (uint64_t(cs.zero) << 33) |
                  (uint64_t(cs.nonfinite) << 34);
  if (cs.zero || cs.nonfinite) return bits;
  return bits | cs.man | (uint64_t(uint16_t(int16_t(cs.exp))) << 48);
}

static const int64_t kScoreMax = (int64_t(1) << 47) - 1;
static const int64_t kScoreMin = -(int64_t(1) << 47);

static int64_t saturate_score(__int128 v) {
  if (v > kScoreMax) return kScoreMax;
  if (v < kScoreMin) return kScoreMin;
  return int64_t(v);
}

// s = floor(sign * mcs * S * 2^(ecs + E - 258)), saturated
int64_t score_scaled(int64_t sum, int e, const Scale &cs) {
  if (cs.zero || cs.nonfinite || sum == 0) return 0;
  __int128 prod = __int128(cs.man) * sum;
  if (cs.sign) prod = -prod;
  int shift = cs.exp + e - 258;

  // |prod| >= 2^31, so a left shift of 16 or more always saturates
  if (shift >= 16) return prod > 0 ? kScoreMax : kScoreMin;
  if (shift >= 0) return saturate_score(prod << shift);
  int rs = -shift;
  if (rs > 100) rs = 100;
  return saturate_score(prod >> rs);
}

}  // namespace ew

using namespace ew;

// =============================================================================
// Kernels
// =============================================================================

extern "C" {

uint32_t ew_k_add32(uint32_t a, uint32_t b) {
  Num x = decode32(a);
  Num y = decode32(b);
  if (x.cls == Num::kNan || y.cls == Num::kNan) return kNan32;
  if (x.cls == Num::kInf && y.cls == Num::kInf) {
    return (x.sign == y.sign) ? a : kNan32;
  }
  if (x.cls == Num::kInf) return a;
  if (y.cls == Num::kInf) return b;
  if (x.cls == Num::kZero && y.cls == Num::kZero) {
    return (x.sign && y.sign) ? 0x80000000u : 0u;
  }
  if (x.cls == Num::kZero) return b;
  if (y.cls == Num::kZero) return a;
  return add_exact32(x.sign, x.sig, x.exp, y.sign, y.sig, y.exp);
}

uint32_t ew_k_mul32(uint32_t a, uint32_t b) {
  Num x = decode32(a);
  Num y = decode32(b);
  bool s = x.sign != y.sign;
  if (x.cls == Num::kNan || y.cls == Num::kNan) return kNan32;
  if (x.cls == Num::kInf || y.cls == Num::kInf) {
    if (x.cls == Num::kZero || y.cls == Num::kZero) return kNan32;
    return (s ? 0x80000000u : 0u) | 0x7F800000u;
  }
  if (x.cls == Num::kZero || y.cls == Num::kZero) return s ? 0x80000000u : 0u;
  return pack32(s, u128(x.sig) * y.sig, x.exp + y.exp);
}

uint32_t ew_k_max_exp32(const uint32_t *x, int n) {
  uint32_t e = 0;
  for (int i = 0; i < n; i++) {
    uint32_t f = (x[i] >> 23) & 0xFFu;
    if (f > e) e = f;
  }
  return e;
}

uint32_t ew_k_max_exp16(const uint16_t *x, int n) {
  uint32_t e = 0;
  for (int i = 0; i < n; i++) {
    uint32_t f = (x[i] >> 7) & 0xFFu;
    if (f > e) e = f;
  }
  return e;
}

int32_t ew_k_ceil(int64_t s) {
  return int32_t((s + ((int64_t(1) << 32) - 1)) >> 32);
}

uint32_t ew_k_rescale(uint32_t x, int k) {
  uint32_t e = (x >> 23) & 0xFFu;
  uint32_t s = x & 0x80000000u;
  if (e == 0xFF) {
    if (x & 0x7FFFFFu) return kNan32;
    return (k >= 255) ? s : x;
  }
  if (e == 0) return s;
  if (k >= 255 || int(e) - k < 1) return s;
  return x - (uint32_t(k) << 23);
}

uint32_t ew_k_page_sum(const uint32_t *p16) {
  uint32_t a[8];
  uint32_t b[4];
  uint32_t c[2];
  for (int n = 0; n < 8; n++) a[n] = ew_k_add32(p16[2 * n], p16[2 * n + 1]);
  for (int n = 0; n < 4; n++) b[n] = ew_k_add32(a[2 * n], a[2 * n + 1]);
  for (int n = 0; n < 2; n++) c[n] = ew_k_add32(b[2 * n], b[2 * n + 1]);
  return ew_k_add32(c[0], c[1]);
}

uint32_t ew_k_recip(uint32_t l_fp32) {
  uint32_t f = l_fp32 & 0x7FFFFFu;
  uint32_t j = f >> 13;
  uint32_t u = f & 0x1FFFu;
  const Tables &t = tables();
  return t.recip[j] - uint32_t((uint64_t(t.recip[j] - t.recip[j + 1]) * u) >> 13);
}

uint32_t ew_k_lse(int32_t m, uint32_t l_fp32) {
  uint32_t f = l_fp32 & 0x7FFFFFu;
  int e = int((l_fp32 >> 23) & 0xFFu) - 127;
  uint32_t j = f >> 13;
  uint32_t u = f & 0x1FFFu;
  const Tables &t = tables();
  int64_t lg = int64_t(t.log2[j]) +
               int64_t((uint64_t(t.log2[j + 1] - t.log2[j]) * u) >> 13);
  int64_t v = (int64_t(m + e) << 30) + lg;
  uint32_t tl = (v == 0) ? 0u : pack32(v < 0, u128(v < 0 ? -v : v), -30);
  return ew_k_mul32(tl, kLn2);
}

uint16_t ew_k_fp8_to_bf16(uint8_t x) {
  uint16_t s = (x & 0x80u) ? 0x8000u : 0u;
  uint32_t e = (x >> 3) & 0xFu;
  uint32_t m = x & 0x7u;
  if (e == 0xF && m == 0x7) return kNan16;
  if (e == 0) {
    if (m == 0) return s;
    // m * 2^-9, normalized
    int top = 31 - __builtin_clz(m);
    uint32_t frac = (m << (7 - top)) & 0x7Fu;
    uint32_t be = uint32_t(top - 9 + 127);
    return uint16_t(s | (be << 7) | frac);
  }
  return uint16_t(s | ((e + 120u) << 7) | (m << 4));
}

uint8_t ew_k_bf16_to_fp8(uint16_t x, uint32_t inv_scale_fp32, int *saturated) {
  if (saturated) *saturated = 0;
  uint8_t s = (x & 0x8000u) ? 0x80u : 0u;
  Num in = decode16(x);
  if (in.cls == Num::kNan) return uint8_t(s | 0x7Fu);
  uint32_t y = ew_k_mul32(uint32_t(x) << 16, inv_scale_fp32);
  Num n = decode32(y);
  s = n.sign ? 0x80u : 0u;
  if (n.cls == Num::kNan) return 0x7Fu;
  if (n.cls == Num::kZero) return s;

  // Saturate beyond the largest finite value
  bool over = (n.cls == Num::kInf) || ((y & 0x7FFFFFFFu) > 0x43E00000u);
  if (over) {
    if (saturated) *saturated = 1;
    return uint8_t(s | 0x7Eu);
  }

  // Nearest even on the E4M3 grid, subnormal quantum 2^-9
  int ue = int((y >> 23) & 0xFFu) - 127;
  int qexp = (ue < -6) ? -9 : ue - 3;
  int shift = qexp - n.exp;
  uint64_t q;
  if (shift >= 40) {
    q = 0;
  } else {
    q = n.sig >> shift;
    uint64_t rem = n.sig - (q << shift);
    uint64_t half = uint64_t(1) << (shift - 1);
    if (rem > half || (rem == half && (q & 1))) q++;
  }
  if (ue < -6) return uint8_t(s | q);
  if (q == 16) {
    q = 8;
    ue++;
  }
  return uint8_t(s | (uint32_t(ue + 7) << 3) | (q & 7u));
}

// =============================================================================
// X40 kernels
// =============================================================================

// rnd40(a * b) with the FP32 input rules, a and b decoded
static uint64_t mul40(const Num &x, const Num &y) {
  bool s = x.sign != y.sign;
  if (x.cls == Num::kNan || y.cls == Num::kNan) return kNan40;
  if (x.cls == Num::kInf || y.cls == Num::kInf) {
    if (x.cls == Num::kZero || y.cls == Num::kZero) return kNan40;
    return (s ? kSign40 : 0u) | kInf40;
  }
  if (x.cls == Num::kZero || y.cls == Num::kZero) return s ? kSign40 : 0u;
  return pack40(s, u128(x.sig) * y.sig, x.exp + y.exp);
}

uint64_t ew_k_mul40(uint64_t p_x40, uint32_t b_fp32) {
  return mul40(decode40(p_x40), decode32(b_fp32));
}

// =============================================================================
// Score kernels
// =============================================================================

int64_t ew_k_score_sum(const uint16_t *q_bf16, const uint16_t *k_bf16, int d) {
  int eqmax = int(ew_k_max_exp16(q_bf16, d));
  int ekmax = int(ew_k_max_exp16(k_bf16, d));
  return score_sum(q_bf16, k_bf16, d, eqmax, ekmax);
}

uint64_t ew_k_score_cs(uint32_t c_fp32, uint32_t ks_fp32, int fp8) {
  return cs_pack(combined_scale(c_fp32, ks_fp32, fp8 != 0));
}

int64_t ew_k_score(const uint16_t *q_bf16, const uint16_t *k_bf16, int d, uint32_t c_fp32,
                   uint32_t ks_fp32, int fp8) {
  Scale cs = combined_scale(c_fp32, ks_fp32, fp8 != 0);
  int eqmax = int(ew_k_max_exp16(q_bf16, d));
  int ekmax = int(ew_k_max_exp16(k_bf16, d));
  return score_scaled(score_sum(q_bf16, k_bf16, d, eqmax, ekmax), eqmax + ekmax, cs);
}

// rne(y / 2^drop) * 2^(i - (n - 1)) as a biased exponent and an n-bit significand
static void exp2_round(uint64_t y, int drop, int n, int64_t i, uint64_t *sig, int64_t *be) {
  uint64_t q = y >> drop;
  uint64_t rem = y & ((uint64_t(1) << drop) - 1);
  uint64_t half = uint64_t(1) << (drop - 1);
  if (rem > half || (rem == half && (q & 1))) q++;
  if (q == (uint64_t(1) << n)) {
    q >>= 1;
    i++;
  }
  *sig = q;
  *be = i + 127;
}

uint64_t ew_k_exp2(int64_t x) {
  int64_t i = x >> 32;
  if (i < -126) return 0;
  uint64_t sig;
  int64_t be;
  exp2_round(exp2_y(uint32_t(x & 0xFFFFFFFFu)), 9, 32, i, &sig, &be);
  if (be >= 255) return kInf40;
  return (uint64_t(be) << 31) | (sig & 0x7FFFFFFFu);
}

uint32_t ew_k_exp2_sum(int64_t x) {
  int64_t i = x >> 32;
  if (i < -126) return 0;
  uint64_t sig;
  int64_t be;
  exp2_round(exp2_y(uint32_t(x & 0xFFFFFFFFu)), 17, 24, i, &sig, &be);
  if (be >= 255) return 0x7F800000u;
  return (uint32_t(be) << 23) | (uint32_t(sig) & 0x7FFFFFu);
}

// =============================================================================
// Wide accumulator kernels
// =============================================================================

uint64_t ew_k_wacc_fresh(void) {
  Wacc w;
  return wacc_pack(w);
}

uint64_t ew_k_wacc_rescale(uint64_t acc, int k) {
  Wacc w = wacc_unpack(acc);
  if (w.nan) return acc;
  if (k >= 255 || int64_t(w.exp) - k < kWaccExpMin) {
    w.man = 0;
    w.exp = kWaccExpMin;
  } else {
    w.exp -= k;
  }
  return wacc_pack(w);
}

uint64_t ew_k_wacc_scale(uint64_t acc, int32_t k) {
  Wacc w = wacc_unpack(acc);
  if (w.nan) return acc;
  if (int64_t(w.exp) - int64_t(k) < kWaccExpMin) {
    w.man = 0;
    w.exp = kWaccExpMin;
  } else {
    w.exp -= k;
  }
  return wacc_pack(w);
}

static bool wacc_big(int64_t man) {
  return man < -(int64_t(1) << 45) || man >= (int64_t(1) << 45);
}

// The NaN flag freezes man and exp. An accumulator at zero takes the next
// product at the product's own exponent, so exact cancellation costs nothing.
uint64_t ew_k_wacc_fma(uint64_t acc, uint64_t pv_x40, uint16_t v_bf16) {
  Wacc w = wacc_unpack(acc);
  Num p = decode40(pv_x40);
  Num v = decode16(v_bf16);
  if (w.nan) return acc;
  if (v.cls == Num::kNan || v.cls == Num::kInf || p.cls == Num::kNan || p.cls == Num::kInf) {
    w.nan = true;
    return wacc_pack(w);
  }
  if (p.cls == Num::kZero || v.cls == Num::kZero) return acc;
  int64_t b = int64_t(p.sig * v.sig) << 5;
  if (p.sign != v.sign) b = -b;
  int ep = (p.exp + 158) + (v.exp + 134) - 297;
  bool zero = w.man == 0;
  int e1 = zero ? ep : w.exp + (wacc_big(w.man) ? 1 : 0);
  int enew = e1 > ep ? e1 : ep;
  w.man = (zero ? 0 : rsh(w.man, enew - w.exp)) + rsh(b, enew - ep);
  w.exp = enew;
  return wacc_pack(w);
}

// An operand at zero leaves the exponent to the other one, so a partial
// that cancelled exactly does not floor a small partial beside it.
uint64_t ew_k_wacc_add(uint64_t a, uint64_t b) {
  Wacc x = wacc_unpack(a);
  Wacc y = wacc_unpack(b);
  int ex = x.exp + (wacc_big(x.man) ? 1 : 0);
  int ey = y.exp + (wacc_big(y.man) ? 1 : 0);
  Wacc r;
  r.nan = x.nan || y.nan;
  if (x.man == 0 && y.man != 0)
    r.exp = ey;
  else if (y.man == 0 && x.man != 0)
    r.exp = ex;
  else
    r.exp = ex > ey ? ex : ey;
  r.man = (x.man ? asr(x.man, r.exp - x.exp) : 0) + (y.man ? asr(y.man, r.exp - y.exp) : 0);
  return wacc_pack(r);
}

uint16_t ew_k_normalize(uint64_t o_wacc, uint32_t l_fp32) {
  Wacc o = wacc_unpack(o_wacc);
  if (o.nan) return kNan16;
  if (o.man == 0) return 0;
  int e = int((l_fp32 >> 23) & 0xFFu) - 127;
  uint64_t rc = ew_k_recip(l_fp32);
  bool neg = o.man < 0;
  uint64_t mag = uint64_t(neg ? -o.man : o.man);
  return pack16(neg, u128(mag) * rc, o.exp - 24 - e);
}

uint64_t ew_k_table_exp2_coarse(int j) { return tables().exp2_coarse[j]; }
uint32_t ew_k_table_exp2_fine(int k) { return tables().exp2_fine[k]; }
uint32_t ew_k_table_recip(int j) { return tables().recip[j]; }
uint32_t ew_k_table_log2(int j) { return tables().log2[j]; }

}  // extern "C"
