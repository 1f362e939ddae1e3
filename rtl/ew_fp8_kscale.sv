// =============================================================================
// ew_fp8_kscale.sv
// FP8 K scale on one row's score
// =============================================================================

module ew_fp8_kscale
  import ew_pkg::*;
(
    input logic clk_i,

    // Stage valids of the caller's pipeline, k1 to k3
    input logic [2:0] valid_i,

    // Score and the decoded scale (zero_i for zero and nonfinite scales)
    input  logic        [EW_SCORE_W-1:0] score_i,
    input  logic signed [          24:0] mult_i,
    input  logic signed [           8:0] exp_i,
    input  logic                         zero_i,
    output logic        [EW_SCORE_W-1:0] score_o
);

  localparam int W = EW_SCORE_W;
  localparam int M_W = 25;  // signed scale significand
  localparam int P_W = W + M_W;
  localparam int EXP_W = 9;
  localparam int LEFT_MAX = 40;
  localparam int RIGHT_MAX = P_W + 1;
  localparam logic [W-1:0] SCORE_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam logic [W-1:0] SCORE_MIN = {1'b1, {(W - 1) {1'b0}}};

  logic                    zero;
  logic signed [  M_W-1:0] multiplier;
  logic signed [EXP_W-1:0] exponent;

  assign zero       = zero_i;
  assign multiplier = mult_i;
  assign exponent   = exp_i;

  // ===========================================================================
  // k1: partial products
  // ===========================================================================

  logic signed [16:0] score_part[3];
  logic signed [12:0] mult_lo;
  logic signed [12:0] mult_hi;

  assign score_part[0] = signed'({1'b0, score_i[15:0]});
  assign score_part[1] = signed'({1'b0, score_i[31:16]});
  assign score_part[2] = signed'({score_i[W-1], score_i[47:32]});
  assign mult_lo       = signed'({1'b0, multiplier[11:0]});
  assign mult_hi       = multiplier[24:12];

  logic signed [     29:0] k1_lo_q   [3];
  logic signed [     29:0] k1_hi_q   [3];
  logic                    k1_zero_q;
  logic signed [EXP_W-1:0] k1_exp_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[0]) begin
      for (int i = 0; i < 3; i++) begin
        k1_lo_q[i] <= score_part[i] * mult_lo;
        k1_hi_q[i] <= score_part[i] * mult_hi;
      end
      k1_zero_q <= zero;
      k1_exp_q  <= exponent;
    end
  end

  // ===========================================================================
  // k2: one sum per score part
  // ===========================================================================

  logic signed [     42:0] k2_part_q [3];
  logic                    k2_zero_q;
  logic signed [EXP_W-1:0] k2_exp_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[1]) begin
      for (int i = 0; i < 3; i++) begin
        k2_part_q[i] <= (43'(k1_hi_q[i]) <<< 12) + 43'(k1_lo_q[i]);
      end
      k2_zero_q <= k1_zero_q;
      k2_exp_q  <= k1_exp_q;
    end
  end

  // ===========================================================================
  // k3: exact product
  // ===========================================================================

  logic signed [  P_W-1:0] k3_prod_q;
  logic                    k3_zero_q;
  logic signed [EXP_W-1:0] k3_exp_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[2]) begin
      k3_prod_q <= (P_W'(k2_part_q[2]) <<< 32) + (P_W'(k2_part_q[1]) <<< 16) + P_W'(k2_part_q[0]);
      k3_zero_q <= k2_zero_q;
      k3_exp_q  <= k2_exp_q;
    end
  end

  // ===========================================================================
  // Scaling to the 2^-32 grid with saturation
  // ===========================================================================

  // The product is shifted by the scale exponent. A right shift is arithmetic,
  // so the result is truncated toward minus infinity.
  logic                  left;
  logic        [    6:0] amount;
  logic        [    6:0] spill;
  logic signed [P_W-1:0] above;
  logic signed [P_W-1:0] shifted;
  logic                  overflow;

  always_comb begin
    left   = (k3_exp_q >= 0);
    amount = '0;
    spill  = '0;
    if (left) begin
      amount = 7'(k3_exp_q);
      spill  = 7'(W - 1) - amount;
    end else begin
      amount = (-k3_exp_q > EXP_W'(RIGHT_MAX)) ? 7'(RIGHT_MAX) : 7'(-k3_exp_q);
      spill  = amount + 7'(W - 1);
    end
  end

  assign above = k3_prod_q >>> spill;
  assign shifted = left ? (k3_prod_q <<< amount) : (k3_prod_q >>> amount);
  assign overflow = (left && (k3_exp_q > EXP_W'(LEFT_MAX)) && (k3_prod_q != '0))
                    || !((above == '0) || (above == '1));

  always_comb begin
    if (k3_zero_q) begin
      score_o = '0;
    end else if (overflow) begin
      score_o = k3_prod_q[P_W-1] ? SCORE_MIN : SCORE_MAX;
    end else begin
      score_o = shifted[W-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Bits above the score are covered by the overflow test
  logic unused_shifted;
  assign unused_shifted = ^shifted[P_W-1:W];
`endif

endmodule
