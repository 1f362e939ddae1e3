// =============================================================================
// ew_wacc_add.sv
// Sum of two wide accumulator images
// =============================================================================

module ew_wacc_add
  import ew_pkg::*;
(
    input  ew_wacc_t x_i,
    input  ew_wacc_t y_i,
    output ew_wacc_t sum_o
);

  localparam int MAN_W = EW_WACC_MAN_W;
  localparam int EXP_W = EW_WACC_EXP_W;

  assign sum_o = wacc_add(x_i, y_i);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Combinational, with no handshake or state, so only the datapath is checked.
  // The sign checks also exclude an overflow of the sum. The exponent bound
  // holds for each nonzero operand, and is waived where the raised exponent
  // wraps, which only the random state of an unwritten accumulator can reach.
`ifndef SYNTHESIS
  logic x_big;
  logic y_big;
  logic exp_wrap;
  logic x_positive;
  logic y_positive;
  logic x_bound;
  logic y_bound;

  assign x_big = (x_i.man[MAN_W-1-:3] != 3'b000) && (x_i.man[MAN_W-1-:3] != 3'b111);
  assign y_big = (y_i.man[MAN_W-1-:3] != 3'b000) && (y_i.man[MAN_W-1-:3] != 3'b111);
  assign exp_wrap   = (x_big && (x_i.exp == {1'b0, {(EXP_W - 1) {1'b1}}}))
                   || (y_big && (y_i.exp == {1'b0, {(EXP_W - 1) {1'b1}}}));
  assign x_positive = !x_i.man[MAN_W-1];
  assign y_positive = !y_i.man[MAN_W-1];
  assign x_bound = (x_i.man == '0) || ($signed(sum_o.exp) >= $signed(x_i.exp));
  assign y_bound = (y_i.man == '0) || ($signed(sum_o.exp) >= $signed(y_i.exp));

  always_comb begin
    a_nan_either : assert final (sum_o.nan == (x_i.nan || y_i.nan));
    a_sign_positive : assert final (!(x_positive && y_positive) || !sum_o.man[MAN_W-1]);
    a_sign_negative : assert final (!(!x_positive && !y_positive) || sum_o.man[MAN_W-1]);
    a_exp_bound : assert final (exp_wrap || (x_bound && y_bound));
  end
`endif

endmodule
