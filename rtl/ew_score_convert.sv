// =============================================================================
// ew_score_convert.sv
// Exact product sum to 16.32 score with saturation
// =============================================================================

module ew_score_convert
  import ew_pkg::*;
#(
  parameter int SHIFT_W = $clog2(EW_SUM_W)
) (
  // Read only by the assertions, so unused when they are compiled out
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                  valid_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic                  left_i,    // shift left, else right
  input  logic                  beyond_i,  // left shift past the format
  input  logic [SHIFT_W-1:0]    amount_i,
  input  logic [SHIFT_W-1:0]    spill_i,   // right shift that leaves the bits above the score
  input  logic [EW_SUM_W-1:0]   sum_i,
  output logic [EW_SCORE_W-1:0] score_o
);

  localparam int W     = EW_SCORE_W;
  localparam int SUM_W = EW_SUM_W;

  localparam logic [W-1:0] SCORE_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam logic [W-1:0] SCORE_MIN = {1'b1, {(W - 1) {1'b0}}};

  logic signed [SUM_W-1:0] value;
  logic signed [SUM_W-1:0] above;
  logic        [W-1:0]     shifted;
  logic                    overflow;

  assign value = signed'(sum_i);

  // Bits above the score must all repeat the sign
  assign above    = value >>> spill_i;
  assign overflow = beyond_i ? (sum_i != '0) : !((above == '0) || (above == '1));

  // A right shift rounds toward minus infinity
  assign shifted = W'(left_i ? (value <<< amount_i) : (value >>> amount_i));

  always_comb begin
    if (overflow) begin
      score_o = sum_i[SUM_W-1] ? SCORE_MIN : SCORE_MAX;
    end else begin
      score_o = shifted;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Plan and sign invariants
  always_comb begin
    int unsigned shift_amount;
    int unsigned spill_amount;
    shift_amount = 32'(amount_i);
    spill_amount = 32'(spill_i);
    if (valid_i && left_i) begin
      a_left_plan : assert final (shift_amount + spill_amount == W - 1);
    end
    if (valid_i && !left_i) begin
      a_right_plan : assert final (!beyond_i && (shift_amount <= SUM_W - 1)
        && (spill_amount == ((shift_amount + W - 1 > SUM_W - 1) ? SUM_W - 1
                                                                 : shift_amount + W - 1)));
    end
    if (valid_i) begin
      a_sign_kept : assert final (score_o[W-1] == sum_i[SUM_W-1]);
    end
  end
`endif

endmodule
