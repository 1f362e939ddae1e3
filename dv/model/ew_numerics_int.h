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

uint32_t table_exp2(int j);
uint32_t table_recip(int j);
uint32_t table_log2(int j);

}  // namespace ew

#endif
