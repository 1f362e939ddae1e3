// =============================================================================
// ew_score_convert_syn.sv
// Score conversion between registers, for timing only
// =============================================================================

// In ew_score_array the sum comes from the score row's output register and the
// plan from the stage 6 register. The converted score passes the two-to-one
// select of the FP8 path into the write port of the score FIFO, which the
// output register and its select stand for here.
module ew_score_convert_syn
  import ew_pkg::*;
#(
    parameter int SHIFT_W = $clog2(EW_SUM_W)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic                  left_i,
    input  logic                  beyond_i,
    input  logic [   SHIFT_W-1:0] amount_i,
    input  logic [   SHIFT_W-1:0] spill_i,
    input  logic [  EW_SUM_W-1:0] sum_i,
    input  logic                  other_valid_i,
    input  logic [EW_SCORE_W-1:0] other_i,
    output logic [EW_SCORE_W-1:0] score_o
);

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic                  valid_q;
  logic                  left_q;
  logic                  beyond_q;
  logic [   SHIFT_W-1:0] amount_q;
  logic [   SHIFT_W-1:0] spill_q;
  logic [  EW_SUM_W-1:0] sum_q;
  logic                  other_valid_q;
  logic [EW_SCORE_W-1:0] other_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      other_valid_q <= 1'b0;
    end else begin
      valid_q       <= valid_i;
      other_valid_q <= other_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    left_q   <= left_i;
    beyond_q <= beyond_i;
    amount_q <= amount_i;
    spill_q  <= spill_i;
    sum_q    <= sum_i;
    other_q  <= other_i;
  end

  // ===========================================================================
  // Conversion
  // ===========================================================================

  logic [EW_SCORE_W-1:0] converted;

  ew_score_convert #(
      .SHIFT_W(SHIFT_W)
  ) u_convert (
      .valid_i (valid_q),
      .left_i  (left_q),
      .beyond_i(beyond_q),
      .amount_i(amount_q),
      .spill_i (spill_q),
      .sum_i   (sum_q),
      .score_o (converted)
  );

  // ===========================================================================
  // FIFO write
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (valid_q || other_valid_q) begin
      score_o <= other_valid_q ? other_q : converted;
    end
  end

endmodule
