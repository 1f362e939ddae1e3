// =============================================================================
// ew_out_bank.sv
// Formal stand-in for the merge bank entries, no data
// =============================================================================

module ew_out_bank
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     [            1:0] issue_acc_i,
    input  logic     [EW_WACC_EXP_W:0] bank_shift_i,
    output ew_wacc_t                   next_o,

    input logic           write_i,
    input logic     [1:0] write_acc_i,
    input ew_wacc_t       write_data_i,

    input logic           restore_i,
    input logic     [1:0] restore_acc_i,
    input ew_wacc_t       restore_data_i,

    input  logic     [1:0] read_acc_i,
    output ew_wacc_t       bank_o
);

  assign next_o = '0;
  assign bank_o = '0;

endmodule
