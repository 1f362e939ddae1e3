// =============================================================================
// tb_query_load.cpp
// DPI glue between the query loader testbench and the model
// =============================================================================

#include <stdint.h>

#include "ew_model.h"
#include "svdpi.h"

extern "C" int tb_qscale(int q_bf16, int c_fp32) {
  return int(ew_k_qscale(uint16_t(q_bf16), uint32_t(c_fp32)));
}

// Element i of a packed [255:0][31:0] vector is word i
extern "C" int tb_max_exp32(const svBitVecVal *q, int d) {
  uint32_t qp[256];
  for (int i = 0; i < d; i++) qp[i] = q[i];
  return int(ew_k_max_exp32(qp, d));
}
