// =============================================================================
// ew_softmax_exp2.sv
// Formal stand-in for one exp2 row, outputs tied off
// =============================================================================

module ew_softmax_exp2
  import ew_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  advance_i,
    input  logic                  valid_i,
    input  logic [EW_SCORE_W-1:0] score_i,
    input  logic [    EW_M_W-1:0] m_i,
    input  logic                  vis_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  EW_X40_W-1:0] p_o,
    output logic [          31:0] p24_o
);

  assign p_o   = '0;
  assign p24_o = '0;

endmodule
