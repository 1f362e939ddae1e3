// =============================================================================
// ew_merge_lane.sv
// Formal stand-in for one finalize lane, no data
// =============================================================================

module ew_merge_lane
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic           beat_i,
    input logic     [1:0] dcode_i,
    input logic     [1:0] acc_i,
    input ew_wacc_t       value_i,

    input logic [24:0] rc_i,
    input logic [ 7:0] l_exp_i,
    input logic        row_nan_i,
    input logic        row_empty_i,

    input logic out_valid_i,

    output logic [15:0] out_o,
    output logic        nan_o
);

  assign out_o = '0;
  assign nan_o = 1'b0;

endmodule
