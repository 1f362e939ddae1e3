// =============================================================================
// ew_out_bank.sv
// Merge bank entries of one row and lane
// =============================================================================

module ew_out_bank
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry read for a merge operation, lowered by bank_shift
    input  logic     [            1:0] issue_acc_i,
    input  logic     [EW_WACC_EXP_W:0] bank_shift_i,
    output ew_wacc_t                   next_o,

    // Merge result from the multiply-add cell
    input logic           write_i,
    input logic     [1:0] write_acc_i,
    input ew_wacc_t       write_data_i,

    // Restore of one entry
    input logic           restore_i,
    input logic     [1:0] restore_acc_i,
    input ew_wacc_t       restore_data_i,

    // Drain and save
    input  logic     [1:0] read_acc_i,
    output ew_wacc_t       bank_o
);

  localparam int ACCS = 4;
  localparam int EXP_W = EW_WACC_EXP_W;
  localparam int DIFF_W = EXP_W + 2;

  typedef logic signed [DIFF_W-1:0] diff_t;

  ew_wacc_t bank_q[ACCS];

  // Exponent lowered by n, or cleared when it would pass the floor
  function automatic ew_wacc_t scale(input ew_wacc_t value, input logic [EXP_W:0] shift);
    diff_t    lowered;
    ew_wacc_t result;
    lowered = diff_t'($signed(value.exp)) - diff_t'({1'b0, shift});
    result  = value;
    if (!value.nan) begin
      if (lowered < diff_t'(EW_WACC_EXP_MIN)) begin
        result.man = '0;
        result.exp = EW_WACC_EXP_MIN;
      end else begin
        result.exp = lowered[EXP_W-1:0];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Read register
  // ===========================================================================

  // Loaded in every cycle, since only the cycle after a merge issue uses it.
  // The array holds bank_shift for the whole merge.
  ew_wacc_t next_q;

  always_ff @(posedge clk_i) begin
    next_q <= scale(bank_q[issue_acc_i], bank_shift_i);
  end

  assign next_o = next_q;

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (restore_i) begin
      bank_q[restore_acc_i] <= restore_data_i;
    end
    if (write_i) begin
      bank_q[write_acc_i] <= write_data_i;
    end
  end

  assign bank_o = bank_q[read_acc_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_write_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(write_i && restore_i && (write_acc_i == restore_acc_i)));
`endif

endmodule
