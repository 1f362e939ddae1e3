// =============================================================================
// ew_out_bank.sv
// Merge bank entries of one row and lane
// =============================================================================

module ew_out_bank
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Merge of one accumulator of a finished partition
    input logic                       merge_i,
    input logic     [            1:0] merge_acc_i,
    input logic                       part_seen_i,
    input logic                       bank_seen_i,
    input logic     [EW_WACC_EXP_W:0] bank_shift_i,
    input logic     [EW_WACC_EXP_W:0] part_shift_i,
    input ew_wacc_t                   acc_i,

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
  // Scale and wide add
  // ===========================================================================

  ew_wacc_t       bank_next_q;
  logic     [1:0] next_acc;

  // The entry to merge is read a cycle early, which takes the four-to-one
  // read off the add path. The merge visits entries 0 to 3 in order, and an
  // entry is never written in the cycle before its own merge.
  assign next_acc = merge_i ? merge_acc_i + 2'd1 : 2'd0;

  always_ff @(posedge clk_i) begin
    bank_next_q <= bank_q[next_acc];
  end

  // The sum is formed inside the merge branch so that simulation evaluates
  // the add only on a merge cycle. A merge overrides a restore of the same
  // entry.
  always_ff @(posedge clk_i) begin
    if (restore_i) begin
      bank_q[restore_acc_i] <= restore_data_i;
    end
    if (merge_i && part_seen_i) begin
      if (bank_seen_i) begin
        bank_q[merge_acc_i] <=
            wacc_add(scale(bank_next_q, bank_shift_i), scale(acc_i, part_shift_i));
      end else begin
        bank_q[merge_acc_i] <= acc_i;
      end
    end
  end

  assign bank_o = bank_q[read_acc_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_next_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (merge_i && part_seen_i && bank_seen_i) |-> (bank_next_q == bank_q[merge_acc_i]));
`endif

endmodule
