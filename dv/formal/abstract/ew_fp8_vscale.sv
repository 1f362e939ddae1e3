// =============================================================================
// ew_fp8_vscale.sv
// Formal stand-in for one FP8 V scale row, output tied off
// =============================================================================

module ew_fp8_vscale
  import ew_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                clk_i,
    input  logic                advance_i,
    input  logic [EW_X40_W-1:0] p_i,
    input  logic                vis_i,
    input  logic [        31:0] vscale_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [EW_X40_W-1:0] pv_o
);

  assign pv_o = '0;

endmodule
