// =============================================================================
// ew_model.h
// Bit-accurate reference model, C interface
// =============================================================================

#ifndef EW_MODEL_H
#define EW_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// =============================================================================
// Numeric kernels (raw bit patterns in and out)
// =============================================================================

// Formats: X40 values are bits 39:0 of a uint64_t ([39] sign, [38:31] FP32
// exponent field, [30:0] fraction, 32-bit significand). A wide accumulator
// (ew_wacc_t) is a uint64_t with bit 60 nan, bits 59:48 exp (two's
// complement), bits 47:0 man (two's complement), value man * 2^exp, bits 63:61
// zero, the bit order of the packed SystemVerilog struct.

// Largest biased exponent field of n FP32 or BF16 values
uint32_t ew_k_max_exp32(const uint32_t *x, int n);
uint32_t ew_k_max_exp16(const uint16_t *x, int n);

// Aligned exact sum S of one query row and one key token, sign-extended, one
// LSB weighs 2^(Eq + Ek - 290)
int64_t ew_k_score_sum(const uint16_t *q_bf16, const uint16_t *k_bf16, int d);

// Combined scale cs = c (fp8 = 0) or rnd40u(c * ks) (fp8 = 1), packed as
// [31:0] mcs (0 for a zero or nonfinite cs), [32] sign, [33] zero,
// [34] nonfinite, [63:48] ecs as int16 (0 for a zero or nonfinite cs).
// Nonfinite wins over zero. The sign is that of c, xor that of ks with FP8.
uint64_t ew_k_score_cs(uint32_t c_fp32, uint32_t ks_fp32, int fp8);

// Score of one row and one token, 16.32 fixed point, sign-extended, 0 when cs
// is zero or nonfinite
int64_t ew_k_score(const uint16_t *q_bf16, const uint16_t *k_bf16, int d, uint32_t c_fp32,
                   uint32_t ks_fp32, int fp8);

// ceil(s / 2^32)
int32_t ew_k_ceil(int64_t s);

// p = 2^(x / 2^32) for x <= 0, X40 (32-bit significand), 0 below the flush floor
uint64_t ew_k_exp2(int64_t x);

// p24, the same exponential rounded to FP32 from the same y, for the sum l
uint32_t ew_k_exp2_sum(int64_t x);

// rnd40(p * b), exact product, FP32 input rules
uint64_t ew_k_mul40(uint64_t p_x40, uint32_t b_fp32);

// rnd32(a + b) with the flush and NaN rules
uint32_t ew_k_add32(uint32_t a, uint32_t b);

// rnd32(a * b)
uint32_t ew_k_mul32(uint32_t a, uint32_t b);

// ftz(x * 2^-k), k >= 0, FP32 (the rescale of the running sum l)
uint32_t ew_k_rescale(uint32_t x, int k);

// Wide accumulator: fresh value, rescale by k (0..255, 255 clears), add of one
// visible token's product pv * v, wide add, and scale by 2^-k (k >= 0)
uint64_t ew_k_wacc_fresh(void);
uint64_t ew_k_wacc_rescale(uint64_t acc, int k);
uint64_t ew_k_wacc_fma(uint64_t acc, uint64_t pv_x40, uint16_t v_bf16);
uint64_t ew_k_wacc_add(uint64_t a, uint64_t b);
uint64_t ew_k_wacc_scale(uint64_t acc, int32_t k);

// 16-entry page sum in the fixed tree order
uint32_t ew_k_page_sum(const uint32_t *p16);

// rc for l (24-bit integer, 2^23 < rc <= 2^24) and the BF16 output
// rnd16(o.man * rc * 2^(o.exp - 24 - e)), rounded once
uint32_t ew_k_recip(uint32_t l_fp32);
uint16_t ew_k_normalize(uint64_t o_wacc, uint32_t l_fp32);

// lse = rnd32(rnd32((m + e) + lg) * ln2)
uint32_t ew_k_lse(int32_t m, uint32_t l_fp32);

// E4M3 to BF16 (exact) and BF16 to E4M3 append quantization with saturation
uint16_t ew_k_fp8_to_bf16(uint8_t x);
uint8_t  ew_k_bf16_to_fp8(uint16_t x, uint32_t inv_scale_fp32, int *saturated);

// Table entries: T1[j] (j 0..1023), D2[k] (k 0..1024), R[j] and G[j] (j 0..1024)
uint64_t ew_k_table_exp2_coarse(int j);
uint32_t ew_k_table_exp2_fine(int k);
uint32_t ew_k_table_recip(int j);
uint32_t ew_k_table_log2(int j);

// =============================================================================
// Command-level model
// =============================================================================

// Clears the memory image, error ranges and CSR settings
void ew_model_reset(void);

// Sparse byte-addressed memory image shared by the engine's reads and writes
void     ew_model_mem_write32(uint64_t addr, uint32_t data);
uint32_t ew_model_mem_read32(uint64_t addr);
void     ew_model_mem_write_block(uint64_t addr, const void *data, uint64_t bytes);
void     ew_model_mem_read_block(uint64_t addr, void *data, uint64_t bytes);

// A read (or write burst) answers with resp (2 SLVERR, 3 DECERR) when one of its
// 64-byte beats holds a byte in [lo, hi)
void ew_model_read_error(uint64_t lo, uint64_t hi, int resp);

// As ew_model_read_error, but the first skip reads of the range succeed. Reads
// are counted in processing order (section 3.5 of the datasheet), across runs.
void ew_model_read_error_after(uint64_t lo, uint64_t hi, int resp, uint32_t skip);
void ew_model_write_error(uint64_t lo, uint64_t hi, int resp);

// CSR default partition size in pages (reset value 64)
void ew_model_set_part_default(uint32_t pages);

// Build options the validation checks against (all present after reset)
void ew_model_set_build(int fp8_en, int append_en, int tree_en);

// Runs the command whose 128-byte descriptor is at desc_addr. Outputs, LSE and
// appended rows are written into the memory image. Returns the status code.
int ew_model_run(uint64_t desc_addr);

// The 32-byte completion record of the last run, word 0 to 7
uint32_t ew_model_record(int word);

// =============================================================================
// Error-budget study
// =============================================================================

// Stages that ew_model_study computes exactly (long double) instead of bit-exact
#define EW_STUDY_SUM    0x001u  // aligned sum truncation
#define EW_STUDY_CSCALE 0x002u  // combined scale rnd40u(c ks), FP8 keys
#define EW_STUDY_SCORE  0x004u  // 16.32 floor and saturation of the score
#define EW_STUDY_EXP    0x008u  // table exponential
#define EW_STUDY_FLOOR  0x010u  // p floor at 2^-126 and the flush of pv
#define EW_STUDY_PROUND 0x020u  // p and FP8 pv rounded to X40
#define EW_STUDY_ACC    0x040u  // wide accumulator adds and rescale
#define EW_STUDY_WADD   0x080u  // finalize wide adds and the split-K merge
#define EW_STUDY_LRECIP 0x100u  // p24, l sums and the reciprocal
#define EW_STUDY_BF16   0x200u  // BF16 output rounding

// With enable set, each later run also computes its outputs in long double
// with the stages in exact replaced by exact arithmetic. Outputs, rows x D in
// row order, are read with ew_model_study_read. Finite inputs only.
void ew_model_study(int enable, uint32_t exact);
void ew_model_study_read(double *out, uint64_t count);

#ifdef __cplusplus
}
#endif

#endif
