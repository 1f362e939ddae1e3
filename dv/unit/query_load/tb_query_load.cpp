// =============================================================================
// tb_query_load.cpp
// DPI glue between the query loader testbench and the model
// =============================================================================

#include <stdint.h>

#include "ew_model.h"
#include "svdpi.h"

// Element i of a packed [255:0][15:0] vector is half i%2 of word i/2
extern "C" int tb_max_exp16(const svBitVecVal *q, int d) {
  uint16_t qq[256];
  for (int i = 0; i < d; i++) qq[i] = uint16_t(q[i / 2] >> (16 * (i % 2)));
  return int(ew_k_max_exp16(qq, d));
}
