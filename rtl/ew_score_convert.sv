// =============================================================================
// ew_score_convert.sv
// Scaled product to 16.32 score with saturation
// =============================================================================

module ew_score_convert
  import ew_pkg::*;
#(
  parameter int SHIFT_W = $clog2(EW_PROD_W)
) (
  // Read only by the assertions, so unused when they are compiled out
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  valid_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic                  left_i,     // shift left, else right
  input  logic                  beyond_i,   // left shift past the format
  input  logic [SHIFT_W-1:0]    amount_i,
  input  logic [SHIFT_W-1:0]    spill_i,    // right shift that leaves the bits above the score
  input  logic [EW_PROD_W-1:0]  product_i,
  output logic [EW_SCORE_W-1:0] score_o
);

  localparam int W      = EW_SCORE_W;
  localparam int PROD_W = EW_PROD_W;

  localparam logic [W-1:0] SCORE_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam logic [W-1:0] SCORE_MIN = {1'b1, {(W - 1) {1'b0}}};

  logic signed [PROD_W-1:0] value;
  logic signed [PROD_W-1:0] above;
  logic        [W-1:0]      shifted;
  logic                     overflow;

  assign value = signed'(product_i);

  // Bits above the score must all repeat the sign
  assign above    = value >>> spill_i;
  assign overflow = beyond_i ? (product_i != '0) : !((above == '0) || (above == '1));

  // A right shift rounds toward minus infinity
  assign shifted = W'(left_i ? (value <<< amount_i) : (value >>> amount_i));

  always_comb begin
    if (overflow) begin
      score_o = product_i[PROD_W-1] ? SCORE_MIN : SCORE_MAX;
    end else begin
      score_o = shifted;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Shift plan bounds
  a_left_plan : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_i && left_i) |-> (32'(amount_i) + 32'(spill_i) == W - 1));

  a_right_plan : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_i && !left_i) |-> (!beyond_i && (32'(amount_i) <= PROD_W - 1)
      && (32'(spill_i) == ((32'(amount_i) + W - 1 > PROD_W - 1) ? PROD_W - 1
                                                                : 32'(amount_i) + W - 1))));

  // Result range: the sign survives, and saturation happens only on overflow
  a_sign_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> (score_o[W-1] == product_i[PROD_W-1]));

  a_saturate_only : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_i && !overflow) |-> (score_o == shifted));

  a_zero_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_i && (product_i == '0)) |-> (score_o == '0));
`endif

endmodule
