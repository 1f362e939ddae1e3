// =============================================================================
// ew_tb_dpi.cpp
// DPI-C glue between the testbench and the model
// =============================================================================

#include <stdint.h>

#include "ew_model.h"
#include "svdpi.h"

namespace {

const int kLineBytes = 64;
const int kLineWords = kLineBytes / 4;

}  // namespace

extern "C" {

void tb_model_reset(void) { ew_model_reset(); }

void tb_model_write32(uint64_t addr, uint32_t data) { ew_model_mem_write32(addr, data); }

uint32_t tb_model_read32(uint64_t addr) { return ew_model_mem_read32(addr); }

// One 64-byte line, word 0 in the low bits
void tb_model_write_line(uint64_t addr, const svBitVecVal *data) {
  uint8_t bytes[kLineBytes];
  for (int w = 0; w < kLineWords; w++) {
    for (int b = 0; b < 4; b++) bytes[4 * w + b] = uint8_t(data[w] >> (8 * b));
  }
  ew_model_mem_write_block(addr, bytes, kLineBytes);
}

void tb_model_read_line(uint64_t addr, svBitVecVal *data) {
  uint8_t bytes[kLineBytes];
  ew_model_mem_read_block(addr, bytes, kLineBytes);
  for (int w = 0; w < kLineWords; w++) {
    data[w] = uint32_t(bytes[4 * w]) | (uint32_t(bytes[4 * w + 1]) << 8) |
              (uint32_t(bytes[4 * w + 2]) << 16) | (uint32_t(bytes[4 * w + 3]) << 24);
  }
}

void tb_model_read_error(uint64_t lo, uint64_t hi, int resp) { ew_model_read_error(lo, hi, resp); }

void tb_model_read_error_after(uint64_t lo, uint64_t hi, int resp, uint32_t skip) {
  ew_model_read_error_after(lo, hi, resp, skip);
}

void tb_model_write_error(uint64_t lo, uint64_t hi, int resp) {
  ew_model_write_error(lo, hi, resp);
}

void tb_model_set_part_default(uint32_t pages) { ew_model_set_part_default(pages); }

void tb_model_set_build(int fp8_en, int append_en, int tree_en) {
  ew_model_set_build(fp8_en, append_en, tree_en);
}

int tb_model_run(uint64_t desc_addr) { return ew_model_run(desc_addr); }

uint32_t tb_model_record(int word) { return ew_model_record(word); }

}  // extern "C"
