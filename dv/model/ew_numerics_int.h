// =============================================================================
// ew_numerics_int.h
// Model-internal number helpers shared by the kernels
// =============================================================================

#ifndef EW_NUMERICS_INT_H
#define EW_NUMERICS_INT_H

#include <stdint.h>

namespace ew {

typedef unsigned __int128 u128;

// Decoded FP32 or BF16 value, sig * 2^exp when finite
struct Num {
  enum Cls { kZero, kFinite, kInf, kNan };
  Cls      cls  = kZero;
  bool     sign = false;
  uint64_t sig  = 0;
  int      exp  = 0;
};

Num decode32(uint32_t bits);
Num decode16(uint16_t bits);

// rnd32 and rnd16 of sign * mag * 2^exp, with flush and overflow
uint32_t pack32(bool sign, u128 mag, int exp);
uint16_t pack16(bool sign, u128 mag, int exp);

// X40: decode, and rnd40 of sign * mag * 2^exp with flush and overflow
Num      decode40(uint64_t bits);
uint64_t pack40(bool sign, u128 mag, int exp);

// Wide accumulator, value man * 2^exp
const int kWaccExpMin = -2048;
struct Wacc {
  bool    nan = false;
  int     exp = kWaccExpMin;
  int64_t man = 0;
};
Wacc     wacc_unpack(uint64_t bits);
uint64_t wacc_pack(const Wacc &w);

// Right shifts by any nonnegative amount: floor, and nearest even
int64_t asr(int64_t x, int64_t sh);
int64_t rsh(int64_t x, int64_t sh);

// y = 2^(f / 2^32) * 2^40 from the exp2 tables, 2^40 <= y < 2^41
uint64_t exp2_y(uint32_t f);

// Combined scale, sign * man * 2^exp with 2^31 <= man < 2^32 when finite and nonzero
struct Scale {
  bool     sign      = false;
  bool     zero      = false;
  bool     nonfinite = false;
  uint32_t man       = 0;
  int      exp       = 0;
};
Scale    combined_scale(uint32_t c_fp32, uint32_t ks_fp32, bool fp8);
uint64_t cs_pack(const Scale &cs);

// Aligned sum S at the bound E = eqmax + ekmax, and the score from S and cs
int64_t score_sum(const uint16_t *q, const uint16_t *k, int d, int eqmax, int ekmax);
int64_t score_scaled(int64_t sum, int e, const Scale &cs);

uint64_t table_exp2_coarse(int j);
uint32_t table_exp2_fine(int k);
uint32_t table_recip(int j);
uint32_t table_log2(int j);

}  // namespace ew

#endif
