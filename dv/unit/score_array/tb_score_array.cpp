// =============================================================================
// tb_score_array.cpp
// DPI glue between the score array testbench and the model
// =============================================================================

#include <stdint.h>

#include "ew_model.h"
#include "svdpi.h"

// Element i of a packed [255:0][15:0] vector is half i%2 of word i/2
static void unpack16(const svBitVecVal *v, uint16_t *out, int n) {
  for (int i = 0; i < n; i++) out[i] = uint16_t(v[i / 2] >> (16 * (i % 2)));
}

extern "C" long long tb_score(const svBitVecVal *q, const svBitVecVal *k, int d, int c_fp32,
                              int ks_fp32, int fp8) {
  uint16_t qq[256];
  uint16_t kk[256];
  unpack16(q, qq, d);
  unpack16(k, kk, d);
  return ew_k_score(qq, kk, d, uint32_t(c_fp32), uint32_t(ks_fp32), fp8);
}

extern "C" long long tb_score_sum(const svBitVecVal *q, const svBitVecVal *k, int d) {
  uint16_t qq[256];
  uint16_t kk[256];
  unpack16(q, qq, d);
  unpack16(k, kk, d);
  return ew_k_score_sum(qq, kk, d);
}

extern "C" long long tb_score_cs(int c_fp32, int ks_fp32, int fp8) {
  return (long long)ew_k_score_cs(uint32_t(c_fp32), uint32_t(ks_fp32), fp8);
}

extern "C" int tb_max_exp16(const svBitVecVal *k, int d) {
  uint16_t kk[256];
  unpack16(k, kk, d);
  return int(ew_k_max_exp16(kk, d));
}
