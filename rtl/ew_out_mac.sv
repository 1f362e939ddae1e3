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
    input logic     [            1:0] read_acc_i,
    input logic                       touch_i,
    input logic                       fresh_i,
    input logic     [EW_WACC_EXP_W:0] shift_i,
    input logic     [   EW_X40_W-1:0] p_i,
    input logic                       vis_i,
    input logic     [           15:0] v_i,
    input logic                       merge_i,
    input logic                       add_i,
    input ew_wacc_t                   bank_i,

    // Result of the operation in the last stage
    input  logic           write_i,
    input  logic     [1:0] write_acc_i,
    output ew_wacc_t       sum_o,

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
  logic     [ MAN_W-1:0] term;
  diff_t                 term_exp;

  // A shift of 4096 clears every finite accumulator, because no exponent
  // reaches 2048. It stands for g = 255 and for the merge's clear.
  assign current = acc_q[read_acc_i];
  assign lowered = diff_t'($signed(current.exp)) - diff_t'({1'b0, shift_i});

  always_comb begin
    rescaled = current;
    if (!current.nan) begin
      if (lowered < diff_t'(EW_WACC_EXP_MIN)) begin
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
  assign product     = PROD_W'({1'b1, p_i[PSIG_W-2:0]}) * PROD_W'({1'b1, v_i[VSIG_W-2:0]});
  assign prod_exp    = diff_t'({1'b0, p_exp}) + diff_t'({1'b0, v_exp}) - diff_t'(PROD_BIAS);

  // A merge adds every operand, NaN included, as the wide add does
  always_comb begin
    if (merge_i) begin
      new_nan  = add_i && bank_i.nan;
      skip     = !add_i;
      term     = bank_i.man;
      term_exp = diff_t'($signed(bank_i.exp));
    end else begin
      new_nan  = vis_i && (p_nonfinite || v_nonfinite);
      skip     = !vis_i || new_nan || base.nan || p_zero || v_zero;
      term     = MAN_W'({product, {B_SHIFT{1'b0}}});
      term_exp = prod_exp;
    end
  end

  logic signed [MAN_W-1:0] s1_man_q;
  logic signed [EXP_W-1:0] s1_exp_q;
  logic        [MAN_W-1:0] s1_term_q;
  logic                    s1_sign_q;
  logic                    s1_floor_q;
  diff_t                   s1_term_exp_q;
  diff_t                   s1_diff_q;
  logic                    s1_big_q;
  logic                    s1_zero_q;
  logic                    s1_term_big_q;
  logic                    s1_term_zero_q;
  logic                    s1_skip_q;
  logic                    s1_nan_q;

  always_ff @(posedge clk_i) begin
    s1_man_q       <= base.man;
    s1_exp_q       <= base.exp;
    s1_term_q      <= term;
    s1_sign_q      <= !merge_i && (p_i[EW_X40_W-1] ^ v_i[15]);
    s1_floor_q     <= merge_i;
    s1_term_exp_q  <= term_exp;
    s1_diff_q      <= diff_t'($signed(base.exp)) - term_exp;
    s1_big_q       <= (base.man[MAN_W-1-:3] != 3'b000) && (base.man[MAN_W-1-:3] != 3'b111);
    s1_zero_q      <= (base.man == '0);
    s1_term_big_q  <= (term[MAN_W-1-:3] != 3'b000) && (term[MAN_W-1-:3] != 3'b111);
    s1_term_zero_q <= (term == '0);
    s1_skip_q      <= skip;
    s1_nan_q       <= base.nan || new_nan;
  end

  // ===========================================================================
  // Stage 2: common exponent and shifts of both terms
  // ===========================================================================

  typedef struct packed {
    diff_t            exp;
    logic [MAN_W-1:0] acc;
    logic [MAN_W-1:0] term;
    logic [1:0]       carry;
  } aligned_t;

  // The result takes the larger raised exponent of the nonzero terms, and the
  // accumulator's on a tie. A product is never big or zero here, so a value
  // operation keeps its own rule. Rounding is symmetric, so a negative
  // product term is -(q + up), sent to the adder as ~q with a carry of
  // 1 - up. A merge floors both shifts and adds no carry, which is the wide
  // add bit for bit.
  function automatic aligned_t align(input logic signed [MAN_W-1:0] man,
                                     input logic [EXP_W-1:0] exp, input logic [MAN_W-1:0] operand,
                                     input logic sign, input logic floor_mode,
                                     input diff_t operand_exp, input diff_t diff, input logic big,
                                     input logic zero, input logic term_big, input logic term_zero);
    aligned_t               result;
    logic                   keep_exp;
    logic     [SHIFT_W-1:0] acc_shift;
    logic     [SHIFT_W-1:0] term_shift;
    logic     [  MAN_W-1:0] acc_rounded;
    logic                   acc_up;
    logic     [  MAN_W-1:0] term_rounded;
    logic                   term_up;
    if (zero != term_zero) begin
      keep_exp = term_zero;
    end else begin
      keep_exp = (diff + diff_t'({1'b0, big}) - diff_t'({1'b0, term_big})) >= 0;
    end
    if (keep_exp) begin
      acc_shift  = SHIFT_W'(big);
      term_shift = clamp_shift(diff + diff_t'({1'b0, big}));
      result.exp = diff_t'($signed(exp)) + diff_t'({1'b0, big});
    end else begin
      acc_shift  = clamp_shift(diff_t'({1'b0, term_big}) - diff);
      term_shift = SHIFT_W'(term_big);
      result.exp = operand_exp + diff_t'({1'b0, term_big});
    end
    {acc_rounded, acc_up}   = round_shift(man, acc_shift);
    {term_rounded, term_up} = round_shift(operand, term_shift);
    if (floor_mode) begin
      acc_up  = 1'b0;
      term_up = 1'b0;
    end
    result.acc   = acc_rounded;
    result.term  = sign ? ~term_rounded : term_rounded;
    result.carry = 2'(acc_up) + 2'(sign ? !term_up : term_up);
    return result;
  endfunction

  logic  [EXP_W-1:0] s2_exp_q;
  logic  [MAN_W-1:0] s2_acc_q;
  logic  [MAN_W-1:0] s2_term_q;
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
      s2_term_q     <= '0;
      s2_carry_q    <= '0;
    end else begin
      automatic
      aligned_t
      aligned = align(
          s1_man_q,
          s1_exp_q,
          s1_term_q,
          s1_sign_q,
          s1_floor_q,
          s1_term_exp_q,
          s1_diff_q,
          s1_big_q,
          s1_zero_q,
          s1_term_big_q,
          s1_term_zero_q
      );
      s2_exp_q      <= aligned.exp[EXP_W-1:0];
      s2_exp_wide_q <= aligned.exp;
      s2_acc_q      <= aligned.acc;
      s2_term_q     <= aligned.term;
      s2_carry_q    <= aligned.carry;
    end
    s2_nan_q <= s1_nan_q;
  end

  // ===========================================================================
  // Stage 3: add and write back
  // ===========================================================================

  logic [MAN_W:0] sum;

  assign sum = {s2_acc_q[MAN_W-1], s2_acc_q} + {s2_term_q[MAN_W-1], s2_term_q}
               + (MAN_W + 1)'(s2_carry_q);
  assign sum_o = '{nan: s2_nan_q, exp: s2_exp_q, man: sum[MAN_W-1:0]};

  // A write overrides a restore of the same accumulator
  always_ff @(posedge clk_i) begin
    if (restore_i) begin
      acc_q[restore_acc_i] <= restore_data_i;
    end
    if (write_i) begin
      acc_q[write_acc_i] <= sum_o;
    end
  end

  assign acc_o = acc_q[drain_acc_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A merge raises an exponent of 2047 past the field only from the random
  // state of an unwritten entry, which is waived as in the wide add
`ifndef SYNTHESIS
  logic s1_wrap_q;
  logic s2_wrap_q;
  logic s2_add_q;

  always_ff @(posedge clk_i) begin
    s1_wrap_q <= merge_i && (((base.man[MAN_W-1-:3] != 3'b000) && (base.man[MAN_W-1-:3] != 3'b111)
                              && (base.exp == {1'b0, {(EXP_W - 1) {1'b1}}}))
                             || ((term[MAN_W-1-:3] != 3'b000) && (term[MAN_W-1-:3] != 3'b111)
                                 && (bank_i.exp == {1'b0, {(EXP_W - 1) {1'b1}}})));
    s2_wrap_q <= s1_wrap_q && !s1_skip_q;
    s2_add_q <= s1_floor_q && !s1_skip_q;
  end

  a_sum_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((write_i || s2_add_q) && !s2_wrap_q) |-> (sum[MAN_W] == sum[MAN_W-1]));
  a_exp_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((write_i || s2_add_q) && !s2_wrap_q) |-> (s2_exp_wide_q == diff_t'($signed(
      s2_exp_q
  ))));
`endif

endmodule
