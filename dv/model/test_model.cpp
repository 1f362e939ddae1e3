// =============================================================================
// test_model.cpp
// Directed unit tests of the reference model
// =============================================================================

#include <stdint.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "ew_model.h"
#include "ew_numerics_int.h"

namespace {

// =============================================================================
// Checks
// =============================================================================

int g_failures = 0;
int g_checks = 0;

void check(bool ok, const std::string &what) {
  g_checks++;
  if (!ok) {
    g_failures++;
    printf("FAIL %s\n", what.c_str());
  }
}

std::string hex(uint64_t x) {
  char buf[32];
  snprintf(buf, sizeof(buf), "0x%llx", static_cast<unsigned long long>(x));
  return buf;
}

// =============================================================================
// Independent number helpers (host float conversions, no model code)
// =============================================================================

double bf16_value(uint16_t b) {
  uint32_t w = uint32_t(b) << 16;
  float f;
  memcpy(&f, &w, 4);
  return f;
}

float fp32_value(uint32_t b) {
  float f;
  memcpy(&f, &b, 4);
  return f;
}

uint32_t fp32_bits(float f) {
  uint32_t b;
  memcpy(&b, &f, 4);
  return b;
}

// Nearest even BF16 of a double that is exact in float
uint16_t bf16_of(double x) {
  uint32_t b = fp32_bits(float(x));
  return uint16_t((b + 0x7FFFu + ((b >> 16) & 1u)) >> 16);
}

double fp8_value(uint8_t x) {
  int s = x >> 7;
  int e = (x >> 3) & 0xF;
  int m = x & 7;
  if (e == 15 && m == 7) return NAN;
  double v = (e == 0) ? std::ldexp(m / 8.0, -6) : std::ldexp(1.0 + m / 8.0, e - 7);
  return s ? -v : v;
}

// Nearest E4M3 by search over every finite code, ties to the even code
uint8_t fp8_nearest(double x) {
  int best = 0;
  double best_err = INFINITY;
  for (int code = 0; code < 0x7F; code++) {
    double err = std::fabs(std::fabs(x) - fp8_value(uint8_t(code)));
    if (err < best_err || (err == best_err && (code & 1) == 0)) {
      best = code;
      best_err = err;
    }
  }
  return uint8_t(best | (std::signbit(x) ? 0x80 : 0));
}

double bf16_ulp(double ref) {
  double a = std::fabs(ref);
  if (a < std::ldexp(1.0, -126)) return std::ldexp(1.0, -133);
  return std::ldexp(1.0, int(std::floor(std::log2(a))) - 7);
}

bool is_nan16(uint16_t b) { return (b & 0x7FFFu) > 0x7F80u; }
bool is_nan32(uint32_t b) { return (b & 0x7FFFFFFFu) > 0x7F800000u; }

typedef unsigned __int128 u128;
typedef __int128 i128;

// Value of an X40 pattern as sig * 2^exp (finite, nonzero)
void x40_parts(uint64_t x, uint64_t *sig, int *exp) {
  *sig = (x & 0x7FFFFFFFu) | 0x80000000u;
  *exp = int((x >> 31) & 0xFF) - 158;
}

long double x40_value(uint64_t x) {
  int e = int((x >> 31) & 0xFF);
  if (e == 0) return 0.0L;
  uint64_t sig;
  int exp;
  x40_parts(x, &sig, &exp);
  long double v = std::ldexp((long double)sig, exp);
  return (x >> 39) & 1 ? -v : v;
}

// Wide accumulator bits, packed here independently of the model
uint64_t wacc(int64_t man, int exp, bool nan = false) {
  return (uint64_t(nan) << 60) | ((uint64_t(int64_t(exp)) & 0xFFFu) << 48) |
         (uint64_t(man) & ((uint64_t(1) << 48) - 1));
}
int64_t wacc_man(uint64_t w) { return int64_t(w << 16) >> 16; }
int wacc_exp(uint64_t w) { return int(int64_t(w << 4) >> 52); }
bool wacc_nan(uint64_t w) { return (w >> 60) & 1; }

// Accumulator holding an FP32 value exactly (man = significand)
uint64_t wacc_of32(uint32_t b) {
  int e = int((b >> 23) & 0xFF);
  if (e == 0) return wacc(0, -2048);
  int64_t m = (b & 0x7FFFFF) | 0x800000;
  return wacc((b >> 31) ? -m : m, e - 150);
}

// =============================================================================
// Command scene: descriptor, cache image and float64 reference
// =============================================================================

const uint64_t kDescAddr  = 0x1000;
const uint64_t kQAddr     = 0x10000;
const uint64_t kOAddr     = 0x20000;
const uint64_t kLseAddr   = 0x30000;
const uint64_t kBtBase    = 0x40000;
const uint64_t kAppAddr   = 0x80000;
const uint64_t kScaleBase = 0x100000;
const uint64_t kKBase     = 0x1000000;
const uint64_t kVBase     = 0x2000000;
const int      kTokens    = 16;
const uint16_t kSentinel  = 0xDEAD;

struct Scene {
  // Descriptor fields
  uint32_t tag = 0x1234;
  uint32_t opcode = 1;
  int      fp8 = 0;
  int      mask = 0;
  int      window_en = 0;
  int      append = 0;
  int      dcode = 0;
  int      groups = 1;
  int      tokens = 1;
  uint32_t len = 1;
  uint32_t window = 0;
  uint32_t part = 0;
  uint32_t scale_c = 0x3F800000u;
  uint8_t  tree[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint32_t k_inv[2] = {0x3F800000u, 0x3F800000u};
  uint32_t v_inv[2] = {0x3F800000u, 0x3F800000u};
  int      scale_shift = 3;
  int      page_shift = -1;  // -1 selects the block size
  int      first_page = -1;  // -1 selects the value of the mask rules
  uint64_t addr_override[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  bool     use_override = false;

  // Data, positions 0 to (last page + 1) x 16 - 1, raw element bits
  std::vector<uint16_t> q;
  std::vector<uint16_t> k;  // BF16 bits, or E4M3 in the low byte
  std::vector<uint16_t> v;
  std::vector<uint32_t> ks;  // per logical page
  std::vector<uint32_t> vs;
  std::vector<uint32_t> phys;
  std::vector<uint16_t> app;  // T key rows then T value rows

  int dim() const { return 64 << dcode; }
  int rows() const { return groups * tokens; }
  int last() const { return int((len - 1) / kTokens); }
  int padded() const { return (last() + 1) * kTokens; }
  int first() const {
    if (first_page >= 0) return first_page;
    if (!window_en) return 0;
    long start = long(len) - tokens - long(window) + 1;
    return int((start < 0 ? 0 : start) / kTokens);
  }

  // Fills every array with random zero-mean data
  void randomize(uint64_t seed) {
    std::mt19937_64 rng(seed);
    std::normal_distribution<double> normal(0.0, 1.0);
    std::uniform_real_distribution<double> uni(0.1, 0.5);
    int d = dim();
    q.assign(rows() * d, 0);
    for (auto &x : q) x = bf16_of(normal(rng));
    k.assign(padded() * d, 0);
    v.assign(padded() * d, 0);
    for (size_t i = 0; i < k.size(); i++) {
      if (fp8) {
        k[i] = fp8_nearest(normal(rng) * 4.0);
        v[i] = fp8_nearest(normal(rng) * 4.0);
      } else {
        k[i] = bf16_of(normal(rng));
        v[i] = bf16_of(normal(rng));
      }
    }
    ks.assign(last() + 1, 0x3F800000u);
    vs.assign(last() + 1, 0x3F800000u);
    if (fp8) {
      for (auto &x : ks) x = fp32_bits(float(uni(rng)));
      for (auto &x : vs) x = fp32_bits(float(uni(rng)));
    }
    phys.resize(last() + 1);
    for (int n = 0; n <= last(); n++) phys[n] = uint32_t(3 * (last() - n) + 7);
    app.assign(2 * tokens * d, 0);
    for (auto &x : app) x = bf16_of(normal(rng));
    scale_c = fp32_bits(float(1.4426950408889634 / std::sqrt(double(d))));
  }

  uint64_t block_bytes() const { return uint64_t(kTokens) * dim() * (fp8 ? 1 : 2); }
  int shift() const {
    if (page_shift >= 0) return page_shift;
    int s = 0;
    while ((uint64_t(1) << s) < block_bytes()) s++;
    return s;
  }

  uint64_t k_row_addr(int pos) const {
    return kKBase + (uint64_t(phys[pos / kTokens]) << shift()) +
           uint64_t(pos % kTokens) * dim() * (fp8 ? 1 : 2);
  }
  uint64_t v_row_addr(int pos) const {
    return kVBase + (uint64_t(phys[pos / kTokens]) << shift()) +
           uint64_t(pos % kTokens) * dim() * (fp8 ? 1 : 2);
  }

  void install_desc() const {
    uint32_t w[32];
    memset(w, 0, sizeof(w));
    uint32_t flags = uint32_t(fp8) | (uint32_t(mask) << 1) | (uint32_t(window_en) << 3) |
                     (uint32_t(append) << 4);
    w[0] = (tag & 0xFFFFu) | (flags << 16) | (opcode << 24);
    w[1] = uint32_t(groups & 0xF) | (uint32_t(tokens & 0xF) << 4) | (uint32_t(dcode) << 8) |
           (uint32_t(shift()) << 16) | (uint32_t(scale_shift) << 24);
    w[2] = len;
    w[3] = uint32_t(first() & 0xFFFF) | (part << 16);
    for (int i = 0; i < 4; i++) {
      int n = first() + i;
      w[4 + i] = (n <= last() && n < int(phys.size())) ? phys[n] : 0;
    }
    uint64_t addrs[8] = {kBtBase, kKBase, kVBase, kScaleBase, kQAddr, kOAddr, kLseAddr, kAppAddr};
    if (use_override) memcpy(addrs, addr_override, sizeof(addrs));
    for (int i = 0; i < 8; i++) {
      w[8 + 2 * i] = uint32_t(addrs[i]);
      w[9 + 2 * i] = uint32_t(addrs[i] >> 32);
    }
    w[24] = scale_c;
    w[25] = window;
    for (int i = 0; i < 8; i++) w[26 + i / 4] |= uint32_t(tree[i]) << (8 * (i % 4));
    w[28] = k_inv[0];
    w[29] = v_inv[0];
    w[30] = k_inv[1];
    w[31] = v_inv[1];
    ew_model_mem_write_block(kDescAddr, w, sizeof(w));
  }

  // Cache image, block table, scales, queries, append source and sentinels
  void install() const {
    int d = dim();
    int eb = fp8 ? 1 : 2;
    for (int pos = 0; pos < padded(); pos++) {
      std::vector<uint8_t> kr(d * eb);
      std::vector<uint8_t> vr(d * eb);
      for (int e = 0; e < d; e++) {
        uint16_t kx = k[pos * d + e];
        uint16_t vx = v[pos * d + e];
        if (fp8) {
          kr[e] = uint8_t(kx);
          vr[e] = uint8_t(vx);
        } else {
          kr[2 * e] = uint8_t(kx);
          kr[2 * e + 1] = uint8_t(kx >> 8);
          vr[2 * e] = uint8_t(vx);
          vr[2 * e + 1] = uint8_t(vx >> 8);
        }
      }
      ew_model_mem_write_block(k_row_addr(pos), kr.data(), kr.size());
      ew_model_mem_write_block(v_row_addr(pos), vr.data(), vr.size());
    }
    for (int n = 0; n <= last(); n++) {
      ew_model_mem_write32(kBtBase + 4 * uint64_t(n), phys[n]);
      uint64_t entry = kScaleBase + (uint64_t(phys[n]) << scale_shift);
      ew_model_mem_write32(entry, ks[n]);
      ew_model_mem_write32(entry + 4, vs[n]);
    }
    ew_model_mem_write_block(kQAddr, q.data(), q.size() * 2);
    ew_model_mem_write_block(kAppAddr, app.data(), app.size() * 2);
    std::vector<uint16_t> fill(64 * 256 + 64, kSentinel);
    ew_model_mem_write_block(kOAddr, fill.data(), fill.size() * 2);
    ew_model_mem_write_block(kLseAddr, fill.data(), 64 * 4 + 64);
    install_desc();
  }

  bool visible(int row, long pos) const {
    long i = row / groups;
    long qpos = long(len) - tokens + i;
    if (pos >= long(len)) return false;
    if (window_en && pos < qpos - long(window) + 1) return false;
    if (pos < long(len) - tokens || mask == 0) return true;
    long j = pos - (long(len) - tokens);
    if (mask == 1) return j <= i;
    return (tree[i] >> j) & 1;
  }

  double kval(int pos, int e) const {
    uint16_t x = k[pos * dim() + e];
    return fp8 ? fp8_value(uint8_t(x)) : bf16_value(x);
  }
  double vval(int pos, int e) const {
    uint16_t x = v[pos * dim() + e];
    return fp8 ? fp8_value(uint8_t(x)) : bf16_value(x);
  }

  // Float64 attention; seen[r] is false for a row that sees nothing
  void reference(std::vector<double> &out, std::vector<double> &lse, std::vector<bool> &seen) const {
    int d = dim();
    double c = fp32_value(scale_c);
    out.assign(rows() * d, 0.0);
    lse.assign(rows(), -INFINITY);
    seen.assign(rows(), false);
    for (int r = 0; r < rows(); r++) {
      std::vector<double> s(len, -INFINITY);
      double mx = -INFINITY;
      for (long pos = 0; pos < long(len); pos++) {
        if (!visible(r, pos)) continue;
        double acc = 0.0;
        for (int e = 0; e < d; e++) acc += bf16_value(q[r * d + e]) * kval(int(pos), e);
        acc *= c;
        if (fp8) acc *= fp32_value(ks[pos / kTokens]);
        s[pos] = acc;
        if (acc > mx) mx = acc;
        seen[r] = true;
      }
      if (!seen[r]) continue;
      double l = 0.0;
      std::vector<double> num(d, 0.0);
      for (long pos = 0; pos < long(len); pos++) {
        if (!visible(r, pos)) continue;
        double p = std::exp2(s[pos] - mx);
        l += p;
        double pv = fp8 ? p * fp32_value(vs[pos / kTokens]) : p;
        for (int e = 0; e < d; e++) num[e] += pv * vval(int(pos), e);
      }
      for (int e = 0; e < d; e++) out[r * d + e] = num[e] / l;
      lse[r] = std::log(2.0) * (mx + std::log2(l));
    }
  }

  uint16_t out_bits(int row, int e) const {
    uint16_t b[1];
    ew_model_mem_read_block(kOAddr + 2 * uint64_t(row * dim() + e), b, 2);
    return b[0];
  }
  uint32_t lse_bits(int row) const { return ew_model_mem_read32(kLseAddr + 4 * uint64_t(row)); }
};

// Compares every output against float64 within max_ulp, LSE within rel
int compare(const Scene &sc, const std::string &name, double max_ulp = 1.0,
            double lse_rel = 1e-6) {
  std::vector<double> out;
  std::vector<double> lse;
  std::vector<bool> seen;
  sc.reference(out, lse, seen);
  int d = sc.dim();
  int bad = 0;
  double worst = 0.0;
  for (int r = 0; r < sc.rows(); r++) {
    for (int e = 0; e < d; e++) {
      double got = bf16_value(sc.out_bits(r, e));
      double want = out[r * d + e];
      double dist = std::fabs(got - want) / bf16_ulp(want);
      if (std::isnan(dist)) dist = INFINITY;
      if (dist > worst) worst = dist;
      if (dist > max_ulp) {
        if (bad < 8) {
          printf("  %s row %d col %d model %.9g ref %.9g ulp %.3f\n", name.c_str(), r, e, got,
                 want, dist);
        }
        bad++;
      }
    }
    float l = fp32_value(sc.lse_bits(r));
    if (seen[r]) {
      double rel = std::fabs(l - lse[r]) / std::fmax(std::fabs(lse[r]), 1e-3);
      if (!(rel <= lse_rel)) {
        printf("  %s row %d LSE model %.9g ref %.9g\n", name.c_str(), r, double(l), lse[r]);
        bad++;
      }
    }
  }
  check(bad == 0, name + " against float64 (worst " + std::to_string(worst) + " ULP)");
  return bad;
}

int run(const Scene &sc) {
  sc.install_desc();
  return ew_model_run(kDescAddr);
}

void setup(Scene &sc, uint64_t seed) {
  ew_model_reset();
  sc.randomize(seed);
  sc.install();
}

bool outputs_untouched(const Scene &sc, int row_from) {
  for (int r = row_from; r < 64; r++) {
    if (sc.dim() <= 256 && sc.out_bits(r, 0) != kSentinel) return false;
    if (sc.lse_bits(r) != 0xDEADDEADu) return false;
  }
  return true;
}

// =============================================================================
// Kernel tests
// =============================================================================

// Entries of a generated table module, in order ("NN'hXXXX" lines)
std::vector<uint64_t> sv_table(const char *path) {
  std::vector<uint64_t> v;
  FILE *f = fopen(path, "r");
  if (!f) return v;
  char line[256];
  while (fgets(line, sizeof(line), f)) {
    unsigned width;
    char hexd[64];
    if (sscanf(line, " %u'h%63[0-9a-fA-F]", &width, hexd) == 2) v.push_back(strtoull(hexd, nullptr, 16));
  }
  fclose(f);
  return v;
}

void test_tables() {
  // T1 and D2 against long double (64-bit significand); each entry within
  // half an LSB plus the reference's own error
  long double worst_t1 = 0;
  long double worst_d2 = 0;
  for (int j = 0; j < 1024; j++) {
    long double t = std::exp2l((long double)j / 1024.0L) * std::ldexp(1.0L, 40);
    worst_t1 = std::fmax(worst_t1, std::fabs((long double)ew_k_table_exp2_coarse(j) - t));
  }
  for (int k = 0; k <= 1024; k++) {
    long double d = std::expm1l((long double)k / 1048576.0L * std::log(2.0L)) * std::ldexp(1.0L, 40);
    worst_d2 = std::fmax(worst_d2, std::fabs((long double)ew_k_table_exp2_fine(k) - d));
  }
  double worst_r = 0;
  double worst_g = 0;
  for (int j = 0; j <= 1024; j++) {
    double r = 16777216.0 / (1.0 + j / 1024.0);
    double g = std::log2(1.0 + j / 1024.0) * 1073741824.0;
    worst_r = std::fmax(worst_r, std::fabs(ew_k_table_recip(j) - r));
    worst_g = std::fmax(worst_g, std::fabs(ew_k_table_log2(j) - g));
  }
  printf("tables: max |T1 - 2^x 2^40| %.4f, |D2 - (2^x - 1) 2^40| %.4f, |R - 2^24/x| %.4f, "
         "|G - log2 x 2^30| %.4f\n", double(worst_t1), double(worst_d2), worst_r, worst_g);
  check(worst_t1 <= 0.5001L && worst_d2 <= 0.5001L && worst_r <= 0.5 && worst_g <= 0.5,
        "tables within half an LSB");
  check(ew_k_table_exp2_coarse(0) == (uint64_t(1) << 40) && ew_k_table_exp2_fine(0) == 0,
        "T1 and D2 start at 2^40 and 0");
  bool widths = true;
  for (int j = 0; j < 1024; j++) widths &= ew_k_table_exp2_coarse(j) < (uint64_t(1) << 41);
  for (int k = 0; k < 1024; k++) {
    widths &= ew_k_table_exp2_fine(k + 1) < (1u << 30);
    widths &= ew_k_table_exp2_fine(k + 1) - ew_k_table_exp2_fine(k) < (1u << 20);
  }
  check(widths, "T1 fits 41 bits, D2 30 bits, D2 steps below 2^20");
  check(ew_k_table_recip(0) == (1u << 24) && ew_k_table_recip(1024) == (1u << 23), "R ends");
  check(ew_k_table_log2(0) == 0 && ew_k_table_log2(1024) == (1u << 30), "G ends");

  // The generated RTL tables hold the model's entries
  std::vector<uint64_t> t1 = sv_table("rtl/ew_exp2_coarse_table.sv");
  std::vector<uint64_t> d2 = sv_table("rtl/ew_exp2_fine_table.sv");
  std::vector<uint64_t> rr = sv_table("rtl/ew_recip_table.sv");
  std::vector<uint64_t> gg = sv_table("rtl/ew_log2_table.sv");
  bool same = t1.size() == 1024 && d2.size() == 1025 && rr.size() == 1025 && gg.size() == 1025;
  for (size_t j = 0; same && j < 1024; j++) same &= t1[j] == ew_k_table_exp2_coarse(int(j));
  for (size_t j = 0; same && j < 1025; j++) {
    same &= d2[j] == ew_k_table_exp2_fine(int(j));
    same &= rr[j] == ew_k_table_recip(int(j));
    same &= gg[j] == ew_k_table_log2(int(j));
  }
  printf("RTL tables: T1 %zu, D2 %zu, R %zu, G %zu entries read\n", t1.size(), d2.size(),
         rr.size(), gg.size());
  check(same, "generated RTL tables equal the model's tables");

  // Reciprocal and log2 over every l mantissa step of 2^-13
  double worst_rc = 0;
  for (uint32_t f = 0; f < (1u << 23); f += 97) {
    uint32_t l = 0x3F800000u | f;
    double x = fp32_value(l);
    double rc = ew_k_recip(l) / 16777216.0;
    worst_rc = std::fmax(worst_rc, std::fabs(rc * x - 1.0));
  }
  printf("reciprocal: max relative error %.3e (2^%.2f)\n", worst_rc, std::log2(worst_rc));
  // Chord error 2^-22, entry rounding 2^-25 and the floored interpolation 2^-23
  double rc_bound = std::ldexp(1.0, -22) + std::ldexp(1.0, -23) + std::ldexp(1.0, -25);
  check(worst_rc < rc_bound, "reciprocal relative error within the table bound");
}

// rne(y / 2^drop) of an integer y
uint64_t rne_shift(uint64_t y, int drop) {
  uint64_t q = y >> drop;
  uint64_t rem = y & ((uint64_t(1) << drop) - 1);
  uint64_t half = uint64_t(1) << (drop - 1);
  if (rem > half || (rem == half && (q & 1))) q++;
  return q;
}

void test_exp2() {
  // y against 2^(f / 2^32) 2^40 in long double, and p and p24 against 2^x,
  // over random points of [-126, 0] and points around every table step
  std::mt19937_64 rng(7);
  long double worst_y = 0;
  long double worst_p = 0;
  long double worst_p24 = 0;
  int64_t worst_x = 0;
  long n = 0;
  long from_y_bad = 0;
  auto probe = [&](int64_t x) {
    uint32_t f = uint32_t(x & 0xFFFFFFFFu);
    int64_t i = x >> 32;
    uint64_t y = ew::exp2_y(f);
    long double want_y = std::exp2l((long double)f / 4294967296.0L) * std::ldexp(1.0L, 40);
    long double ey = std::fabs((long double)y - want_y);
    if (ey > worst_y) worst_y = ey;
    uint64_t p = ew_k_exp2(x);
    uint32_t p24 = ew_k_exp2_sum(x);
    long double want = std::exp2l((long double)x / 4294967296.0L);
    long double rp = std::fabs(x40_value(p) - want) / want;
    long double rp24 = std::fabs((long double)fp32_value(p24) - want) / want;
    if (rp > worst_p) {
      worst_p = rp;
      worst_x = x;
    }
    if (rp24 > worst_p24) worst_p24 = rp24;
    // Both roundings straight from y
    uint64_t q = rne_shift(y, 9);
    int64_t e = i + 127;
    if (q >> 32) {
      q >>= 1;
      e++;
    }
    uint64_t q24 = rne_shift(y, 17);
    int64_t e24 = i + 127;
    if (q24 >> 24) {
      q24 >>= 1;
      e24++;
    }
    if (p != ((uint64_t(e) << 31) | (q & 0x7FFFFFFFu)) ||
        p24 != ((uint32_t(e24) << 23) | (uint32_t(q24) & 0x7FFFFFu))) {
      from_y_bad++;
    }
    n++;
  };
  for (int i = 0; i < 4000000; i++) probe(-int64_t(rng() % ((uint64_t(126) << 32) + 1)));
  for (int64_t j = 0; j <= 4096; j++) {
    for (int64_t off = -3; off <= 3; off++) {
      int64_t x = -(j << 20) + off;
      if (x <= 0 && x >= -(int64_t(126) << 32)) probe(x);
    }
  }
  for (int64_t k = 0; k < 1024; k++) {
    for (int64_t u : {0, 1, 2047, 2048, 4095}) probe(-int64_t(1) - ((k << 12) | u));
  }
  printf("exp2: %ld points, max |y - 2^f 2^40| %.4f LSB, p max relative error %.3Le (2^%.2f) "
         "at x = %lld, p24 %.3Le (2^%.2f)\n", n, double(worst_y), worst_p,
         double(std::log2(worst_p)), static_cast<long long>(worst_x), worst_p24,
         double(std::log2(worst_p24)));
  // y: T1 and D2 entries half an LSB each, D2 chord error below 2^-4 LSB, the
  // two floors one LSB each, the truncated T1 >> 9 under 0.36 LSB; V's error
  // counts up to twice in y: 0.5 + 2 (0.5 + 0.03 + 1) + 1 + 0.36 = 4.9 LSB
  check(worst_y < 4.9L, "exp2 y within 4.9 LSB of 2^40 y (2^-37.7 relative)");
  check(worst_p < std::ldexp(1.0L, -32) + std::ldexp(4.9L, -40), "p within half an X40 ULP plus y");
  check(worst_p24 < std::ldexp(1.0L, -24) + std::ldexp(4.9L, -40), "p24 within half an FP32 ULP plus y");
  check(from_y_bad == 0, "p and p24 rounded from y directly (" + std::to_string(from_y_bad) + " bad)");

  // Exact points and the flush floor
  check(ew_k_exp2(0) == 0x3F80000000ull, "exp2(0) = 1");
  check(ew_k_exp2_sum(0) == 0x3F800000u, "p24(0) = 1");
  check(ew_k_exp2(-(int64_t(1) << 32)) == 0x3F00000000ull, "exp2(-1) = 0.5");
  check(ew_k_exp2(-(int64_t(64) << 32)) == (uint64_t(63) << 31), "exp2(-64) = 2^-64");
  check(ew_k_exp2_sum(-(int64_t(64) << 32)) == 0x1F800000u, "p24(-64) = 2^-64");
  check(ew_k_exp2(-(int64_t(65) << 32)) == (uint64_t(62) << 31), "exp2(-65) = 2^-65, kept");
  check(ew_k_exp2(-(int64_t(126) << 32)) == (uint64_t(1) << 31), "exp2(-126) = 2^-126, exponent field 1");
  check(ew_k_exp2_sum(-(int64_t(126) << 32)) == 0x00800000u, "p24(-126) = 2^-126");
  // i = -127 with f just below 1: 2^(-126 - 2^-32) would round to 2^-126 but flushes
  check(ew_k_exp2(-(int64_t(126) << 32) - 1) == 0 && ew_k_exp2_sum(-(int64_t(126) << 32) - 1) == 0,
        "exp2 at i = -127 flushes");
  check(ew_k_exp2(-(int64_t(127) << 32)) == 0 && ew_k_exp2_sum(-(int64_t(127) << 32)) == 0,
        "exp2(-127) flushes");
  // x = -126 + 2^-32 lies in i = -126, f = 2^32 - 1 rounds p24 up: 2^-126 x (2 - 2^-32) carries
  check(ew_k_exp2_sum(-(int64_t(126) << 32) + int64_t(0xFFFFFFFF)) == 0x01000000u,
        "p24 carry at i = -126 raises the exponent to 2");
  check(ew_k_exp2(-(int64_t(1) << 48)) == 0, "exp2 of the most negative score flushes");
  // x = -2^-32: i = -1 and y = 2^41 - 356, so y / 2^9 = 2^32 - 0.70 rounds to
  // 2^32 - 1 (p one X40 ULP below 1) and y / 2^17 carries (p24 = 1)
  check(ew_k_exp2(-1) == 0x3F7FFFFFFFull, "p(-2^-32) one ULP below 1");
  check(ew_k_exp2_sum(-1) == 0x3F800000u, "p24(-2^-32) rounds up to 1 with the carry");
  // x = -2^-22: 1 - 2^-22 ln 2 lies 0.54 ULP below the X40 value 1 - 2^-22 ln2 rounded
  uint64_t pm = ew_k_exp2(-(int64_t(1) << 10));
  long double want = std::exp2l(-std::ldexp(1.0L, -22));
  check(std::fabs(x40_value(pm) - want) <= std::ldexp(0.51L, -32), "p(-2^-22) nearest below 1");
}

void test_rounding() {
  const uint32_t one = 0x3F800000u;
  const uint32_t ulp24 = 0x33800000u;  // 2^-24
  const uint32_t ulp24x3 = 0x34400000u;  // 3 x 2^-24
  check(ew_k_add32(one, ulp24) == one, "rnd32 tie to even, down");
  check(ew_k_add32(one, ulp24x3) == 0x3F800002u, "rnd32 tie to even, up");
  check(ew_k_add32(0x3F800001u, ulp24) == 0x3F800002u, "rnd32 tie from odd rounds up");
  check(ew_k_add32(0x3FFFFFFFu, ulp24) == 0x40000000u, "rnd32 carry into the exponent");
  check(ew_k_add32(one, 0x33800001u) == 0x3F800001u, "rnd32 above the tie rounds up");
  check(ew_k_add32(one, 0x00400000u) == one, "subnormal operand is zero");
  check(ew_k_add32(0x3F800000u, 0xBF800000u) == 0u, "x + -x = +0");
  check(ew_k_add32(0x80000000u, 0x80000000u) == 0x80000000u, "-0 + -0 = -0");
  check(ew_k_add32(0x80000000u, 0x00000000u) == 0u, "-0 + +0 = +0");
  check(ew_k_add32(0x7F800000u, 0xFF800000u) == 0x7FC00000u, "inf - inf is the canonical NaN");
  check(ew_k_add32(0x7FA00001u, one) == 0x7FC00000u, "NaN operand gives the canonical NaN");
  check(ew_k_add32(0x7F7FFFFFu, 0x73000000u) == 0x7F800000u, "max + half ULP overflows");
  check(ew_k_add32(0x7F7FFFFFu, 0x72FFFFFFu) == 0x7F7FFFFFu, "max + under half ULP stays");
  // 2^-126 - 2^-150 rounds up to 2^-126 and is kept, 2^-126 - 2^-149 is not
  check(ew_k_add32(0x00800000u, 0x80000000u) == 0x00800000u, "2^-126 kept");
  check(ew_k_add32(0x00800001u, 0x80800000u) == 0u, "difference below 2^-126 flushes");
  check(ew_k_mul32(0x00800000u, 0x3F000000u) == 0u, "2^-127 flushes to +0");
  check(ew_k_mul32(0x80800000u, 0x3F000000u) == 0x80000000u, "flush keeps the sign");
  check(ew_k_mul32(0x00FFFFFFu, 0x3F7FFFFFu) == 0x00FFFFFEu, "near 2^-125 stays normal");
  // (2^-126)(2 - 2^-23)(1 - 2^-24) = 2^-126(2 - 2^-23 - 2^-23 + ...) just below the tie
  check(ew_k_mul32(0x00800001u, 0x3F7FFFFFu) == 0x00800000u, "rounds down to 2^-126, kept");
  check(ew_k_mul32(0x00800001u, 0x3F7FFFFEu) == 0x00800000u, "rounds up to 2^-126, kept");
  check(ew_k_mul32(0x00800000u, 0x3F7FFFFFu) == 0u, "exact below 2^-126 flushes");
  check(ew_k_mul32(0x7F000000u, 0x40000000u) == 0x7F800000u, "2^127 x 2 overflows");
  check(ew_k_mul32(0x7F800000u, 0u) == 0x7FC00000u, "inf x 0 is NaN");
  check(ew_k_mul32(0xBF800000u, 0u) == 0x80000000u, "-1 x +0 = -0");

  // rnd16 through the normalizer with l = 1 (rc = 2^24, e = 0)
  check(ew_k_recip(one) == (1u << 24), "recip(1) = 2^24");
  check(ew_k_normalize(wacc_of32(0x3F808000u), one) == 0x3F80, "rnd16 tie to even, down");
  check(ew_k_normalize(wacc_of32(0x3F818000u), one) == 0x3F82, "rnd16 tie to even, up");
  check(ew_k_normalize(wacc_of32(0x3F808001u), one) == 0x3F81, "rnd16 above the tie");
  check(ew_k_normalize(wacc_of32(0x3FFFFFFFu), one) == 0x4000, "rnd16 carry into the exponent");
  check(ew_k_normalize(wacc_of32(0x7F7FFFFFu), one) == 0x7F80, "rnd16 overflow to infinity");
  check(ew_k_normalize(wacc_of32(0xFF7F0000u), one) == 0xFF7F, "rnd16 largest finite kept");
  check(ew_k_normalize(wacc_of32(0x00800000u), 0x40000000u) == 0x0000, "rnd16 flush below 2^-126");
  check(ew_k_normalize(wacc_of32(0x80800000u), 0x40000000u) == 0x8000, "rnd16 flush keeps the sign");
  check(ew_k_normalize(wacc(5, 0, true), one) == 0x7FC0, "rnd16 NaN");
  check(ew_k_normalize(wacc(0, 100), one) == 0x0000, "man 0 gives +0");
  check(ew_k_normalize(wacc_of32(0x40400000u), 0x40400000u) == 0x3F80, "3 / 3 = 1");
  check(ew_k_normalize(wacc_of32(0x40A00000u), 0x40000000u) == 0x4020, "5 / 2 = 2.5");
  // A 47-bit man keeps every bit up to the single rounding: (2^46 + 2^38 + 1) 2^-46
  check(ew_k_normalize(wacc((int64_t(1) << 46) + (int64_t(1) << 38) + 1, -46), one) == 0x3F81,
        "47-bit man rounded once, above the tie");
  check(ew_k_normalize(wacc(-(int64_t(1) << 46) - (int64_t(1) << 38), -46), one) == 0xBF80,
        "negative man, tie to even");

  // rnd40 through p x b against the exact product (independent rounding)
  std::mt19937_64 rng(5);
  int bad40 = 0;
  for (int it = 0; it < 1000000; it++) {
    uint64_t p = (uint64_t(rng() % 254 + 1) << 31) | (rng() & 0x7FFFFFFFu) | ((rng() & 1) << 39);
    uint32_t b = uint32_t(rng() % 254 + 1) << 23 | uint32_t(rng() & 0x7FFFFFu) | uint32_t(rng() & 1) << 31;
    if (it % 4 == 0) b &= 0xFFFF0000u;  // short significands give exact ties
    uint64_t got = ew_k_mul40(p, b);
    uint64_t ps;
    int pe;
    x40_parts(p, &ps, &pe);
    u128 mag = u128(ps) * ((b & 0x7FFFFF) | 0x800000);
    int e = pe + int((b >> 23) & 0xFF) - 150;  // exact value mag * 2^e
    bool neg = ((p >> 39) ^ (b >> 31)) & 1;
    // Nearest 32-bit significand, ties to even, checked by distance
    int top = 127 - __builtin_clzll(uint64_t(mag >> 64)) ;
    if ((mag >> 64) == 0) top = 63 - __builtin_clzll(uint64_t(mag));
    int sh = top - 31;
    u128 lo = mag >> sh;
    u128 rem = mag - (lo << sh);
    u128 half = u128(1) << (sh - 1);
    u128 q = (rem > half || (rem == half && (lo & 1))) ? lo + 1 : lo;
    int qe = e + sh;
    if (q >> 32) {
      q >>= 1;
      qe++;
    }
    int be = qe + 31 + 127;
    uint64_t want;
    if (be < 1) want = 0;
    else if (be >= 255) want = 0x7F80000000ull;
    else want = (uint64_t(be) << 31) | (uint64_t(q) & 0x7FFFFFFFu);
    want |= uint64_t(neg) << 39;
    if (got != want) {
      if (bad40 < 4) printf("  rnd40 p %s b %s got %s want %s\n", hex(p).c_str(), hex(b).c_str(),
                            hex(got).c_str(), hex(want).c_str());
      bad40++;
    }
  }
  check(bad40 == 0, "rnd40 of p x b nearest even, flush and overflow, 10^6 products");
  check(ew_k_mul40(0x7F00000001ull, 0x3F800000u) == 0x7F00000001ull, "X40 x 1 exact");
  check(ew_k_mul40(0x7F00000001ull, 0x3F000000u) == 0x7E80000001ull, "X40 x 0.5 exact");
  // (1 + 2^-31)(1 + 2^-23) = 1 + 2^-23 + 2^-31 + 2^-54: above the tie at 2^-31 rounds up
  check(ew_k_mul40(0x7F00000001ull, 0x3F800001u) == 0x7F00000101ull, "rnd40 below the tie");
  // (1 + 2^-31) x 1.5 = 1.5 + 1.5 2^-31, sig ...1 + 0.5 ULP tie rounds to even
  check(ew_k_mul40(0x7F00000001ull, 0x3FC00000u) == 0x7F40000002ull, "rnd40 tie to even");
  check(ew_k_mul40(0x0080000000ull, 0x3F000000u) == 0u, "rnd40 flush below 2^-126");
  check(ew_k_mul40(0x00FFFFFFFFull, 0x3F7FFFFFu) == 0x00FFFFFEFFull, "near 2^-125 stays normal");
  check(ew_k_mul40(0x00FFFFFFFFull, 0x3F000000u) == 0u, "just below 2^-126 flushes");
  check(ew_k_mul40(0x0080000000ull, 0x3F7FFFFFu) == 0u, "exact below 2^-126 flushes");
  check(ew_k_mul40(0x7F7FFFFFFFull, 0x40000000u) == 0x7F80000000ull, "rnd40 overflow");
  check(ew_k_mul40(0x7F80000000ull, 0u) == 0x7FC0000000ull, "inf x 0 is NaN");
  check(ew_k_mul40(0x7F00000000ull, 0x7FC00000u) == 0x7FC0000000ull, "NaN scale");
  check(ew_k_mul40(0u, 0x7F800000u) == 0x7FC0000000ull, "0 x inf is NaN");
  check(ew_k_mul40(0x7F00000000ull, 0xFF800000u) == 0xFF80000000ull, "1 x -inf");

  // Rescale of l (FP32)
  check(ew_k_rescale(0x3F800000u, 3) == 0x3E000000u, "1 x 2^-3");
  check(ew_k_rescale(0x3F800000u, 127) == 0u, "rescale flush");
  check(ew_k_rescale(0x7F000000u, 255) == 0u, "shift of 255 clears");
  check(ew_k_rescale(0x7FC00000u, 300) == 0x7FC00000u, "NaN stays NaN");

  // Page sum order: p2 + p3 is formed before it meets p0, a running sum would lose it
  uint32_t p16[16];
  for (int i = 0; i < 16; i++) p16[i] = 0;
  p16[0] = one;
  p16[2] = ulp24;
  p16[3] = ulp24;
  check(ew_k_page_sum(p16) == 0x3F800001u, "page sum tree order");
  p16[1] = ulp24;
  check(ew_k_page_sum(p16) == 0x3F800001u, "page sum tie at level 1 rounds to even");
}

// Exact value of an accumulator as i128 at LSB weight 2^lsb (exp >= lsb)
i128 wacc_exact(uint64_t w, int lsb) { return i128(wacc_man(w)) << (wacc_exp(w) - lsb); }

void test_wacc() {
  const uint64_t fresh = wacc(0, -2048);
  check(ew_k_wacc_fresh() == fresh, "fresh accumulator: man 0, exp -2048");
  // Rescale and scale
  check(ew_k_wacc_rescale(wacc(12345, -40), 3) == wacc(12345, -43), "rescale by 3");
  check(ew_k_wacc_rescale(wacc(12345, -40), 0) == wacc(12345, -40), "rescale by 0");
  check(ew_k_wacc_rescale(wacc(12345, -40), 254) == wacc(12345, -294), "rescale by 254 keeps");
  check(ew_k_wacc_rescale(wacc(12345, -40), 255) == fresh, "rescale code 255 clears");
  check(ew_k_wacc_rescale(wacc(-7, -1900), 148) == wacc(-7, -2048), "rescale to exactly -2048 kept");
  check(ew_k_wacc_rescale(wacc(-7, -1900), 149) == fresh, "rescale below -2048 clears");
  check(ew_k_wacc_rescale(wacc(9, -40, true), 255) == wacc(9, -40, true), "NaN unchanged by rescale");
  check(ew_k_wacc_scale(wacc(9, -40), 1000) == wacc(9, -1040), "scale by 1000");
  check(ew_k_wacc_scale(wacc(9, -40), 2009) == fresh, "scale below -2048 clears");
  check(ew_k_wacc_scale(wacc(9, -40), 2147483647) == fresh, "scale by 2^31 - 1 clears");
  check(ew_k_wacc_scale(wacc(9, -40, true), 5000) == wacc(9, -40, true), "NaN unchanged by scale");

  // Add of one product
  const uint64_t one40 = 0x3F80000000ull;
  check(ew_k_wacc_fma(fresh, one40, 0x3F80) == wacc(int64_t(1) << 43, -43), "0 + 1 x 1: B = 2^43, ep = -43");
  check(ew_k_wacc_fma(fresh, one40 | (uint64_t(1) << 39), 0x3F80) == wacc(-(int64_t(1) << 43), -43),
        "negative product");
  check(ew_k_wacc_fma(wacc(77, -50), 0u, 0x3F80) == wacc(77, -50), "p zero leaves it unchanged");
  check(ew_k_wacc_fma(wacc(77, -50), one40, 0x8000) == wacc(77, -50), "v zero leaves it unchanged");
  check(ew_k_wacc_fma(wacc(77, -50), one40, 0x7FC1) == wacc(77, -50, true), "NaN value sets nan");
  check(ew_k_wacc_fma(wacc(77, -50), one40, 0xFF80) == wacc(77, -50, true), "inf value sets nan");
  check(ew_k_wacc_fma(wacc(77, -50), 0x7F80000000ull, 0x3F80) == wacc(77, -50, true), "inf pv sets nan");
  check(ew_k_wacc_fma(wacc(77, -50), 0xFFC0000000ull, 0x0000) == wacc(77, -50, true), "NaN pv, v zero sets nan");
  check(ew_k_wacc_fma(wacc(1, -50, true), one40, 0x3F80) == wacc(1, -50, true), "NaN freezes man and exp");
  check(ew_k_wacc_fma(wacc(1, -50, true), one40, 0x7FC0) == wacc(1, -50, true), "NaN stays frozen");
  check(ew_k_wacc_fma(wacc(0, 100), one40, 0x3F80) == wacc(int64_t(1) << 43, -43),
        "zero man takes the product at its own exponent");
  check(ew_k_wacc_fma(wacc(0, -2048), one40, 0x3F80) == wacc(int64_t(1) << 43, -43), "fresh takes it too");

  // 1 + small terms: 2^-50 and -2^-50 round to 0, half an LSB ties to even
  uint64_t a1 = ew_k_wacc_fma(fresh, one40, 0x3F80);
  check(ew_k_wacc_fma(a1, 0x2680000000ull, 0x3F80) == a1, "2^-50 rounds to 0");
  check(ew_k_wacc_fma(a1, 0xA680000000ull, 0x3F80) == a1, "-2^-50 rounds to 0");
  check(ew_k_wacc_fma(a1, 0x2980000000ull, 0x3F80) == a1, "half an LSB ties to even (0)");
  check(ew_k_wacc_fma(a1, 0x2A40000000ull, 0x3F80) == wacc((int64_t(1) << 43) + 2, -43),
        "1.5 LSB ties to even (2)");
  check(ew_k_wacc_fma(a1, 0xAA40000000ull, 0x3F80) == wacc((int64_t(1) << 43) - 2, -43),
        "-1.5 LSB ties to even (-2)");
  check(ew_k_wacc_fma(a1, 0xA9A0000000ull, 0x3F80) == wacc((int64_t(1) << 43) - 1, -43),
        "-0.625 LSB rounds to -1");
  // Signed nearest even right shift
  check(ew::rsh(-3, 1) == -2 && ew::rsh(-1, 1) == 0 && ew::rsh(-5, 1) == -2 && ew::rsh(5, 1) == 2 &&
            ew::rsh(3, 1) == 2 && ew::rsh(7, 2) == 2 && ew::rsh(6, 2) == 2 && ew::rsh(10, 2) == 2 &&
            ew::rsh(-7, 2) == -2 && ew::rsh(123, 0) == 123 && ew::rsh(int64_t(1) << 46, 48) == 0 &&
            ew::rsh(int64_t(3) << 46, 48) == 1 && ew::rsh(-(int64_t(1) << 46), 80) == 0,
        "rsh nearest even for both signs");
  // man at 2^45 is big: exp rises by one before the add
  check(ew_k_wacc_fma(wacc(int64_t(1) << 45, -43), one40, 0x3F80) ==
            wacc((int64_t(1) << 44) + (int64_t(1) << 42), -42), "big man shifts first");
  check(ew_k_wacc_fma(wacc((int64_t(1) << 45) - 1, -43), one40, 0x3F80) ==
            wacc((int64_t(1) << 45) - 1 + (int64_t(1) << 43), -43), "man below 2^45 stays");
  check(ew_k_wacc_fma(wacc(-(int64_t(1) << 45), -43), one40, 0x3F80) ==
            wacc(-(int64_t(1) << 45) + (int64_t(1) << 43), -43), "man at -2^45 is not big");
  // -2^45 - 1 halves to -2^44 - 0.5, a tie that goes to the even -2^44
  check(ew_k_wacc_fma(wacc(-(int64_t(1) << 45) - 1, -43), one40, 0x3F80) ==
            wacc(-(int64_t(1) << 44) + (int64_t(1) << 42), -42), "man below -2^45 is big");

  // Sequences of products against the exact rational sum: each add rounds
  // both operands to 2^enew, half an LSB each, so |exact - acc| <= sum of 2^enew
  std::mt19937_64 rng(21);
  std::normal_distribution<double> normal(0.0, 1.0);
  int bad = 0;
  long adds = 0;
  long double worst_rel = 0;
  for (int seq = 0; seq < 400; seq++) {
    const int lsb = -90;
    uint64_t acc = fresh;
    i128 exact = 0;
    i128 bound = 0;
    int len = 1 + int(rng() % 6000);
    bool same_sign = seq % 10 == 0;
    int pspread = 1 + int(rng() % 30);
    for (int t = 0; t < len; t++) {
      uint64_t p = (uint64_t(127 - rng() % pspread) << 31) | (rng() & 0x7FFFFFFFu);
      uint16_t v = bf16_of(same_sign ? std::fabs(normal(rng)) + 1e-3 : normal(rng));
      if ((v & 0x7F80) == 0) v = 0x3F80;
      acc = ew_k_wacc_fma(acc, p, v);
      uint64_t ps;
      int pe;
      x40_parts(p, &ps, &pe);
      int ve = int((v >> 7) & 0xFF) - 134;
      i128 term = i128(ps * ((v & 0x7F) | 0x80)) << (pe + ve - lsb);
      exact += (v >> 15) ? -term : term;
      bound += i128(1) << (wacc_exp(acc) - lsb);
      adds++;
    }
    i128 diff = exact - wacc_exact(acc, lsb);
    if (diff < -bound || diff > bound) bad++;
    long double ev = std::ldexp((long double)exact, lsb);
    long double dv = std::ldexp((long double)diff, lsb);
    if (ev != 0 && same_sign) worst_rel = std::fmax(worst_rel, std::fabs(dv / ev));
  }
  printf("wide accumulator: %ld adds in 400 sequences, %d outside the bound, same-sign "
         "relative error at most 2^%.1f\n", adds, bad, double(std::log2(worst_rel + 1e-300L)));
  check(bad == 0, "wide accumulator against exact sums");
  check(worst_rel < std::ldexp(1.0L, -30), "same-sign sums keep 2^-30 relative");

  // Headroom: 10^5 largest products of one sign never leave 48 bits
  uint64_t big_pos = fresh;
  uint64_t big_neg = fresh;
  for (int t = 0; t < 100000; t++) {
    big_pos = ew_k_wacc_fma(big_pos, 0x7F7FFFFFFFull, 0x3FFF);
    big_neg = ew_k_wacc_fma(big_neg, 0x7F7FFFFFFFull, 0xBFFF);
  }
  check(wacc_man(big_pos) > 0 && wacc_man(big_neg) < 0, "10^5 largest products stay in range");

  // Wide add: an operand moves up one step only at |man| >= 2^45, an operand
  // at zero leaves the exponent to the other, both floored,
  // 0 <= exact - sum < 2^(exp + 1)
  bad = 0;
  int zeros = 0;
  for (int it = 0; it < 200000; it++) {
    int64_t mx = int64_t(rng() & ((uint64_t(1) << 47) - 1)) - (int64_t(1) << 46);
    int64_t my = int64_t(rng() & ((uint64_t(1) << 47) - 1)) - (int64_t(1) << 46);
    mx >>= rng() % 47;
    my >>= rng() % 47;
    if (it % 8 == 0) mx = -(int64_t(1) << 46);
    if (it % 8 == 1) my = (int64_t(1) << 46) - 1;
    int ex = -100 + int(rng() % 60);
    int ey = ex - 60 + int(rng() % 120);
    uint64_t x = wacc(mx, ex);
    uint64_t y = wacc(my, ey);
    uint64_t r = ew_k_wacc_add(x, y);
    int lsb = std::min(ex, ey);
    i128 diff = wacc_exact(x, lsb) + wacc_exact(y, lsb) - wacc_exact(r, lsb);
    int bx = (mx < -(int64_t(1) << 45) || mx >= (int64_t(1) << 45)) ? 1 : 0;
    int by = (my < -(int64_t(1) << 45) || my >= (int64_t(1) << 45)) ? 1 : 0;
    int want = std::max(ex + bx, ey + by);
    if (mx == 0 && my != 0) want = ey + by;
    if (my == 0 && mx != 0) want = ex + bx;
    if (mx == 0 || my == 0) zeros++;
    bool ok = wacc_exp(r) == want && diff >= 0 &&
              diff < (i128(1) << (wacc_exp(r) + 1 - lsb)) && !wacc_nan(r);
    if (!ok) bad++;
  }
  check(bad == 0 && zeros > 100, "wide add against exact sums, 2 x 10^5 pairs");
  check(ew_k_wacc_add(wacc(3, -10, true), wacc(4, -10)) == wacc(7, -10, true), "wide add keeps nan");
  check(ew_k_wacc_add(fresh, fresh) == fresh, "two fresh accumulators");
  check(ew_k_wacc_add(wacc(int64_t(1) << 45, -10), wacc(3, -10)) == wacc((int64_t(1) << 44) + 1, -9),
        "big operand moves both up one step");

  // Operands at zero take no part in the exponent
  const int64_t small = int64_t(1) << 43;
  check(ew_k_wacc_add(wacc(0, -43), wacc(small, -93)) == wacc(small, -93),
        "cancelled partial as x keeps 2^-50");
  check(ew_k_wacc_add(wacc(small, -93), wacc(0, -43)) == wacc(small, -93),
        "cancelled partial as y keeps 2^-50");
  check(ew_k_wacc_add(wacc(-3, -2000), wacc(0, 200)) == wacc(-3, -2000),
        "zero at a far larger exponent keeps the smallest step");
  check(ew_k_wacc_add(wacc(0, -43), wacc(0, -93)) == wacc(0, -43) &&
            ew_k_wacc_add(wacc(0, -93), wacc(0, -43)) == wacc(0, -43),
        "two zeros keep the larger exponent");
  check(ew_k_wacc_add(wacc(0, -43, true), wacc(small, -93)) == wacc(small, -93, true) &&
            ew_k_wacc_add(wacc(small, -93), wacc(0, -43, true)) == wacc(small, -93, true),
        "nan with man 0 takes no part in the exponent");
  check(ew_k_wacc_add(wacc(0, -43, true), wacc(0, -93)) == wacc(0, -43, true),
        "nan with man 0 beside a zero");
  check(ew_k_wacc_add(wacc(int64_t(1) << 45, -10), wacc(0, 50)) == wacc(int64_t(1) << 44, -9) &&
            ew_k_wacc_add(wacc(0, 50), wacc(-(int64_t(1) << 46), -10)) ==
                wacc(-(int64_t(1) << 45), -9),
        "big operand beside a zero moves up one step alone");
  check(ew_k_wacc_add(wacc(0, -100), wacc(int64_t(1) << 45, -10)) == wacc(int64_t(1) << 44, -9),
        "big operand beside a lower zero");

  // 300 merges of similar values keep the bank's precision
  uint64_t bank = wacc(int64_t(5) << 42, -40);
  i128 exact = i128(5) << 42;
  for (int i = 0; i < 300; i++) {
    int64_t m = int64_t(rng() % (uint64_t(1) << 44)) - (int64_t(1) << 43);
    bank = ew_k_wacc_add(bank, wacc(m, -40));
    exact += m;
  }
  i128 drift = exact - wacc_exact(bank, -40);
  check(drift >= 0 && drift < (i128(600) << 1) && wacc_exp(bank) <= -37,
        "300 merges lose at most a few LSBs and the exponent follows the value");
  check(ew_k_wacc_add(wacc(-1, -10), wacc(-(int64_t(1) << 46), 200)) ==
            wacc(-1 - (int64_t(1) << 45), 201), "shift of 211 gives -1");
}

// Exact dot product of BF16 rows in units of 2^(E - 328), terms below one unit
// left out (far below the LSB of S at 2^(E - 290))
i128 exact_dot(const uint16_t *q, const uint16_t *k, int d, int e_bound) {
  i128 sum = 0;
  for (int i = 0; i < d; i++) {
    int eq = (q[i] >> 7) & 0xFF;
    int ek = (k[i] >> 7) & 0xFF;
    if (eq == 0 || ek == 0) continue;
    // value = mq mk 2^(eq + ek - 268), in units: shifted by eq + ek - 268 - (E - 328)
    int sh = eq + ek + 60 - e_bound;
    if (sh < 0) continue;
    i128 t = i128((q[i] & 0x7F) | 0x80) * ((k[i] & 0x7F) | 0x80);
    t <<= sh;
    sum += ((q[i] ^ k[i]) & 0x8000) ? -t : t;
  }
  return sum;
}

// Packed combined scale fields
uint32_t cs_man(uint64_t cs) { return uint32_t(cs & 0xFFFFFFFFu); }
bool cs_sign(uint64_t cs) { return (cs >> 32) & 1; }
bool cs_zero(uint64_t cs) { return (cs >> 33) & 1; }
bool cs_bad(uint64_t cs) { return (cs >> 34) & 1; }
int cs_exp(uint64_t cs) { return int(int16_t(uint16_t(cs >> 48))); }
uint64_t cs_bits(uint32_t man, bool sign, int exp) {
  return man | (uint64_t(sign) << 32) | (uint64_t(uint16_t(int16_t(exp))) << 48);
}

// The score from S and sign * man * 2^exp by the definition, with a 128-bit product
int64_t score_parts(int64_t sum, int e_bound, uint64_t man, bool sign, int exp) {
  const i128 hi = (i128(1) << 47) - 1;
  const i128 lo = -(i128(1) << 47);
  if (man == 0 || sum == 0) return 0;
  i128 prod = i128(man) * sum;
  if (sign) prod = -prod;
  int shift = exp + e_bound - 258;
  if (shift > 0) {
    for (int i = 0; i < shift; i++) {
      prod *= 2;
      if (prod > hi || prod < lo) return prod > 0 ? int64_t(hi) : int64_t(lo);
    }
    return int64_t(prod);
  }
  // floor(prod / 2^-shift) toward minus infinity
  for (int i = 0; i < -shift && prod != 0 && prod != -1; i++) {
    prod = (prod >= 0) ? prod / 2 : -((-prod + 1) / 2);
  }
  if (prod > hi) return int64_t(hi);
  if (prod < lo) return int64_t(lo);
  return int64_t(prod);
}

int64_t score_of(int64_t sum, int e_bound, uint64_t cs) {
  if (cs_zero(cs) || cs_bad(cs)) return 0;
  return score_parts(sum, e_bound, cs_man(cs), cs_sign(cs), cs_exp(cs));
}

// BF16 of sig (hidden bit included, 128..255) at exponent field e
uint16_t bf16_bits(bool neg, int sig, int e) {
  return uint16_t((neg ? 0x8000 : 0) | (e << 7) | (sig & 0x7F));
}

void test_scores() {
  const uint32_t one = 0x3F800000u;
  std::vector<uint16_t> q(256, 0);
  std::vector<uint16_t> k(256, 0);

  // Hand values: 1.5 x 2 - 0.5 x 1 = 2.5, E = 127 + 128, one LSB of S 2^-35
  q[0] = 0x3FC0;
  q[1] = 0xBF00;
  k[0] = 0x4000;
  k[1] = 0x3F80;
  check(ew_k_max_exp16(q.data(), 64) == 127 && ew_k_max_exp16(k.data(), 64) == 128, "Eq and Ek");
  check(ew_k_score_sum(q.data(), k.data(), 64) == (int64_t(5) << 34), "S of 2.5 is 5 x 2^34");
  check(ew_k_score(q.data(), k.data(), 64, one, 0, 0) == (int64_t(5) << 31), "s = 2.5");
  check(ew_k_score(q.data(), k.data(), 64, 0xC0000000u, 0, 0) == -(int64_t(5) << 32), "c = -2 gives -5");
  check(ew_k_score(q.data(), k.data(), 64, one, 0x3E800000u, 1) == (int64_t(5) << 29),
        "FP8 ks = 1/4 gives 0.625");
  check(ew_k_score(q.data(), k.data(), 64, one, 0x40000000u, 0) == (int64_t(5) << 31),
        "ks is not read with BF16 keys");

  // Alignment limit: 1 x 1 sets the bound, 255 x 255 at sh = 37 keeps one LSB
  std::fill(q.begin(), q.end(), 0);
  std::fill(k.begin(), k.end(), 0);
  q[0] = 0x3F80;
  k[0] = 0x3F80;
  q[1] = 0x3FFF;
  k[1] = bf16_bits(false, 255, 127 - 37);
  check(ew_k_score_sum(q.data(), k.data(), 64) == (int64_t(1) << 36) + 1, "term at sh = 37 is one LSB");
  k[1] = bf16_bits(false, 255, 127 - 38);
  check(ew_k_score_sum(q.data(), k.data(), 64) == (int64_t(1) << 36), "term at sh = 38 dropped");
  // Negative terms are truncated toward zero: -(255 x 255 x 2^22 / 2^36) = -3.97 gives -3
  k[1] = bf16_bits(true, 255, 127 - 36);
  check(ew_k_score_sum(q.data(), k.data(), 64) == (int64_t(1) << 36) - 3, "negative term toward zero");
  // The shift splits between q and k: sh = 20 + 17
  q[1] = bf16_bits(false, 255, 127 - 20);
  k[1] = bf16_bits(false, 255, 127 - 17);
  check(ew_k_score_sum(q.data(), k.data(), 64) == (int64_t(1) << 36) + 1, "sh split over q and k");

  // Floor onto 16.32: S = 2^36 - 1 at c = 1 is 1 - 2^-36, floored to 1 - 2^-32
  q[1] = 0;
  k[1] = 0;
  q[2] = bf16_bits(true, 128, 127 - 18);
  k[2] = bf16_bits(false, 128, 127 - 18);  // -2^-36 exactly, a = 1
  check(ew_k_score_sum(q.data(), k.data(), 64) == (int64_t(1) << 36) - 1, "exact -1 LSB term");
  check(ew_k_score(q.data(), k.data(), 64, one, 0, 0) == (int64_t(1) << 32) - 1, "floor toward minus infinity");
  check(ew_k_score(q.data(), k.data(), 64, 0xBF800000u, 0, 0) == -(int64_t(1) << 32),
        "negative scale floors the exact product");

  // D = 256: 127 pairs cancel, then 3 x 12 and a term at sh = 30 (192 x 192 x 2^-8)
  std::fill(q.begin(), q.end(), 0);
  std::fill(k.begin(), k.end(), 0);
  for (int i = 0; i < 254; i++) {
    q[i] = (i % 2) ? 0xC040 : 0x4040;
    k[i] = 0x4140;
  }
  q[254] = 0x4040;
  k[254] = 0x4140;
  q[255] = 0x4040;
  k[255] = bf16_bits(false, 192, 130 - 30);
  {
    int64_t want = (int64_t(36) << 32) + 144;
    i128 exact = exact_dot(q.data(), k.data(), 256, 258);
    check(ew_k_score_sum(q.data(), k.data(), 256) == want && (i128(want) << 38) == exact,
          "cancelling D = 256 sum exact");
    check(ew_k_score(q.data(), k.data(), 256, one, 0, 0) == want, "cancelling D = 256 score");
    q[255] = 0;
    check(ew_k_score_sum(q.data(), k.data(), 256) == (int64_t(36) << 32), "zero element adds nothing");
  }

  // Saturation both ways
  std::fill(q.begin(), q.end(), 0);
  std::fill(k.begin(), k.end(), 0);
  q[0] = 0x4700;  // 2^15
  k[0] = 0x3F80;
  check(ew_k_score(q.data(), k.data(), 64, one, 0, 0) == (int64_t(1) << 47) - 1, "positive saturation at 2^15");
  k[0] = 0xBF80;
  check(ew_k_score(q.data(), k.data(), 64, one, 0, 0) == -(int64_t(1) << 47), "-2^15 fits exactly");
  q[0] = 0x4780;  // 2^16
  check(ew_k_score(q.data(), k.data(), 64, one, 0, 0) == -(int64_t(1) << 47), "negative saturation");
  q[0] = 0x7F7F;
  k[0] = 0x7F7F;
  check(ew_k_score(q.data(), k.data(), 64, 0x7F7FFFFFu, 0x7F7FFFFFu, 1) == (int64_t(1) << 47) - 1,
        "largest q, k, c and ks saturate");
  k[0] = 0xFF7F;
  check(ew_k_score(q.data(), k.data(), 64, 0x7F7FFFFFu, 0x7F7FFFFFu, 1) == -(int64_t(1) << 47),
        "largest negative product saturates");

  // Smallest exponents: a positive score floors to 0 and a negative one to -2^-32
  q[0] = 0x0080;
  k[0] = 0x0080;
  check(ew_k_score(q.data(), k.data(), 64, 0x00800000u, 0x00800000u, 1) == 0, "2^-504 floors to 0");
  k[0] = 0x8080;
  check(ew_k_score(q.data(), k.data(), 64, 0x00800000u, 0x00800000u, 1) == -1, "-2^-504 floors to -1 LSB");
  check(ew_k_score(q.data(), k.data(), 64, 0x00800000u, 0, 0) == -1, "-2^-378 floors to -1 LSB");

  // Combined scale, hand values
  check(ew_k_score_cs(one, 0, 0) == cs_bits(0x80000000u, false, -31), "cs of 1");
  check(ew_k_score_cs(0xC0400000u, 0x7FC00000u, 0) == cs_bits(0xC0000000u, true, -30), "cs of -3, ks unused");
  check(ew_k_score_cs(0x3F800001u, 0x3F800001u, 1) == cs_bits(0x80000200u, false, -31),
        "(1 + 2^-23)^2 rounds down to 1 + 2^-22");
  check(ew_k_score_cs(0x3F800001u, 0x3FC00000u, 1) == cs_bits(0xC0000180u, false, -31),
        "1.5 (1 + 2^-23) is exact in 32 bits");
  check(ew_k_score_cs(0x3F800001u, 0x3F804000u, 1) == cs_bits(0x80400100u, false, -31),
        "tie at bit 32 to even, down");
  check(ew_k_score_cs(0x3F800001u, 0x3F80C000u, 1) == cs_bits(0x80C00102u, false, -31),
        "tie at bit 32 to even, up");
  check(ew_k_score_cs(0x3F800001u, 0x3FFFFFFEu, 1) == cs_bits(0x80000000u, false, -30),
        "2 - 2^-45 carries into the exponent");
  check(ew_k_score_cs(0xBF800000u, 0xC0000000u, 1) == cs_bits(0x80000000u, false, -30), "signs cancel");
  check(ew_k_score_cs(0x7F7FFFFFu, 0x7F7FFFFFu, 1) == cs_bits(0xFFFFFE00u, false, 224),
        "largest c and ks, ecs = 224, no overflow");
  check(ew_k_score_cs(0x00800000u, 0x00800000u, 1) == cs_bits(0x80000000u, false, -283),
        "smallest c and ks, ecs = -283, no flush");
  check(ew_k_score_cs(0x7F7FFFFFu, 0x3F800000u, 0) == cs_bits(0xFFFFFF00u, false, 96), "largest c, BF16");
  check(ew_k_score_cs(0x00800000u, 0x3F800000u, 0) == cs_bits(0x80000000u, false, -157), "smallest c, BF16");
  check(ew_k_score_cs(0u, one, 1) == (uint64_t(1) << 33), "c = 0 gives a zero cs");
  check(ew_k_score_cs(0x00400000u, one, 1) == (uint64_t(1) << 33), "subnormal c is zero");
  check(ew_k_score_cs(one, 0x80000000u, 1) == ((uint64_t(1) << 33) | (uint64_t(1) << 32)), "ks = -0, sign kept");
  check(ew_k_score_cs(0x7F800000u, one, 0) == (uint64_t(1) << 34), "infinite c");
  check(ew_k_score_cs(0xFFC00001u, one, 1) == ((uint64_t(1) << 34) | (uint64_t(1) << 32)), "NaN c");
  check(ew_k_score_cs(0u, 0x7FC00000u, 1) == (uint64_t(1) << 34), "NaN ks wins over zero c");
  check(ew_k_score_cs(one, 0x7F800000u, 0) == cs_bits(0x80000000u, false, -31), "infinite ks unused with BF16");
  q[0] = 0x3F80;
  k[0] = 0x3F80;
  check(ew_k_score(q.data(), k.data(), 64, 0u, one, 1) == 0, "zero cs gives s = 0");
  check(ew_k_score(q.data(), k.data(), 64, one, 0x7FC00000u, 1) == 0, "nonfinite cs gives s = 0");

  // Combined scale against the nearest even 32-bit significand of the exact
  // product, and the BF16 scale against the 24-bit form mcs = c's significand,
  // ecs = ec - 150
  std::mt19937_64 rng(17);
  int bad_cs = 0;
  int bad_bf16 = 0;
  int ties = 0;
  for (int it = 0; it < 200000; it++) {
    uint32_t c = uint32_t(rng() % 254 + 1) << 23 | uint32_t(rng() & 0x7FFFFF) | uint32_t(rng() & 1) << 31;
    uint32_t ks = uint32_t(rng() % 254 + 1) << 23 | uint32_t(rng() & 0x7FFFFF) | uint32_t(rng() & 1) << 31;
    // 14 or 15 trailing zeros in the product give ties at bit 32
    if (it % 3 == 0) {
      c = (c & ~0xFFu) | 0x80u;
      ks = (ks & ~0xFFu) | 0x80u;
    } else if (it % 3 == 1) {
      c = (c & ~0xFFu) | 0x80u;
      ks = (ks & ~0x1FFu) | 0x100u;
    }
    uint64_t cs = ew_k_score_cs(c, ks, 1);

    // c ks is exact in long double, nearbyintl rounds to nearest even
    long double prod = (long double)fp32_value((c & 0x807FFFFFu) | 0x3F800000u) *
                       (long double)fp32_value((ks & 0x807FFFFFu) | 0x3F800000u);
    int shift = int((c >> 23) & 0xFF) + int((ks >> 23) & 0xFF) - 254;
    int pe = std::fabs(prod) >= 2 ? 1 : 0;
    long double scaled = std::ldexp(std::fabs(prod), 31 - pe);
    if (scaled - std::floor(scaled) == 0.5L) ties++;
    long double r = std::nearbyintl(scaled);
    int want_exp = pe - 31 + shift;
    if (r == 0x1p32L) {
      r = 0x1p31L;
      want_exp++;
    }
    if (cs != cs_bits(uint32_t(r), std::signbit(prod), want_exp)) {
      if (bad_cs < 4) printf("  cs c %08x ks %08x got %llx\n", c, ks, static_cast<unsigned long long>(cs));
      bad_cs++;
    }

    uint64_t cb = ew_k_score_cs(c, ks, 0);
    uint32_t sig24 = (c & 0x7FFFFFu) | 0x800000u;
    int e24 = int((c >> 23) & 0xFF) - 150;
    if (cb != cs_bits(sig24 << 8, c >> 31, e24 - 8)) bad_bf16++;
  }
  check(bad_cs == 0 && ties > 1000, "combined scale is the nearest even 32-bit significand of c ks");
  check(bad_bf16 == 0, "BF16 cs is c's significand shifted by 8, ecs = ec - 158");

  // Random rows: S against the exact sum, s against the definition and the
  // exact scaled dot product. Exponent spreads up to 48 reach the truncation.
  int bad_sum = 0;
  int bad_def = 0;
  int bad_exact = 0;
  int truncated = 0;
  int unsaturated = 0;
  long double worst = 0;
  for (int it = 0; it < 30000; it++) {
    int d = 64 << (it % 3);
    int spread = int(rng() % 49);
    int qbase = 1 + spread + int(rng() % (254 - spread));
    int kbase = 1 + spread + int(rng() % (254 - spread));
    for (int i = 0; i < d; i++) {
      q[i] = bf16_bits(rng() & 1, 128 + int(rng() % 128), qbase - int(rng() % (spread + 1)));
      k[i] = bf16_bits(rng() & 1, 128 + int(rng() % 128), kbase - int(rng() % (spread + 1)));
      if (rng() % 16 == 0) q[i] = 0;
    }
    // Half of the rows cancel pairwise to a small remainder
    if (it % 2) {
      for (int i = 0; i + 1 < d; i += 2) {
        q[i + 1] = q[i] ^ 0x8000;
        k[i + 1] = k[i];
      }
      k[d - 1] = bf16_bits(rng() & 1, 128 + int(rng() % 128), std::max(1, kbase - 30));
    }
    // Scales that put most scores between 2^-20 and 2^12, and some anywhere
    int fp8 = int(rng() & 1);
    int ks_exp = 107 + int(rng() % 40);
    int c_exp = 127 + int(rng() % 33) - 20 - (qbase - 127) - (kbase - 127) - (fp8 ? ks_exp - 127 : 0);
    c_exp = std::min(254, std::max(1, c_exp));
    uint32_t c = uint32_t(c_exp) << 23 | uint32_t(rng() & 0x7FFFFF) | uint32_t(rng() & 1) << 31;
    uint32_t ks = uint32_t(ks_exp) << 23 | uint32_t(rng() & 0x7FFFFF);
    if (it % 7 == 0) c = uint32_t(rng() % 254 + 1) << 23 | uint32_t(rng() & 0x7FFFFF);

    int e = int(ew_k_max_exp16(q.data(), d) + ew_k_max_exp16(k.data(), d));
    int64_t sum = ew_k_score_sum(q.data(), k.data(), d);
    i128 exact = exact_dot(q.data(), k.data(), d, e);
    i128 diff = (i128(sum) << 38) - exact;
    if (diff < 0) diff = -diff;
    if (diff >= (i128(d) << 38)) bad_sum++;
    if (diff != 0) truncated++;

    uint64_t cs = ew_k_score_cs(c, ks, fp8);
    int64_t s = ew_k_score(q.data(), k.data(), d, c, ks, fp8);
    if (s != score_of(sum, e, cs)) bad_def++;

    // BF16 keys: the same s as the 24-bit form of c
    if (!fp8) {
      uint32_t sig24 = (c & 0x7FFFFFu) | 0x800000u;
      if (s != score_parts(sum, e, sig24, c >> 31, int((c >> 23) & 0xFF) - 150)) bad_bf16++;
    }

    // |s - 2^32 c ks q.k| below the sum, cs and floor errors (unsaturated)
    long double cks = (long double)fp32_value(c) * (fp8 ? (long double)fp32_value(ks) : 1.0L);
    long double want = cks * std::ldexp((long double)exact, e - 328 + 32);
    if (std::fabs(want) < std::ldexp(1.0L, 46)) {
      unsaturated++;
      long double bound = std::fabs(cks) * d * std::ldexp(1.0L, e - 290 + 32) * (1 + 0x1p-31L) +
                          (fp8 ? std::fabs(want) * 0x1p-32L : 0) + 1;
      long double err = std::fabs((long double)s - want);
      if (err > bound) bad_exact++;
      if (bound > 0) worst = std::fmax(worst, err / bound);
    }
  }
  printf("scores: 30000 rows, %d with a truncated sum, %d unsaturated, largest error %.3Lf of its "
         "bound\n", truncated, unsaturated, worst);
  check(truncated > 1000 && unsaturated > 10000, "random rows reach the truncation");
  check(bad_sum == 0, "S within D LSBs of the exact dot product");
  check(bad_def == 0, "s is the floored product of S and cs");
  check(bad_exact == 0, "s within the sum, scale and floor bound of 2^32 c ks q.k");
  check(bad_bf16 == 0, "BF16 s equals the score of the 24-bit scale form");

  // Ceiling
  check(ew_k_ceil(0) == 0, "ceil 0");
  check(ew_k_ceil(1) == 1, "ceil 2^-32");
  check(ew_k_ceil(-1) == 0, "ceil -2^-32");
  check(ew_k_ceil(-(int64_t(1) << 32)) == -1, "ceil -1");
  check(ew_k_ceil(-(int64_t(1) << 47)) == -32768, "ceil of the smallest score");

  // LSE: l = 1, m = 3 gives 3 ln 2
  uint32_t lse = ew_k_lse(3, 0x3F800000u);
  check(std::fabs(fp32_value(lse) - 3.0 * std::log(2.0)) < 1e-6, "lse(3, 1) = 3 ln 2");
  lse = ew_k_lse(-5, 0x40400000u);
  check(std::fabs(fp32_value(lse) - std::log(2.0) * (-5 + std::log2(3.0))) < 1e-6, "lse(-5, 3)");
  check(ew_k_lse(0, 0x3F800000u) == 0u, "lse(0, 1) = +0");
}

void test_fp8() {
  // Every code against the E4M3 formula
  int bad = 0;
  for (int x = 0; x < 256; x++) {
    uint16_t b = ew_k_fp8_to_bf16(uint8_t(x));
    double want = fp8_value(uint8_t(x));
    if (std::isnan(want)) {
      if (b != 0x7FC0) bad++;
    } else if (bf16_value(b) != want || std::signbit(bf16_value(b)) != std::signbit(want)) {
      bad++;
    }
  }
  check(bad == 0, "E4M3 to BF16 for all 256 codes");

  // Quantization against a search over every code
  std::mt19937_64 rng(11);
  std::normal_distribution<double> normal(0.0, 1.0);
  bad = 0;
  int sats = 0;
  int sats_want = 0;
  for (int i = 0; i < 20000; i++) {
    double x = normal(rng) * std::ldexp(1.0, int(rng() % 24) - 12);
    uint16_t xb = bf16_of(x);
    float inv = float(std::ldexp(1.0 + double(rng() % 256) / 256.0, int(rng() % 8) - 4));
    int sat = 0;
    uint8_t got = ew_k_bf16_to_fp8(xb, fp32_bits(inv), &sat);
    double y = double(float(bf16_value(xb) * double(inv)));
    uint8_t want;
    int want_sat = std::fabs(y) > 448.0;
    want = want_sat ? uint8_t((y < 0 ? 0x80 : 0) | 0x7E) : fp8_nearest(y);
    if (got != want || sat != want_sat) {
      if (bad < 5) printf("  fp8 x %g inv %g got %02x want %02x\n", bf16_value(xb), double(inv), got, want);
      bad++;
    }
    sats += sat;
    sats_want += want_sat;
  }
  check(bad == 0, "BF16 to E4M3 quantization against the nearest code");
  check(sats == sats_want && sats > 0, "saturation count");
  int sat = 0;
  check(ew_k_bf16_to_fp8(0xFFC1, 0x3F800000u, &sat) == 0xFF && sat == 0, "NaN keeps its sign");
  check(ew_k_bf16_to_fp8(0x7F80, 0x3F800000u, &sat) == 0x7E && sat == 1, "inf saturates");
  check(ew_k_bf16_to_fp8(0x43E0, 0x3F800000u, &sat) == 0x7E && sat == 0, "448 exact");
  check(ew_k_bf16_to_fp8(0x43E1, 0x3F800000u, &sat) == 0x7E && sat == 1, "above 448 counts");
  check(ew_k_bf16_to_fp8(0x3A80, 0x3F800000u, &sat) == 0x00, "2^-10 ties to zero");
  check(ew_k_bf16_to_fp8(0xBAC0, 0x3F800000u, &sat) == 0x81, "-1.5 x 2^-10 rounds to -2^-9");
  check(ew_k_bf16_to_fp8(0x3C80, 0x3F800000u, &sat) == 0x08, "2^-6 smallest normal");
}

// =============================================================================
// Command tests
// =============================================================================

void test_one_token() {
  Scene sc;
  sc.len = 1;
  setup(sc, 101);
  int st = run(sc);
  check(st == 0, "one-token status");
  int d = sc.dim();
  bool same = true;
  for (int e = 0; e < d; e++) same &= sc.out_bits(0, e) == sc.v[e];
  check(same, "one-token output equals the value row");
  double s = 0;
  for (int e = 0; e < d; e++) s += bf16_value(sc.q[e]) * sc.kval(0, e);
  s *= fp32_value(sc.scale_c);
  double lse = fp32_value(sc.lse_bits(0));
  check(std::fabs(lse - s * std::log(2.0)) <= 1e-6 * std::fmax(1.0, std::fabs(s)), "one-token LSE");
  check(ew_model_record(0) == 0x1234u && ew_model_record(1) == 0 && ew_model_record(2) == 0,
        "one-token record");
  check(outputs_untouched(sc, 1), "nothing written past row 0");
}

void test_tail_page() {
  Scene sc;
  sc.len = 33;
  sc.groups = 8;
  sc.dcode = 1;
  setup(sc, 102);
  // Positions past L hold NaN in both blocks
  int d = sc.dim();
  for (int pos = 33; pos < sc.padded(); pos++) {
    for (int e = 0; e < d; e++) {
      sc.k[pos * d + e] = 0x7FC0;
      sc.v[pos * d + e] = 0xFFC0;
    }
  }
  sc.install();
  check(run(sc) == 0, "tail status");
  compare(sc, "tail page with one valid token");
  check((ew_model_record(0) >> 24) == 0, "tail NaN never seen");
}

void test_fully_masked() {
  Scene sc;
  sc.len = 2;
  sc.tokens = 2;
  sc.groups = 2;
  sc.mask = 2;
  sc.tree[0] = 0x00;
  sc.tree[1] = 0x03;
  setup(sc, 103);
  check(run(sc) == 0, "masked status");
  bool zero = true;
  for (int r = 0; r < 2; r++) {
    for (int e = 0; e < sc.dim(); e++) zero &= sc.out_bits(r, e) == 0x0000;
    zero &= sc.lse_bits(r) == 0xFF800000u;
  }
  check(zero, "fully masked rows write +0 and LSE 0xFF800000");
  compare(sc, "rows of token 1");
}

void test_window() {
  Scene sc;
  sc.len = 100;
  sc.groups = 4;
  sc.window_en = 1;
  sc.window = 40;
  setup(sc, 104);
  check(sc.first() == 3, "window first page is 3");
  // Positions 48 to 59 are fetched but lie outside the window
  int d = sc.dim();
  for (int pos = 48; pos < 60; pos++) {
    for (int e = 0; e < d; e++) {
      sc.k[pos * d + e] = 0x7F80;
      sc.v[pos * d + e] = 0x7FC0;
    }
  }
  // Pages before the window have no valid block-table entry
  sc.install();
  for (int n = 0; n < 3; n++) ew_model_mem_write32(kBtBase + 4 * n, 0xFFFFFFFFu);
  check(run(sc) == 0, "window status");
  compare(sc, "sliding window starting mid-page");
  check((ew_model_record(0) >> 24) == 0, "window NaN never seen");
}

void test_fp8_nan() {
  Scene sc;
  sc.len = 40;
  sc.groups = 2;
  sc.tokens = 2;
  sc.mask = 1;
  sc.fp8 = 1;
  setup(sc, 105);
  int d = sc.dim();

  // Key NaN on position 39, seen only by token 1
  sc.k[39 * d + 10] = 0xFF;
  sc.install();
  check(run(sc) == 0, "fp8 key NaN status");
  bool rows_nan = true;
  for (int r = 2; r < 4; r++) {
    for (int e = 0; e < d; e++) rows_nan &= sc.out_bits(r, e) == 0x7FC0;
    rows_nan &= sc.lse_bits(r) == 0x7FC00000u;
  }
  check(rows_nan, "key NaN makes the row NaN");
  bool rows_ok = true;
  for (int r = 0; r < 2; r++) {
    for (int e = 0; e < d; e++) rows_ok &= !is_nan16(sc.out_bits(r, e));
  }
  check(rows_ok, "rows that do not see the key stay finite");
  check(((ew_model_record(0) >> 24) & 1) == 1, "nonfinite flag set");

  // Value NaN on position 39 column 5
  sc.k[39 * d + 10] = 0x20;
  sc.v[39 * d + 5] = 0x7F;
  sc.install();
  check(run(sc) == 0, "fp8 value NaN status");
  bool col = true;
  for (int r = 0; r < 4; r++) {
    for (int e = 0; e < d; e++) {
      bool nan = is_nan16(sc.out_bits(r, e));
      bool want = r >= 2 && e == 5;
      col &= nan == want;
    }
    col &= !is_nan32(sc.lse_bits(r));
  }
  check(col, "value NaN makes one column NaN in rows that see it");
  check(((ew_model_record(0) >> 24) & 1) == 1, "nonfinite flag set for the column");

  // A NaN K scale on the page of position 39 affects every row seeing that page
  sc.v[39 * d + 5] = 0x20;
  sc.ks[2] = 0x7FC00000u;
  sc.install();
  check(run(sc) == 0, "fp8 scale NaN status");
  bool all = true;
  for (int r = 0; r < 4; r++) all &= sc.lse_bits(r) == 0x7FC00000u;
  check(all, "nonfinite K scale makes every row NaN");
}

void test_scales() {
  // Zero, smallest and large softmax scales against float64
  Scene sc;
  sc.len = 40;
  sc.groups = 2;
  sc.tokens = 2;
  sc.mask = 1;
  setup(sc, 131);
  const uint32_t scales[4] = {0x00000000u, 0x00400000u, 0x00800000u, 0x42800000u};
  const char *name[4] = {"c = 0", "subnormal c", "c = 2^-126", "c = 64"};
  for (int i = 0; i < 4; i++) {
    sc.scale_c = scales[i];
    check(run(sc) == 0, std::string(name[i]) + " status");
    compare(sc, name[i]);
  }

  // A nonfinite c makes every row that sees a token NaN. Rows 0 and 1 (token
  // 0) see nothing and stay +0 with an LSE of minus infinity.
  Scene nf;
  nf.len = 2;
  nf.tokens = 2;
  nf.groups = 2;
  nf.mask = 2;
  nf.tree[0] = 0x00;
  nf.tree[1] = 0x03;
  setup(nf, 132);
  for (uint32_t c : {0x7FC00000u, 0xFF800000u, 0x7F800000u}) {
    nf.scale_c = c;
    check(run(nf) == 0, "nonfinite c status");
    bool all = true;
    for (int r = 0; r < 4; r++) {
      bool sees = r >= 2;
      for (int e = 0; e < nf.dim(); e++) all &= nf.out_bits(r, e) == (sees ? 0x7FC0 : 0x0000);
      all &= nf.lse_bits(r) == (sees ? 0x7FC00000u : 0xFF800000u);
    }
    check(all && ((ew_model_record(0) >> 24) & 1) == 1,
          "nonfinite c " + hex(c) + " makes every row that sees a token NaN");
  }

  // A nonfinite query on a row that sees no token leaves the row +0. BF16,
  // D = 128, G = 2, T = 2, L = 20, tree mask 0x01 with a one-token window:
  // rows 2 and 3 see nothing, row 2 holds a NaN and row 3 minus infinity.
  Scene nq;
  nq.len = 20;
  nq.tokens = 2;
  nq.groups = 2;
  nq.dcode = 1;
  nq.mask = 2;
  nq.tree[0] = 0x01;
  nq.tree[1] = 0x01;
  nq.window_en = 1;
  nq.window = 1;
  setup(nq, 134);
  nq.q[2 * nq.dim() + 5] = 0x7FC0;
  nq.q[3 * nq.dim() + 9] = 0xFF80;
  nq.install();
  check(run(nq) == 0, "unseen nonfinite query status");
  {
    bool all = true;
    for (int r = 2; r < 4; r++) {
      for (int e = 0; e < nq.dim(); e++) all &= nq.out_bits(r, e) == 0x0000;
      all &= nq.lse_bits(r) == 0xFF800000u;
    }
    check(all, "a row that sees no token is +0 whatever its query");
  }

  // FP8: a zero K scale zeroes that page's scores, extreme scales stay exact
  Scene f8;
  f8.len = 64;
  f8.fp8 = 1;
  f8.groups = 4;
  setup(f8, 133);
  f8.ks[1] = 0;
  f8.ks[2] = 0x80000000u;
  f8.install();
  check(run(f8) == 0, "zero K scale status");
  compare(f8, "zero K scales on pages 1 and 2");
  f8.ks[1] = 0x7E800000u;  // 2^126 with c near 2^-130 in the product
  f8.ks[2] = 0x0C000000u;  // 2^-103
  f8.ks[3] = 0x7F7FFFFFu;
  f8.scale_c = 0x00900000u;
  f8.install();
  check(run(f8) == 0, "extreme K scale status");
  compare(f8, "K scales of 2^-103 to 2^128 with c near 2^-126");

  // FP8: c = 0 with a NaN K scale still makes the rows that see the page NaN
  f8.scale_c = 0;
  f8.ks[3] = 0x7FC00000u;
  f8.install();
  check(run(f8) == 0, "NaN K scale with c = 0 status");
  bool nan_rows = true;
  for (int r = 0; r < 4; r++) nan_rows &= f8.lse_bits(r) == 0x7FC00000u;
  check(nan_rows, "NaN K scale wins over c = 0");
}

void test_extremes() {
  // Scores that saturate: tokens 0 to 3 high, the rest low
  Scene sc;
  sc.len = 16;
  setup(sc, 106);
  int d = sc.dim();
  std::fill(sc.q.begin(), sc.q.end(), 0);
  std::fill(sc.k.begin(), sc.k.end(), 0);
  sc.q[0] = 0x7F00;  // 2^127
  sc.scale_c = 0x3F800000u;
  for (int t = 0; t < 16; t++) sc.k[t * d] = t < 4 ? 0x3F80 : 0xBF80;
  sc.install();
  check(run(sc) == 0, "saturation status");
  bool ok = true;
  for (int e = 0; e < d; e++) {
    double want = 0;
    for (int t = 0; t < 4; t++) want += sc.vval(t, e);
    want /= 4;
    double got = bf16_value(sc.out_bits(0, e));
    ok &= std::fabs(got - want) <= bf16_ulp(want);
  }
  check(ok, "saturated scores average the saturated tokens");
  double lse = fp32_value(sc.lse_bits(0));
  check(std::fabs(lse - std::log(2.0) * (32768.0 + 2.0)) < 0.01, "saturated LSE near (2^15 + 2) ln 2");

  // Very small q and k: the scores vanish and every token weighs 1
  std::fill(sc.k.begin(), sc.k.end(), 0);
  sc.q[0] = 0x2180;  // 2^-60
  for (int t = 0; t < 16; t++) sc.k[t * d] = 0x2180;
  sc.install();
  check(run(sc) == 0, "small score status");
  compare(sc, "very small q and k");

  // Flush floor at i < -126. Token 0 scores 100, token 1 sits 127, 126 or 65
  // below it, the rest 200 below. Column 3 of token 0 holds zero, so that
  // column's output comes from token 1 alone.
  std::fill(sc.q.begin(), sc.q.end(), 0);
  std::fill(sc.k.begin(), sc.k.end(), 0);
  sc.q[0] = 0x3F80;
  sc.k[0] = 0x42C8;                                    // 100
  for (int t = 2; t < 16; t++) sc.k[t * d] = 0xC2C8;  // -100
  sc.v[3] = 0;
  sc.v[1 * d + 3] = 0x3F80;
  const uint32_t lse100 = fp32_bits(100.0f * fp32_value(0x3F317218u));
  const uint16_t below[3] = {0xC1D8, 0xC1D0, 0x420C};  // -27, -26, 35
  const uint16_t col3[3] = {0x0000, 0x0080, 0x1F00};   // 0, 2^-126, 2^-65
  const char *name[3] = {"127 below flushes", "126 below is kept as 2^-126", "65 below is kept"};
  for (int c = 0; c < 3; c++) {
    sc.k[1 * d] = below[c];
    sc.install();
    check(run(sc) == 0, std::string("floor status, ") + name[c]);
    ok = true;
    for (int e = 0; e < d; e++) ok &= e == 3 || sc.out_bits(0, e) == sc.v[e];
    check(ok && sc.out_bits(0, 3) == col3[c], std::string("floor, ") + name[c]);
    check(sc.lse_bits(0) == lse100, std::string("l keeps 1, ") + name[c]);
  }
  sc.v[3] = 0x3F80;

  // Very large values: accumulator overflow gives infinity
  std::fill(sc.q.begin(), sc.q.end(), 0);
  for (int t = 0; t < 16; t++) {
    for (int e = 0; e < d; e++) sc.v[t * d + e] = (t < 2) ? 0x7F40 : 0x0000;
  }
  sc.install();
  check(run(sc) == 0, "large sum status");
  check(sc.out_bits(0, 0) == 0x7DC0, "2^127 x 1.5 twice does not overflow the wide accumulator");
  check(((ew_model_record(0) >> 24) & 1) == 0, "no NaN");

  // Large values that fit: 2^120 scale
  sc.randomize(107);
  std::fill(sc.q.begin(), sc.q.end(), 0);
  for (auto &x : sc.v) x = uint16_t((x & 0x807F) | 0x7B80);  // magnitudes in [2^120, 2^121)
  sc.install();
  check(run(sc) == 0, "large value status");
  compare(sc, "values near 2^120");

  // Values near 2^-100 stay exact, and products below 2^-126 stay in the wide accumulator
  for (auto &x : sc.v) x = uint16_t((x & 0x807F) | 0x0D80);  // [2^-100, 2^-99)
  sc.install();
  check(run(sc) == 0, "small value status");
  compare(sc, "values near 2^-100");
  for (auto &x : sc.v) x = 0x0080;  // 2^-126
  std::fill(sc.k.begin(), sc.k.end(), 0);
  sc.q[0] = 0x3F80;
  sc.k[0] = 0x3F80;  // token 0 score 1, others 0, so p = 0.5 for them
  sc.install();
  check(run(sc) == 0, "underflow status");
  // Token 0 adds 2^-126, the others 0.5 x 2^-126, which the wide accumulator
  // keeps: o = 8.5 x 2^-126 and l = 8.5
  check(sc.out_bits(0, 0) == 0x0080, "products below 2^-126 kept, output 2^-126");
}

void test_cancel() {
  // Column 0 cancels to 2^-11 after +-2^20 and +-2^21, which FP32 sums would lose
  for (int dcode = 0; dcode <= 2; dcode++) {
    Scene sc;
    sc.len = 19;
    sc.dcode = dcode;
    setup(sc, 121);
    int d = sc.dim();
    std::fill(sc.q.begin(), sc.q.end(), 0);
    const uint16_t col[6] = {0x4980, 0x3A80, 0xC980, 0x4A00, 0xBA00, 0xCA00};
    for (int t = 0; t < 19; t++) sc.v[t * d] = t < 6 ? col[t] : 0;
    sc.install();
    check(run(sc) == 0, "cancel status");
    // o = (2^-10 - 2^-11) / 19
    double want = (std::ldexp(1.0, -10) - std::ldexp(1.0, -11)) / 19.0;
    double got = bf16_value(sc.out_bits(0, 0));
    check(std::fabs(got - want) <= 0.5 * bf16_ulp(want),
          "nearly cancelling column within half an ULP, D = " + std::to_string(d));
    compare(sc, "nearly cancelling column, D = " + std::to_string(d));
  }
}

// Column 3 holds +1 and -1 in one accumulator and 2^-50 in another, so one
// partial of the final or merge add cancels exactly to zero
void test_wadd_cancel() {
  struct Case {
    uint32_t len;
    uint32_t part;
    int      pos_one;
    int      neg_one;
    int      small_pos;
  };
  const Case cases[4] = {
      {5, 0, 0, 4, 1},     // final add, acc[0] against acc[1]
      {5, 1, 0, 4, 1},     // one partition, same adds
      {17, 1, 0, 4, 16},   // the merge bank holds the cancelled partial
      {21, 1, 16, 20, 0},  // the incoming partition holds it
  };
  for (int dcode = 0; dcode <= 1; dcode++) {
    for (const Case &c : cases) {
      Scene sc;
      sc.len = c.len;
      sc.part = c.part;
      sc.dcode = dcode;
      sc.groups = 2;
      setup(sc, 131);
      int d = sc.dim();
      std::fill(sc.q.begin(), sc.q.end(), 0);
      for (uint32_t t = 0; t < c.len; t++) sc.v[t * d + 3] = 0;
      sc.v[c.pos_one * d + 3] = 0x3F80;
      sc.v[c.neg_one * d + 3] = 0xBF80;
      sc.v[c.small_pos * d + 3] = 0x2680;  // 2^-50
      sc.install();
      std::string what = "cancelled partial, D = " + std::to_string(d) + " L = " +
                         std::to_string(c.len) + " part " + std::to_string(c.part);
      check(run(sc) == 0, what + " status");
      double want = std::ldexp(1.0, -50) / double(c.len);
      for (int r = 0; r < 2; r++) {
        double got = bf16_value(sc.out_bits(r, 3));
        check(std::fabs(got - want) <= 0.5 * bf16_ulp(want), what + " within half an ULP");
      }
      compare(sc, what);
    }
  }
}

void test_rows_not_multiple() {
  Scene sc;
  sc.len = 70;
  sc.groups = 3;
  sc.tokens = 3;
  sc.mask = 1;
  setup(sc, 108);
  check(run(sc) == 0, "G3 T3 status");
  compare(sc, "G=3 T=3 causal, two passes");
  check(outputs_untouched(sc, 9), "nothing written for rows past R");
}

void test_causal_and_tree() {
  Scene sc;
  sc.len = 50;
  sc.groups = 2;
  sc.tokens = 4;
  sc.mask = 1;
  sc.dcode = 2;
  setup(sc, 109);
  check(run(sc) == 0, "causal status");
  compare(sc, "causal G=2 T=4 D=256");

  Scene tr;
  tr.len = 24;
  tr.groups = 1;
  tr.tokens = 8;
  tr.mask = 2;
  tr.dcode = 1;
  const uint8_t tree[8] = {0x01, 0x03, 0x05, 0x09, 0x13, 0x21, 0x45, 0x89};
  memcpy(tr.tree, tree, 8);
  setup(tr, 110);
  check(run(tr) == 0, "tree status");
  compare(tr, "tree mask T=8");
}

std::vector<uint16_t> all_outputs(const Scene &sc) {
  std::vector<uint16_t> o(sc.rows() * sc.dim() + 2 * sc.rows());
  ew_model_mem_read_block(kOAddr, o.data(), sc.rows() * sc.dim() * 2);
  ew_model_mem_read_block(kLseAddr, &o[sc.rows() * sc.dim()], sc.rows() * 4);
  return o;
}

void test_split() {
  Scene sc;
  sc.len = 600;  // 38 pages
  sc.groups = 8;
  sc.dcode = 1;
  setup(sc, 111);
  check(run(sc) == 0, "unsplit status");
  std::vector<uint16_t> whole = all_outputs(sc);
  compare(sc, "unsplit 600 tokens");

  sc.part = 38;
  check(run(sc) == 0, "single partition status");
  check(all_outputs(sc) == whole, "one partition of 38 pages equals the unsplit run");

  for (uint32_t part : {1u, 3u, 7u}) {
    sc.part = part;
    check(run(sc) == 0, "split status");
    std::vector<uint16_t> o = all_outputs(sc);
    int worst = 0;
    for (int i = 0; i < sc.rows() * sc.dim(); i++) {
      int diff = std::abs(int(int16_t(o[i])) - int(int16_t(whole[i])));
      if ((o[i] ^ whole[i]) & 0x8000) diff = (o[i] & 0x7FFF) + (whole[i] & 0x7FFF);
      worst = std::max(worst, diff);
    }
    int lse_diff = 0;
    for (int r = 0; r < sc.rows(); r++) {
      int i = sc.rows() * sc.dim() + 2 * r;
      lse_diff += (o[i] != whole[i] || o[i + 1] != whole[i + 1]) ? 1 : 0;
    }
    int merges = int((37 + part) / part) - 1;
    printf("split %u pages (%d merges): largest output difference from unsplit %d BF16 ULP, "
           "%d LSE words differ\n", part, merges, worst, lse_diff);
    check(worst <= 2, "split-K differs from unsplit only by rounding");
    compare(sc, "split " + std::to_string(part));
  }

  // CSR default and the descriptor field select the same partitions
  sc.part = 3;
  run(sc);
  std::vector<uint16_t> by_desc = all_outputs(sc);
  sc.part = 0;
  ew_model_set_part_default(3);
  run(sc);
  check(all_outputs(sc) == by_desc, "CSR default partition equals the descriptor's");

  // A CSR default of 0 leaves each pass unsplit
  sc.part = 0;
  ew_model_set_part_default(1000);
  run(sc);
  std::vector<uint16_t> unsplit = all_outputs(sc);
  ew_model_set_part_default(0);
  check(run(sc) == 0 && all_outputs(sc) == unsplit, "CSR default of 0 is one partition per pass");
  ew_model_set_part_default(64);
}

void test_append_bf16() {
  Scene sc;
  sc.len = 17;  // new tokens at 15 (page 0) and 16 (page 1)
  sc.tokens = 2;
  sc.groups = 4;
  sc.append = 1;
  sc.mask = 1;
  setup(sc, 112);
  check(run(sc) == 0, "append bf16 status");
  int d = sc.dim();
  bool ok = true;
  for (int j = 0; j < 2; j++) {
    int pos = 15 + j;
    std::vector<uint16_t> kr(d);
    std::vector<uint16_t> vr(d);
    ew_model_mem_read_block(sc.k_row_addr(pos), kr.data(), 2 * d);
    ew_model_mem_read_block(sc.v_row_addr(pos), vr.data(), 2 * d);
    for (int e = 0; e < d; e++) {
      ok &= kr[e] == sc.app[j * d + e];
      ok &= vr[e] == sc.app[(2 + j) * d + e];
      sc.k[pos * d + e] = sc.app[j * d + e];
      sc.v[pos * d + e] = sc.app[(2 + j) * d + e];
    }
  }
  check(ok, "appended BF16 rows copied into both pages");
  compare(sc, "attention over appended rows");
  check(ew_model_record(2) == 0 && ((ew_model_record(0) >> 25) & 1) == 0, "no saturation");
}

void test_append_fp8() {
  Scene sc;
  sc.len = 18;  // new tokens at 15 (page 0), 16 and 17 (page 1)
  sc.tokens = 3;
  sc.groups = 2;
  sc.append = 1;
  sc.fp8 = 1;
  setup(sc, 113);
  int d = sc.dim();
  sc.k_inv[0] = 0x3F800000u;   // 1
  sc.k_inv[1] = 0x42000000u;   // 32
  sc.v_inv[0] = 0x40000000u;   // 2
  sc.v_inv[1] = 0x3E800000u;   // 0.25
  sc.app[0] = 0xFFC1;          // NaN key element, not counted
  sc.app[1] = 0x4400;          // 512, saturates
  sc.app[2] = 0xC3E8;          // -464, saturates
  sc.app[3] = 0x43E0;          // 448, exact
  sc.install();
  check(run(sc) == 0, "append fp8 status");
  const uint32_t kinv[2] = {sc.k_inv[0], sc.k_inv[1]};
  const uint32_t vinv[2] = {sc.v_inv[0], sc.v_inv[1]};
  bool ok = true;
  uint32_t sats = 0;
  for (int side = 0; side < 2; side++) {
    for (int j = 0; j < 3; j++) {
      int pos = 15 + j;
      int pair = pos < 16 ? 0 : 1;
      float inv = fp32_value(side ? vinv[pair] : kinv[pair]);
      std::vector<uint8_t> row(d);
      ew_model_mem_read_block(side ? sc.v_row_addr(pos) : sc.k_row_addr(pos), row.data(), d);
      for (int e = 0; e < d; e++) {
        uint16_t x = sc.app[(side * 3 + j) * d + e];
        uint8_t want;
        if (is_nan16(x)) {
          want = uint8_t(((x >> 8) & 0x80) | 0x7F);
        } else {
          double y = double(float(bf16_value(x) * double(inv)));
          if (std::fabs(y) > 448.0) {
            want = uint8_t((y < 0 ? 0x80 : 0) | 0x7E);
            sats++;
          } else {
            want = fp8_nearest(y);
          }
        }
        ok &= row[e] == want;
        (side ? sc.v : sc.k)[pos * d + e] = want;
      }
    }
  }
  check(ok, "appended E4M3 rows with both inverse-scale pairs");
  check(ew_model_record(2) == sats && sats >= 2, "saturation count " + std::to_string(sats));
  check(((ew_model_record(0) >> 25) & 1) == 1, "saturation flag");
  // Key NaN at position 15 makes every row that sees it NaN
  bool nan = true;
  for (int r = 0; r < 6; r++) nan &= sc.lse_bits(r) == 0x7FC00000u;
  check(nan, "appended key NaN seen by every row");
  sc.app[0] = 0x3F80;
  sc.install();
  check(run(sc) == 0, "append fp8 second status");
  sc.k[15 * d] = fp8_nearest(1.0);
  compare(sc, "attention over appended E4M3 rows");
}

void test_validation() {
  struct Case {
    const char *name;
    uint32_t bit;
    void (*edit)(Scene &);
  };
  const Case cases[] = {
      {"opcode", 0, [](Scene &s) { s.opcode = 2; }},
      {"dcode", 1, [](Scene &s) { s.dcode = 3; s.page_shift = 20; }},
      {"G = 0", 2, [](Scene &s) { s.groups = 0; }},
      {"G = 9", 2, [](Scene &s) { s.groups = 9; }},
      {"T = 0", 3, [](Scene &s) { s.tokens = 0; }},
      {"T = 9", 3, [](Scene &s) { s.tokens = 9; s.len = 100; }},
      {"L = 0", 4, [](Scene &s) { s.len = 0; s.first_page = 0; }},
      {"L too long", 4, [](Scene &s) { s.len = 131073; s.first_page = 0; }},
      {"T > L", 4, [](Scene &s) { s.tokens = 3; s.len = 2; }},
      {"mask mode 3", 5, [](Scene &s) { s.mask = 3; }},
      {"window W = 0", 7, [](Scene &s) { s.window_en = 1; s.window = 0; }},
      {"first page", 8, [](Scene &s) { s.first_page = 1; }},
      {"q_addr", 9, [](Scene &s) { s.addr_override[4] += 0x80; }},
      {"o_addr", 9, [](Scene &s) { s.addr_override[5] += 0x40; }},
      {"lse_addr", 9, [](Scene &s) { s.addr_override[6] += 0x20; }},
      {"bt_base", 9, [](Scene &s) { s.addr_override[0] += 0x4; }},
      {"app_addr", 9, [](Scene &s) { s.addr_override[7] += 0x10; }},
      {"k_base", 9, [](Scene &s) { s.addr_override[1] += 0x40; }},
      {"v_base", 9, [](Scene &s) { s.addr_override[2] += 0x80; }},
      {"page_shift", 9, [](Scene &s) { s.page_shift = 10; }},
      {"scale_base", 9, [](Scene &s) { s.addr_override[3] += 0x4; }},
      {"address bit 48", 10, [](Scene &s) { s.addr_override[5] |= uint64_t(1) << 48; }},
  };
  for (const Case &c : cases) {
    Scene sc;
    sc.len = 40;
    sc.groups = 2;
    setup(sc, 114);
    uint64_t base[8] = {kBtBase, kKBase, kVBase, kScaleBase, kQAddr, kOAddr, kLseAddr, kAppAddr};
    memcpy(sc.addr_override, base, sizeof(base));
    sc.use_override = true;
    c.edit(sc);
    int st = run(sc);
    check(st == 1 && ew_model_record(1) == (1u << c.bit) &&
              (ew_model_record(0) >> 16) == 1u && (ew_model_record(0) & 0xFFFF) == 0x1234,
          std::string("validation ") + c.name + " detail " + hex(ew_model_record(1)));
    check(outputs_untouched(sc, 0), std::string("validation ") + c.name + " writes nothing");
  }

  // Build options
  Scene sc;
  sc.len = 40;
  sc.fp8 = 1;
  sc.append = 1;
  sc.mask = 2;
  setup(sc, 115);
  ew_model_set_build(0, 1, 1);
  run(sc);
  check(ew_model_record(1) == (1u << 6), "fp8 without its option");
  ew_model_set_build(1, 0, 1);
  run(sc);
  check(ew_model_record(1) == (1u << 6), "append without its option");
  ew_model_set_build(1, 1, 0);
  run(sc);
  check(ew_model_record(1) == (1u << 5), "tree without its option");
  ew_model_set_build(1, 1, 1);

  // Several failures at once
  sc.opcode = 0;
  sc.groups = 0;
  sc.first_page = 2;
  run(sc);
  check(ew_model_record(1) == ((1u << 0) | (1u << 2) | (1u << 8)), "every failing rule is reported");
}

void test_errors() {
  // Page fault mid-sequence on page 6 of 13, two passes
  Scene sc;
  sc.len = 200;
  sc.groups = 8;
  sc.tokens = 2;
  sc.mask = 1;
  setup(sc, 116);
  ew_model_mem_write32(kBtBase + 4 * 6, 0xFFFFFFFFu);
  check(run(sc) == 2 && ew_model_record(1) == 6, "page fault detail is the logical page");
  check(outputs_untouched(sc, 0), "page fault writes nothing");

  // Inline pages are never checked for all ones
  sc.install();
  for (int n = 0; n < 4; n++) ew_model_mem_write32(kBtBase + 4 * n, 0xFFFFFFFFu);
  check(run(sc) == 0, "inline pages bypass the block table");

  // Query read error of pass 1 leaves pass 0 written
  sc.install();
  ew_model_read_error(kQAddr + 8 * 2 * 64 + 2, kQAddr + 8 * 2 * 64 + 4, 3);
  check(run(sc) == 3 && ew_model_record(1) == 3, "query read error of pass 1");
  bool pass0 = true;
  for (int r = 0; r < 8; r++) pass0 &= sc.out_bits(r, 0) != kSentinel && sc.lse_bits(r) != 0xDEADDEADu;
  check(pass0 && outputs_untouched(sc, 8), "pass 0 written, pass 1 not");

  // K block and V block of one page: the key read comes first
  ew_model_reset();
  sc.install();
  uint64_t kp = kKBase + (uint64_t(sc.phys[7]) << sc.shift());
  uint64_t vp = kVBase + (uint64_t(sc.phys[7]) << sc.shift());
  ew_model_read_error(vp + 100, vp + 101, 3);
  ew_model_read_error(kp + 2040, kp + 2048, 2);
  check(run(sc) == 3 && ew_model_record(1) == 2, "key block read error before the value block");
  check(outputs_untouched(sc, 0), "read error writes nothing in the failing pass");

  // A key error on the second read of the first page fails pass 1 only
  ew_model_reset();
  sc.install();
  uint64_t kp0 = kKBase + (uint64_t(sc.phys[0]) << sc.shift());
  ew_model_read_error_after(kp0 + 256, kp0 + 512, 2, 1);
  check(run(sc) == 3 && ew_model_record(1) == 2, "key error in pass 1 only");
  pass0 = true;
  for (int r = 0; r < 8; r++) pass0 &= sc.out_bits(r, 0) != kSentinel && sc.lse_bits(r) != 0xDEADDEADu;
  check(pass0 && outputs_untouched(sc, 8), "pass 0 written before the failing pass");

  // Page order decides before block order
  ew_model_reset();
  sc.install();
  uint64_t vp5 = kVBase + (uint64_t(sc.phys[5]) << sc.shift());
  ew_model_read_error(vp5, vp5 + 1, 3);
  ew_model_read_error(kp, kp + 1, 2);
  check(run(sc) == 3 && ew_model_record(1) == 3, "earlier page's value block wins");

  // Block-table line read error
  ew_model_reset();
  sc.install();
  ew_model_read_error(kBtBase + 4 * 9, kBtBase + 4 * 9 + 1, 2);
  check(run(sc) == 3 && ew_model_record(1) == 2, "block-table line read error");

  // The line holding only inline pages is not read
  ew_model_reset();
  Scene small;
  small.len = 64;
  setup(small, 117);
  ew_model_read_error(kBtBase, kBtBase + 64, 3);
  check(run(small) == 0, "no block-table read for inline pages");

  // Write error: later writes still land, status 4
  ew_model_reset();
  sc.install();
  ew_model_write_error(kOAddr + 3 * 128 + 2, kOAddr + 3 * 128 + 4, 2);
  check(run(sc) == 4 && ew_model_record(1) == 2, "write error status and response");
  bool later = sc.out_bits(4, 0) != kSentinel && sc.out_bits(15, 0) != kSentinel &&
               sc.lse_bits(15) != 0xDEADDEADu && sc.out_bits(3, 0) == kSentinel;
  check(later, "writes after a write error still land");

  // A read error wins over a write error of an earlier pass
  ew_model_read_error(kQAddr + 8 * 128, kQAddr + 8 * 128 + 2, 3);
  check(run(sc) == 3 && ew_model_record(1) == 3, "read-side error wins over a write error");

  // FP8 scale entry read comes before the key block
  ew_model_reset();
  Scene f8;
  f8.len = 100;
  f8.fp8 = 1;
  setup(f8, 118);
  uint64_t entry = kScaleBase + (uint64_t(f8.phys[2]) << f8.scale_shift);
  uint64_t k2 = kKBase + (uint64_t(f8.phys[2]) << f8.shift());
  ew_model_read_error(k2, k2 + 1, 2);
  ew_model_read_error(entry + 4, entry + 8, 3);
  check(run(f8) == 3 && ew_model_record(1) == 3, "scale entry read error first");

  // A scale entry is read as its 64-byte line. Physical pages 7 to 25 are
  // fetched, so entry 8 shares a line with pages 10 and 13 and entry 32 with none.
  ew_model_reset();
  f8.install();
  ew_model_read_error(kScaleBase + 8 * 8, kScaleBase + 8 * 9, 2);
  check(run(f8) == 3 && ew_model_record(1) == 2, "error on a neighbour entry of the line");
  check(outputs_untouched(f8, 0), "scale line read error writes nothing");
  ew_model_reset();
  f8.install();
  ew_model_read_error(kScaleBase + 8 * 32, kScaleBase + 8 * 33, 2);
  ew_model_read_error(kScaleBase + 8 * 26 + 4, kScaleBase + 8 * 26 + 6, 3);
  check(run(f8) == 3 && ew_model_record(1) == 3, "the line of page 25 fails, line 4 is not read");
  ew_model_reset();
  f8.install();
  ew_model_read_error(kScaleBase + 8 * 32, kScaleBase + 8 * 40, 2);
  check(run(f8) == 0, "a line holding no fetched entry is not read");

  // Append source read error writes nothing
  ew_model_reset();
  Scene ap;
  ap.len = 30;
  ap.tokens = 2;
  ap.append = 1;
  setup(ap, 119);
  uint64_t src_v1 = kAppAddr + 2 * 64 * 3;
  ew_model_read_error(src_v1, src_v1 + 2, 2);
  check(run(ap) == 3 && ew_model_record(1) == 2, "append source read error");
  std::vector<uint16_t> row(64);
  ew_model_mem_read_block(ap.k_row_addr(28), row.data(), 128);
  check(row[0] == ap.k[28 * 64] && outputs_untouched(ap, 0), "append read error writes nothing");

  // Page fault on the append's own page stops before any cache write
  ew_model_reset();
  Scene af;
  af.len = 70;
  af.tokens = 2;
  af.append = 1;
  setup(af, 120);
  ew_model_mem_write32(kBtBase + 4 * 4, 0xFFFFFFFFu);
  check(run(af) == 2 && ew_model_record(1) == 4, "append page fault detail");
  check(outputs_untouched(af, 0), "append page fault writes nothing");

  // Append write error is a write error, attention still sees the new rows
  ew_model_reset();
  setup(ap, 119);
  ew_model_write_error(ap.v_row_addr(29), ap.v_row_addr(29) + 1, 3);
  check(run(ap) == 4 && ew_model_record(1) == 3, "append write error");
  for (int j = 0; j < 2; j++) {
    for (int e = 0; e < 64; e++) {
      ap.k[(28 + j) * 64 + e] = ap.app[j * 64 + e];
      ap.v[(28 + j) * 64 + e] = ap.app[(2 + j) * 64 + e];
    }
  }
  compare(ap, "attention after an append write error");

  // Write error detail: an append row failure names the code, whatever the
  // output writes gave; the first failing append row in source order decides
  uint64_t o_row1 = kOAddr + 1 * 128;
  ew_model_reset();
  setup(ap, 119);
  ew_model_write_error(o_row1, o_row1 + 64, 3);
  ew_model_write_error(ap.k_row_addr(29), ap.k_row_addr(29) + 64, 2);
  check(run(ap) == 4 && ew_model_record(1) == 2, "append SLVERR over output DECERR");
  ew_model_reset();
  setup(ap, 119);
  ew_model_write_error(o_row1, o_row1 + 64, 2);
  ew_model_write_error(ap.v_row_addr(28), ap.v_row_addr(28) + 64, 3);
  check(run(ap) == 4 && ew_model_record(1) == 3, "append DECERR over output SLVERR");
  ew_model_reset();
  setup(ap, 119);
  ew_model_write_error(ap.v_row_addr(29), ap.v_row_addr(29) + 64, 3);
  ew_model_write_error(ap.k_row_addr(29), ap.k_row_addr(29) + 64, 2);
  check(run(ap) == 4 && ew_model_record(1) == 2, "key row before value row");

  // Without an append, the first failing output or LSE write in issue order
  Scene wo;
  wo.len = 40;
  wo.groups = 8;
  wo.tokens = 2;
  setup(wo, 121);
  ew_model_write_error(kOAddr + 5 * 128, kOAddr + 6 * 128, 2);
  ew_model_write_error(kOAddr + 2 * 128, kOAddr + 3 * 128, 3);
  check(run(wo) == 4 && ew_model_record(1) == 3, "output row 2 before row 5");
  ew_model_reset();
  wo.install();
  ew_model_write_error(kOAddr + 9 * 128, kOAddr + 10 * 128, 3);
  ew_model_write_error(kLseAddr, kLseAddr + 4, 2);
  check(run(wo) == 4 && ew_model_record(1) == 2, "pass 0 LSE before pass 1 rows");

  // The LSE beat is answered as a whole, so pass 0's lanes stay unwritten when
  // the error lies in pass 1's lanes
  ew_model_reset();
  wo.install();
  ew_model_write_error(kLseAddr + 60, kLseAddr + 64, 2);
  check(run(wo) == 4 && ew_model_record(1) == 2, "LSE lane error");
  check(wo.lse_bits(0) == 0xDEADDEADu && wo.out_bits(0, 0) != kSentinel, "LSE beat as a whole");
}

}  // namespace

int main() {
  test_tables();
  test_exp2();
  test_rounding();
  test_wacc();
  test_scores();
  test_fp8();
  test_one_token();
  test_tail_page();
  test_fully_masked();
  test_window();
  test_fp8_nan();
  test_scales();
  test_extremes();
  test_cancel();
  test_wadd_cancel();
  test_rows_not_multiple();
  test_causal_and_tree();
  test_split();
  test_append_bf16();
  test_append_fp8();
  test_validation();
  test_errors();

  printf("%d checks, %d failures\n", g_checks, g_failures);
  if (g_failures) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
