// =============================================================================
// ew_score_convert.sv
// Block sum to 16.32 score with saturation
// =============================================================================

module ew_score_convert
  import ew_pkg::*;
#(
  parameter int SHIFT_W = $clog2(EW_SCORE_W)
) (
  input  logic                  left_i,    // shift left, else right
  input  logic                  beyond_i,  // left shift past the format
  input  logic [SHIFT_W-1:0]    amount_i,
  input  logic [SHIFT_W-1:0]    spill_i,   // W - 1 - amount_i
  input  logic [EW_SCORE_W-1:0] sum_i,
  output logic [EW_SCORE_W-1:0] score_o
);

  localparam int W = EW_SCORE_W;

  localparam logic [W-1:0] SCORE_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam logic [W-1:0] SCORE_MIN = {1'b1, {(W - 1) {1'b0}}};

  logic signed [W-1:0] value;
  logic signed [W-1:0] spill;
  logic                overflow;

  assign value = signed'(sum_i);

  // Bits pushed out on the left must all repeat the sign
  assign spill    = value >>> spill_i;
  assign overflow = beyond_i ? (sum_i != '0) : !((spill == '0) || (spill == '1));

  // A right shift rounds toward minus infinity
  always_comb begin
    if (!left_i) begin
      score_o = value >>> amount_i;
    end else if (overflow) begin
      score_o = sum_i[W-1] ? SCORE_MIN : SCORE_MAX;
    end else begin
      score_o = sum_i << amount_i;
    end
  end

endmodule
