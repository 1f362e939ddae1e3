// =============================================================================
// ew_out_mac.sv
// Formal stand-in for the multiply-add cell, no data
// =============================================================================

module ew_out_mac
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     [            1:0] read_acc_i,
    input logic                       touch_i,
    input logic                       fresh_i,
    input logic     [EW_WACC_EXP_W:0] shift_i,
    input logic     [   EW_X40_W-1:0] p_i,
    input logic                       vis_i,
    input logic     [           15:0] v_i,
    input logic                       merge_i,
    input logic                       add_i,
    input ew_wacc_t                   bank_i,

    input  logic           write_i,
    input  logic     [1:0] write_acc_i,
    output ew_wacc_t       sum_o,

    input logic           restore_i,
    input logic     [1:0] restore_acc_i,
    input ew_wacc_t       restore_data_i,

    input  logic     [1:0] drain_acc_i,
    output ew_wacc_t       acc_o
);

  assign sum_o = '0;
  assign acc_o = '0;

endmodule
