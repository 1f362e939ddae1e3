// =============================================================================
// ew_out_mac.sv
// Four wide accumulators of one row and lane
// =============================================================================

module ew_out_mac
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operation in the array's operation register
    input logic [         1:0] read_acc_i,
    input logic                touch_i,
    input logic                fresh_i,
    input logic [         7:0] shift_i,
    input logic [EW_X40_W-1:0] p_i,
    input logic                vis_i,
    input logic [        15:0] v_i,

    // Result of the operation in the last stage
    input logic       write_i,
    input logic [1:0] write_acc_i,

    // Restore of one accumulator from a suspend image
    input logic           restore_i,
    input logic     [1:0] restore_acc_i,
    input ew_wacc_t       restore_data_i,

    // Drain
    input  logic     [1:0] drain_acc_i,
    output ew_wacc_t       acc_o
);

  localparam int ACCS = 4;
  localparam int MAN_W = EW_WACC_MAN_W;
  localparam int EXP_W = EW_WACC_EXP_W;
  localparam int DIFF_W = EXP_W + 2;
  localparam int SHIFT_W = 6;
  localparam int EXT_W = 63;
  localparam int PSIG_W = EW_X40_SIG;
  localparam int VSIG_W = 8;
  localparam int PROD_W = PSIG_W + VSIG_W;
  localparam int B_SHIFT = 5;
  localparam int PROD_BIAS = 297;
  localparam logic [7:0] CLEAR_SHIFT = 8'd255;
  localparam logic [7:0] EXP_ONES = 8'hFF;

  localparam ew_wacc_t FRESH = '{nan: 1'b0, exp: EW_WACC_EXP_MIN, man: '0};

  typedef logic signed [DIFF_W-1:0] diff_t;

  ew_wacc_t acc_q[ACCS];

  // Saturate a shift distance at 63, where both shifts have run out of bits
  function automatic logic [SHIFT_W-1:0] clamp_shift(input diff_t distance);
    return (distance > diff_t'({SHIFT_W{1'b1}})) ? '1 : distance[SHIFT_W-1:0];
  endfunction

  // Shift right by distance, returning the floor and whether rounding to
  // nearest even adds one. The value is widened so that a distance up to 63
  // still finds its guard and sticky bits among the sign bits.
  function automatic logic [MAN_W:0] round_shift(input logic signed [MAN_W-1:0] value,
                                                 input logic [SHIFT_W-1:0] distance);
    logic signed [EXT_W:0] doubled;
    logic        [MAN_W:0] shifted;
    logic                  sticky;
    doubled = {{(EXT_W - MAN_W) {value[MAN_W-1]}}, value, 1'b0};
    shifted = (MAN_W + 1)'(doubled >>> distance);
    sticky  = ((doubled & ~({(EXT_W + 1) {1'b1}} << distance)) != '0);
    return {shifted[MAN_W:1], shifted[0] && (sticky || shifted[1])};
  endfunction

  // ===========================================================================
  // Stage 1: read, rescale, exact 32 x 8 product, exponent difference
  // ===========================================================================

  ew_wacc_t              current;
  ew_wacc_t              rescaled;
  ew_wacc_t              base;
  diff_t                 lowered;
  logic     [       7:0] p_exp;
  logic     [       7:0] v_exp;
  logic                  p_zero;
  logic                  v_zero;
  logic                  p_nonfinite;
  logic                  v_nonfinite;
  logic                  new_nan;
  logic                  skip;
  logic     [PROD_W-1:0] product;
  diff_t                 prod_exp;

  assign current = acc_q[read_acc_i];
  assign lowered = diff_t'($signed(current.exp)) - diff_t'({1'b0, shift_i});

  always_comb begin
    rescaled = current;
    if (!current.nan) begin
      if ((shift_i == CLEAR_SHIFT) || (lowered < diff_t'(EW_WACC_EXP_MIN))) begin
        rescaled.man = '0;
        rescaled.exp = EW_WACC_EXP_MIN;
      end else begin
        rescaled.exp = lowered[EXP_W-1:0];
      end
    end
    base = fresh_i ? FRESH : (touch_i ? rescaled : current);
  end

  assign p_exp       = p_i[EW_X40_W-2-:8];
  assign v_exp       = v_i[14:7];
  assign p_zero      = (p_exp == 8'd0);
  assign v_zero      = (v_exp == 8'd0);
  assign p_nonfinite = (p_exp == EXP_ONES);
  assign v_nonfinite = (v_exp == EXP_ONES);
  assign new_nan     = vis_i && (p_nonfinite || v_nonfinite);
  assign skip        = !vis_i || new_nan || base.nan || p_zero || v_zero;
  assign product     = PROD_W'({1'b1, p_i[PSIG_W-2:0]}) * PROD_W'({1'b1, v_i[VSIG_W-2:0]});
  assign prod_exp    = diff_t'({1'b0, p_exp}) + diff_t'({1'b0, v_exp}) - diff_t'(PROD_BIAS);

  logic signed [ MAN_W-1:0] s1_man_q;
  logic signed [ EXP_W-1:0] s1_exp_q;
  logic        [PROD_W-1:0] s1_prod_q;
  logic                     s1_sign_q;
  diff_t                    s1_prod_exp_q;
  diff_t                    s1_diff_q;
  logic                     s1_big_q;
  logic                     s1_zero_q;
  logic                     s1_skip_q;
  logic                     s1_nan_q;

  always_ff @(posedge clk_i) begin
    s1_man_q      <= base.man;
    s1_exp_q      <= base.exp;
    s1_prod_q     <= product;
    s1_sign_q     <= p_i[EW_X40_W-1] ^ v_i[15];
    s1_prod_exp_q <= prod_exp;
    s1_diff_q     <= diff_t'($signed(base.exp)) - prod_exp;
    s1_big_q      <= (base.man[MAN_W-1-:3] != 3'b000) && (base.man[MAN_W-1-:3] != 3'b111);
    s1_zero_q     <= (base.man == '0);
    s1_skip_q     <= skip;
    s1_nan_q      <= base.nan || new_nan;
  end

  // ===========================================================================
  // Stage 2: common exponent and shifts rounded to nearest even
  // ===========================================================================

  typedef struct packed {
    diff_t            exp;
    logic [MAN_W-1:0] acc;
    logic [MAN_W-1:0] prod;
    logic [1:0]       carry;
  } aligned_t;

  // The accumulator keeps its exponent (plus one when big) unless the product
  // is coarser. An accumulator at zero always takes the product's exponent.
  // Rounding is symmetric, so a negative product term is -(q + up), sent to
  // the adder as ~q with a carry of 1 - up. The carries of both terms meet in
  // one small third operand.
  function automatic aligned_t align(input logic signed [MAN_W-1:0] man,
                                     input logic [EXP_W-1:0] exp, input logic [PROD_W-1:0] prod,
                                     input logic sign, input diff_t product_exp, input diff_t diff,
                                     input logic big, input logic zero);
    aligned_t               result;
    logic                   keep_exp;
    logic     [SHIFT_W-1:0] acc_shift;
    logic     [SHIFT_W-1:0] prod_shift;
    logic     [  MAN_W-1:0] acc_rounded;
    logic                   acc_up;
    logic     [  MAN_W-1:0] prod_rounded;
    logic                   prod_up;
    keep_exp = !zero && ((diff >= 0) || (big && (diff == -diff_t'(1))));
    if (keep_exp) begin
      acc_shift  = SHIFT_W'(big);
      prod_shift = clamp_shift(diff + diff_t'({1'b0, big}));
      result.exp = diff_t'($signed(exp)) + diff_t'({1'b0, big});
    end else begin
      acc_shift  = clamp_shift(-diff);
      prod_shift = '0;
      result.exp = product_exp;
    end
    {acc_rounded, acc_up} = round_shift(man, acc_shift);
    {prod_rounded, prod_up} = round_shift(MAN_W'({prod, {B_SHIFT{1'b0}}}), prod_shift);
    result.acc = acc_rounded;
    result.prod = sign ? ~prod_rounded : prod_rounded;
    result.carry = 2'(acc_up) + 2'(sign ? !prod_up : prod_up);
    return result;
  endfunction

  logic  [EXP_W-1:0] s2_exp_q;
  logic  [MAN_W-1:0] s2_acc_q;
  logic  [MAN_W-1:0] s2_prod_q;
  logic  [      1:0] s2_carry_q;
  logic              s2_nan_q;
  // Full exponent kept for the range assertion only
  /* verilator lint_off UNUSEDSIGNAL */
  diff_t             s2_exp_wide_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // The alignment is formed inside the branch that loads it, so that
  // simulation skips it on the cycles that add nothing
  always_ff @(posedge clk_i) begin
    if (s1_skip_q) begin
      s2_exp_q      <= s1_exp_q;
      s2_exp_wide_q <= diff_t'(s1_exp_q);
      s2_acc_q      <= s1_man_q;
      s2_prod_q     <= '0;
      s2_carry_q    <= '0;
    end else begin
      automatic
      aligned_t
      aligned = align(
          s1_man_q, s1_exp_q, s1_prod_q, s1_sign_q, s1_prod_exp_q, s1_diff_q, s1_big_q, s1_zero_q
      );
      s2_exp_q      <= aligned.exp[EXP_W-1:0];
      s2_exp_wide_q <= aligned.exp;
      s2_acc_q      <= aligned.acc;
      s2_prod_q     <= aligned.prod;
      s2_carry_q    <= aligned.carry;
    end
    s2_nan_q <= s1_nan_q;
  end

  // ===========================================================================
  // Stage 3: add and write back
  // ===========================================================================

  logic [MAN_W:0] sum;

  assign sum = {s2_acc_q[MAN_W-1], s2_acc_q} + {s2_prod_q[MAN_W-1], s2_prod_q}
               + (MAN_W + 1)'(s2_carry_q);

  // A write overrides a restore of the same accumulator
  always_ff @(posedge clk_i) begin
    if (restore_i) begin
      acc_q[restore_acc_i] <= restore_data_i;
    end
    if (write_i) begin
      acc_q[write_acc_i] <= '{nan: s2_nan_q, exp: s2_exp_q, man: sum[MAN_W-1:0]};
    end
  end

  assign acc_o = acc_q[drain_acc_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_sum_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> (sum[MAN_W] == sum[MAN_W-1]));
  a_exp_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> (s2_exp_wide_q == diff_t'($signed(
      s2_exp_q
  ))));
`endif

endmodule
