// =============================================================================
// ew_fp8_vscale.sv
// FP8 V scale on one row's probability
// =============================================================================

module ew_fp8_vscale
  import ew_pkg::*;
(
    input logic clk_i,
    input logic advance_i,

    input  logic [EW_X40_W-1:0] p_i,
    input  logic                vis_i,
    input  logic [        31:0] vscale_i,
    output logic [EW_X40_W-1:0] pv_o
);

  localparam logic [EW_X40_W-1:0] X40_NAN = 40'h7F_C000_0000;
  localparam logic [7:0] EXP_ONES = 8'hFF;

  typedef enum logic [1:0] {
    OUT_NUMBER = 2'd0,
    OUT_ZERO   = 2'd1,
    OUT_INF    = 2'd2,
    OUT_NAN    = 2'd3
  } out_kind_e;

  // ===========================================================================
  // e1: classes and partial products
  // ===========================================================================

  logic      [ 7:0] p_exp;
  logic      [ 7:0] v_exp;
  logic      [31:0] p_sig;
  logic      [23:0] v_sig;
  logic             sign;
  out_kind_e        kind;

  assign p_exp = p_i[38:31];
  assign v_exp = vscale_i[30:23];
  assign p_sig = {1'b1, p_i[30:0]};
  assign v_sig = {1'b1, vscale_i[22:0]};
  assign sign  = p_i[39] ^ vscale_i[31];

  // A scale of NaN, or infinity times zero, is NaN. Masked tokens stay zero.
  always_comb begin
    if (!vis_i) begin
      kind = OUT_ZERO;
    end else if ((v_exp == EXP_ONES) && (vscale_i[22:0] != '0)) begin
      kind = OUT_NAN;
    end else if (v_exp == EXP_ONES) begin
      kind = (p_exp == 8'd0) ? OUT_NAN : OUT_INF;
    end else if ((p_exp == 8'd0) || (v_exp == 8'd0)) begin
      kind = OUT_ZERO;
    end else begin
      kind = OUT_NUMBER;
    end
  end

  logic      [27:0] e1_hh_q;
  logic      [27:0] e1_hl_q;
  logic      [27:0] e1_lh_q;
  logic      [27:0] e1_ll_q;
  logic      [ 9:0] e1_exp_q;
  logic             e1_sign_q;
  out_kind_e        e1_kind_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      e1_hh_q   <= p_sig[31:16] * v_sig[23:12];
      e1_hl_q   <= p_sig[31:16] * v_sig[11:0];
      e1_lh_q   <= p_sig[15:0] * v_sig[23:12];
      e1_ll_q   <= p_sig[15:0] * v_sig[11:0];
      e1_exp_q  <= 10'(p_exp) + 10'(v_exp);
      e1_sign_q <= sign && vis_i;
      e1_kind_q <= kind;
    end
  end

  // ===========================================================================
  // e2: exact product
  // ===========================================================================

  logic      [55:0] e2_prod_q;
  logic      [ 9:0] e2_exp_q;
  logic             e2_sign_q;
  out_kind_e        e2_kind_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      e2_prod_q <= (56'(e1_hh_q) << 28) + (56'(e1_hl_q) << 16) + (56'(e1_lh_q) << 12) + 56'(e1_ll_q);
      e2_exp_q <= e1_exp_q;
      e2_sign_q <= e1_sign_q;
      e2_kind_q <= e1_kind_q;
    end
  end

  // ===========================================================================
  // e3: rounding to a 32-bit significand
  // ===========================================================================

  logic                       top;
  logic        [        31:0] sig;
  logic                       round_bit;
  logic                       sticky;
  logic        [        32:0] rounded;
  logic signed [        10:0] exponent;
  logic        [EW_X40_W-1:0] pv;

  assign top       = e2_prod_q[55];
  assign sig       = top ? e2_prod_q[55:24] : e2_prod_q[54:23];
  assign round_bit = top ? e2_prod_q[23] : e2_prod_q[22];
  assign sticky    = top ? (e2_prod_q[22:0] != '0) : (e2_prod_q[21:0] != '0);
  assign rounded   = 33'(sig) + 33'(round_bit && (sticky || sig[0]));
  assign exponent  = signed'(11'(e2_exp_q)) - 11'sd127 + 11'(top) + 11'(rounded[32]);

  always_comb begin
    case (e2_kind_q)
      OUT_NAN:  pv = X40_NAN;
      OUT_INF:  pv = {e2_sign_q, EXP_ONES, 31'd0};
      OUT_ZERO: pv = {e2_sign_q, 39'd0};
      default: begin
        if (exponent < 11'sd1) begin
          pv = {e2_sign_q, 39'd0};
        end else if (exponent > 11'sd254) begin
          pv = {e2_sign_q, EXP_ONES, 31'd0};
        end else begin
          pv = {e2_sign_q, exponent[7:0], rounded[32] ? 31'd0 : rounded[30:0]};
        end
      end
    endcase
  end

  logic [EW_X40_W-1:0] e3_pv_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      e3_pv_q <= pv;
    end
  end

  assign pv_o = e3_pv_q;

  // The hidden bit of the rounded significand is implied
  logic unused_hidden;
  assign unused_hidden = rounded[31];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The stages hold no reset, so the checks on stages e2 and e3 hold for any
  // register contents and the class checks look at stage e1 one advance on
`ifndef SYNTHESIS
  logic scale_nan;
  logic scale_inf;

  assign scale_nan = (v_exp == EXP_ONES) && (vscale_i[22:0] != '0);
  assign scale_inf = (v_exp == EXP_ONES) && (vscale_i[22:0] == '0);

  // Masked tokens leave as +0, NaN scales and infinity times zero as NaN
  a_masked_zero :
  assert property (@(posedge clk_i) (advance_i && !vis_i) |=> (e1_kind_q == OUT_ZERO) && !e1_sign_q);
  a_nan_scale :
  assert property (@(posedge clk_i) (advance_i && vis_i && scale_nan) |=> (e1_kind_q == OUT_NAN));
  a_inf_zero :
  assert property (@(posedge clk_i)
    (advance_i && vis_i && scale_inf && (p_exp == 8'd0)) |=> (e1_kind_q == OUT_NAN));
  a_sign_rule :
  assert property (@(posedge clk_i)
    (advance_i && vis_i) |=> (e1_sign_q == $past(p_i[EW_X40_W-1] ^ vscale_i[31])));

  // The top partial product of two normal significands keeps its top bits
  a_product_range :
  assert property (@(posedge clk_i)
    (advance_i && vis_i && (p_exp != 8'd0) && (v_exp != 8'd0) && (v_exp != EXP_ONES)) |=>
    (e1_hh_q >= 28'(1 << 26)));

  // Result classes
  a_nan_out : assert property (@(posedge clk_i) (e2_kind_q == OUT_NAN) |-> (pv == X40_NAN));
  a_zero_out : assert property (@(posedge clk_i) (e2_kind_q == OUT_ZERO) |-> (pv[38:0] == '0));
  a_number_no_nan :
  assert property (@(posedge clk_i)
    (e2_kind_q == OUT_NUMBER) |-> ((pv[38:31] != EXP_ONES) || (pv[30:0] == '0)));
  a_round_carry : assert property (@(posedge clk_i) !rounded[32] || (rounded[31:0] == '0));
`endif

endmodule
