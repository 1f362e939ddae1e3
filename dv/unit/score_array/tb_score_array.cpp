// =============================================================================
// tb_score_array.cpp
// DPI glue between the score array testbench and the model
// =============================================================================

#include <stdint.h>

#include "ew_model.h"
#include "svdpi.h"

// =============================================================================
// Packed vector access
// =============================================================================

// Element i of a packed [255:0][39:0] vector holds bits 40i + 39 to 40i
static void unpack40(const svBitVecVal *v, uint64_t *out, int n) {
  for (int i = 0; i < n; i++) {
    uint64_t x = 0;
    for (int b = 0; b < 40; b++) {
      int bit = 40 * i + b;
      x |= uint64_t((v[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    out[i] = x;
  }
}

// Element i of a packed [255:0][15:0] vector is half i%2 of word i/2
static void unpack16(const svBitVecVal *v, uint16_t *out, int n) {
  for (int i = 0; i < n; i++) out[i] = uint16_t(v[i / 2] >> (16 * (i % 2)));
}

// =============================================================================
// Model calls
// =============================================================================

extern "C" long long tb_score(const svBitVecVal *q, const svBitVecVal *k, int d) {
  uint64_t qp[256];
  uint16_t kk[256];
  unpack40(q, qp, d);
  unpack16(k, kk, d);
  return ew_k_score(qp, kk, d);
}

extern "C" int tb_max_exp40(const svBitVecVal *q, int d) {
  uint64_t qp[256];
  unpack40(q, qp, d);
  return int(ew_k_max_exp40(qp, d));
}

extern "C" int tb_max_exp16(const svBitVecVal *k, int d) {
  uint16_t kk[256];
  unpack16(k, kk, d);
  return int(ew_k_max_exp16(kk, d));
}

extern "C" long long tb_qscale(int q_bf16, int c_fp32) {
  return (long long)ew_k_qscale(uint16_t(q_bf16), uint32_t(c_fp32));
}

extern "C" long long tb_score_scale(long long s, int ks_fp32) {
  return (long long)ew_k_score_scale(int64_t(s), uint32_t(ks_fp32));
}
