// =============================================================================
// tb_query_load.cpp
// DPI glue between the query loader testbench and the model
// =============================================================================

#include <stdint.h>

#include "ew_model.h"
#include "svdpi.h"

extern "C" long long tb_qscale(int q_bf16, int c_fp32) {
  return (long long)ew_k_qscale(uint16_t(q_bf16), uint32_t(c_fp32));
}

// Element i of a packed [255:0][39:0] vector holds bits 40i + 39 to 40i
extern "C" int tb_max_exp40(const svBitVecVal *q, int d) {
  uint64_t qp[256];
  for (int i = 0; i < d; i++) {
    uint64_t x = 0;
    for (int b = 0; b < 40; b++) {
      int bit = 40 * i + b;
      x |= uint64_t((q[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    qp[i] = x;
  }
  return int(ew_k_max_exp40(qp, d));
}
