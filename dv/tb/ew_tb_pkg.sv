// =============================================================================
// ew_tb_pkg.sv
// Top-level testbench classes and helpers
// =============================================================================

package ew_tb_pkg;

  import ew_pkg::*;

  // ===========================================================================
  // Model glue
  // ===========================================================================

  import "DPI-C" function void tb_model_reset();
  import "DPI-C" function void tb_model_write32(
    longint unsigned addr,
    int unsigned data
  );
  import "DPI-C" function int unsigned tb_model_read32(longint unsigned addr);
  import "DPI-C" function void tb_model_write_line(
    longint unsigned addr,
    input bit [511:0] data
  );
  import "DPI-C" function void tb_model_read_line(
    longint unsigned addr,
    output bit [511:0] data
  );
  import "DPI-C" function void tb_model_read_error(
    longint unsigned lo,
    longint unsigned hi,
    int resp
  );
  import "DPI-C" function void tb_model_read_error_after(
    longint unsigned lo,
    longint unsigned hi,
    int resp,
    int unsigned skip
  );
  import "DPI-C" function void tb_model_write_error(
    longint unsigned lo,
    longint unsigned hi,
    int resp
  );
  import "DPI-C" function void tb_model_set_part_default(int unsigned pages);
  import "DPI-C" function void tb_model_set_build(
    int fp8_en,
    int append_en,
    int tree_en
  );
  import "DPI-C" function int tb_model_run(longint unsigned desc_addr);
  import "DPI-C" function int unsigned tb_model_record(int word);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  // The engine's sizes come from the file list of the build under test, since
  // BUILD reports only the three options
`ifndef EW_TOP_CFG
  `define EW_TOP_CFG EW_CFG_DEFAULT
`endif
  localparam ew_cfg_t TB_CFG = `EW_TOP_CFG;

  typedef bit [EW_DATA_W-1:0] line_t;
  typedef bit [EW_STRB_W-1:0] strb_t;
  typedef bit [41:0] line_idx_t;

  localparam int unsigned RESET_GRACE = 4;  // synchronizer cycles after rst_ni rises
  localparam real LOG2E = 1.4426950408889634;
  localparam int unsigned POISON_COUNT = 4;
  localparam bit [15:0] POISON[POISON_COUNT] = '{16'h7FC0, 16'h7F80, 16'hFF80, 16'h7F7F};

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic longint unsigned round_up(longint unsigned x, longint unsigned align);
    return (x + align - 1) / align * align;
  endfunction

  // Stimulus draws come from their own generator (xorshift64*), so that the
  // data of a seed does not depend on how often the bus models drew numbers
  longint unsigned stim_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void stim_seed(int unsigned seed);
    stim_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 17) ^ 64'(seed);
    if (stim_state == 0) stim_state = 1;
  endfunction

  function automatic int unsigned stim_next();
    stim_state ^= stim_state >> 12;
    stim_state ^= stim_state << 25;
    stim_state ^= stim_state >> 27;
    return 32'((stim_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  // Uniform in [min(a, b), max(a, b)]
  function automatic int unsigned stim_range(int unsigned a, int unsigned b = 0);
    int unsigned lo = (a < b) ? a : b;
    int unsigned hi = (a < b) ? b : a;
    return lo + stim_next() % (hi - lo + 1);
  endfunction

  // Zero-mean BF16 with a biased exponent in [emin, emax]
  function automatic bit [15:0] rand_bf16(int emin, int emax);
    bit [15:0] x;
    x[15]   = 1'(stim_range(1));
    x[14:7] = 8'(stim_range(emax, emin));
    x[6:0]  = 7'(stim_range(127));
    return x;
  endfunction

  // FP32 pattern of a positive real, truncated
  function automatic bit [31:0] real_to_fp32(real x);
    bit [34:0] top = 35'($realtobits(x) >> 29);
    bit [ 7:0] e = 8'(int'(top[33:23]) - 1023 + 127);
    return {top[34], e, top[22:0]};
  endfunction

  function automatic real fp32_to_real(bit [31:0] x);
    bit [63:0] d;
    if (x[30:0] == 0) return 0.0;
    d = {x[31], 11'(int'(x[30:23]) - 127 + 1023), x[22:0], 29'b0};
    return $bitstoreal(d);
  endfunction

  // ===========================================================================
  // Classes
  // ===========================================================================

  typedef class ew_tb_scoreboard;

  `include "ew_tb_alloc.svh"
  `include "ew_tb_mem.svh"
  `include "ew_tb_jitter.svh"
  `include "ew_tb_cmd.svh"
  `include "ew_tb_scoreboard.svh"
  `include "ew_tb_axi_rd.svh"
  `include "ew_tb_axi_wr.svh"
  `include "ew_tb_axil_drv.svh"
  `include "ew_tb_env.svh"
  `include "ew_tb_tests.svh"
  `include "ew_tb_csr_tests.svh"
  `include "ew_tb_fp8_cmd.svh"
  `include "ew_tb_fp8_tests.svh"
  `include "ew_tb_splitk_tests.svh"

endpackage
