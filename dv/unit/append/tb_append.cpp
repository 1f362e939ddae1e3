// =============================================================================
// tb_append.cpp
// DPI glue between the append writer testbench and the model
// =============================================================================

#include <stdint.h>

#include "ew_model.h"

// E4M3 byte in bits 7:0, saturation flag in bit 8
extern "C" int tb_bf16_to_fp8(int x_bf16, int inv_fp32) {
  int sat = 0;
  uint8_t y = ew_k_bf16_to_fp8(uint16_t(x_bf16), uint32_t(inv_fp32), &sat);
  return int(y) | (sat ? 0x100 : 0);
}
