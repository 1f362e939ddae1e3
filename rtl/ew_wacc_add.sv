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
  localparam int DIFF_W = EXP_W + 2;
  localparam int SHIFT_W = 6;

  typedef logic signed [DIFF_W-1:0] diff_t;

  function automatic logic [SHIFT_W-1:0] clamp_shift(input diff_t distance);
    return (distance > diff_t'({SHIFT_W{1'b1}})) ? '1 : distance[SHIFT_W-1:0];
  endfunction

  diff_t                     distance;
  logic                      x_big;
  logic                      y_big;
  logic                      x_zero;
  logic                      y_zero;
  logic                      x_wins;
  logic        [SHIFT_W-1:0] x_shift;
  logic        [SHIFT_W-1:0] y_shift;
  logic        [  EXP_W-1:0] exp_sum;
  logic signed [  MAN_W-1:0] x_aligned;
  logic signed [  MAN_W-1:0] y_aligned;

  // An operand with three unequal top bits is shifted at least once, so the
  // sum never overflows
  assign x_big    = (x_i.man[MAN_W-1-:3] != 3'b000) && (x_i.man[MAN_W-1-:3] != 3'b111);
  assign y_big    = (y_i.man[MAN_W-1-:3] != 3'b000) && (y_i.man[MAN_W-1-:3] != 3'b111);
  assign distance = diff_t'($signed(x_i.exp)) - diff_t'($signed(y_i.exp));

  // An operand at zero leaves the exponent to the other one, so a partial
  // that cancelled exactly does not floor a small partial beside it
  assign x_zero   = x_i.man == '0;
  assign y_zero   = y_i.man == '0;
  always_comb begin
    if (x_zero != y_zero) begin
      x_wins = y_zero;
    end else begin
      x_wins = (distance + diff_t'({1'b0, x_big}) - diff_t'({1'b0, y_big})) >= 0;
    end
  end

  always_comb begin
    if (x_wins) begin
      x_shift = SHIFT_W'(x_big);
      y_shift = clamp_shift(distance + diff_t'({1'b0, x_big}));
      exp_sum = x_i.exp + EXP_W'(x_big);
    end else begin
      x_shift = clamp_shift(diff_t'({1'b0, y_big}) - distance);
      y_shift = SHIFT_W'(y_big);
      exp_sum = y_i.exp + EXP_W'(y_big);
    end
  end

  assign x_aligned = $signed(x_i.man) >>> x_shift;
  assign y_aligned = $signed(y_i.man) >>> y_shift;

  always_comb begin
    sum_o     = '0;
    sum_o.nan = x_i.nan || y_i.nan;
    sum_o.exp = exp_sum;
    sum_o.man = x_aligned + y_aligned;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Combinational, with no handshake or state, so only the datapath is checked.
  // The exponent bound holds for each nonzero operand, and is waived where the
  // raised exponent wraps, which only the random state of an unwritten
  // accumulator can reach.
`ifndef SYNTHESIS
  logic signed [MAN_W:0] exact_sum;
  logic                  exp_wrap;
  logic                  x_positive;
  logic                  y_positive;

  assign exact_sum  = $signed({x_aligned[MAN_W-1], x_aligned}) + $signed({y_aligned[MAN_W-1], y_aligned});
  assign exp_wrap   = (x_big && (x_i.exp == {1'b0, {(EXP_W - 1) {1'b1}}}))
                   || (y_big && (y_i.exp == {1'b0, {(EXP_W - 1) {1'b1}}}));
  assign x_positive = !x_i.man[MAN_W-1];
  assign y_positive = !y_i.man[MAN_W-1];

  always_comb begin
    a_nan_either : assert final (sum_o.nan == (x_i.nan || y_i.nan));
    a_winner_shift : assert final ((x_wins ? x_shift : y_shift) <= SHIFT_W'(1));
    a_no_overflow : assert final (exact_sum[MAN_W] == exact_sum[MAN_W-1]);
    a_sign_positive :
    assert final (!(x_positive && y_positive) || !sum_o.man[MAN_W-1]);
    a_sign_negative :
    assert final (!(!x_positive && !y_positive) || sum_o.man[MAN_W-1]);
    a_exp_bound :
    assert final (exp_wrap || ((x_zero || ($signed(sum_o.exp) >= $signed(x_i.exp)))
                               && (y_zero || ($signed(sum_o.exp) >= $signed(y_i.exp)))));
  end
`endif

endmodule
