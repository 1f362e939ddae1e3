// =============================================================================
// ew_softmax_exp2.sv
// One row of the p = 2^(s - m) pipeline
// =============================================================================

module ew_softmax_exp2
  import ew_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  advance_i,
    input  logic                  valid_i,
    input  logic [EW_SCORE_W-1:0] score_i,
    input  logic [    EW_M_W-1:0] m_i,
    input  logic                  vis_i,
    output logic [  EW_X40_W-1:0] p_o,
    output logic [          31:0] p24_o
);

  localparam int FRAC_W = EW_SCORE_FRAC;
  localparam int INDEX_W = 10;
  localparam int STEP_W = FRAC_W - 2 * INDEX_W;
  localparam int COARSE_W = 41;
  localparam int FINE_W = 30;
  localparam int HALF_W = 16;
  localparam int FINE_HIGH_W = FINE_W - HALF_W;
  localparam int WEIGHT_W = FINE_W + STEP_W;
  localparam int LOW_REST_W = HALF_W + STEP_W + 1;
  localparam int HIGH_REST_W = FINE_HIGH_W + STEP_W + 1;
  localparam int LOW_STEP_W = HALF_W + STEP_W;
  localparam int HIGH_STEP_W = FINE_HIGH_W + STEP_W;
  localparam int FULL_W = 2 * HALF_W;
  localparam int PART_W = HALF_W + FINE_HIGH_W;
  localparam int SCALE_SHIFT = 9;
  localparam int SCALE_W = COARSE_W - SCALE_SHIFT;
  localparam int PRODUCT_SHIFT = 31;
  localparam int SUM_W = COARSE_W + PRODUCT_SHIFT + 1;
  localparam int X40_FRAC_W = EW_X40_SIG - 1;
  localparam int FP32_FRAC_W = 23;
  localparam int P_DROP = COARSE_W - EW_X40_SIG;
  localparam int P24_DROP = COARSE_W - FP32_FRAC_W - 1;
  localparam int EXP_W = 8;
  localparam logic signed [EW_M_W-1:0] FLOOR = -126;
  localparam int BIAS = 127;
  localparam logic [SUM_W-1:0] HALF_P = SUM_W'(1) << (PRODUCT_SHIFT + P_DROP - 1);
  localparam logic [SUM_W-1:0] HALF_P24 = SUM_W'(1) << (PRODUCT_SHIFT + P24_DROP - 1);

  // ===========================================================================
  // Stage A: integer and fraction of s - m
  // ===========================================================================

  logic        [       7:0] a_int_q;
  logic        [FRAC_W-1:0] a_frac_q;
  logic                     a_keep_q;
  logic signed [EW_M_W-1:0] a_int;

  assign a_int = EW_M_W'($signed(score_i[EW_SCORE_W-1:FRAC_W])) - $signed(m_i);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      a_int_q  <= a_int[7:0];
      a_frac_q <= score_i[FRAC_W-1:0];
      a_keep_q <= vis_i && (a_int >= FLOOR);
    end
  end

  // ===========================================================================
  // Stage B: table lookups
  // ===========================================================================

  logic [COARSE_W-1:0] coarse;
  logic [  FINE_W-1:0] fine;
  logic [  FINE_W-1:0] fine_next;
  logic [COARSE_W-1:0] b_coarse_q;
  logic [  FINE_W-1:0] b_fine_q;
  logic [  FINE_W-1:0] b_next_q;
  logic [  STEP_W-1:0] b_step_q;
  logic [    STEP_W:0] b_rest_q;
  logic [   EXP_W-1:0] b_exp_q;
  logic [   EXP_W-1:0] b_exp_up_q;
  logic                b_keep_q;

  ew_exp2_coarse_table u_coarse (
      .index_i(a_frac_q[FRAC_W-1-:INDEX_W]),
      .entry_o(coarse)
  );

  ew_exp2_fine_table u_fine (
      .index_i(a_frac_q[FRAC_W-INDEX_W-1-:INDEX_W]),
      .entry_o(fine),
      .next_o (fine_next)
  );

  // The integer part lies in [-126, 0] for a kept token, so eight bits of the
  // biased exponent suffice
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      b_coarse_q <= coarse;
      b_fine_q   <= fine;
      b_next_q   <= fine_next;
      b_step_q   <= a_frac_q[STEP_W-1:0];
      b_rest_q   <= (STEP_W + 1)'(1 << STEP_W) - (STEP_W + 1)'(a_frac_q[STEP_W-1:0]);
      b_exp_q    <= a_int_q + EXP_W'(BIAS);
      b_exp_up_q <= a_int_q + EXP_W'(BIAS + 1);
      b_keep_q   <= a_keep_q;
    end
  end

  // ===========================================================================
  // Stage C: interpolation partial products
  // ===========================================================================

  // V = floor((D2[k] * (4096 - u) + D2[k+1] * u) / 4096) equals the
  // difference form D2[k] + floor((D2[k+1] - D2[k]) * u / 4096) exactly. It
  // needs no subtraction ahead of the multiplies, which saves a stage.
  logic [ LOW_REST_W-1:0] c_fine_low_q;
  logic [HIGH_REST_W-1:0] c_fine_high_q;
  logic [ LOW_STEP_W-1:0] c_next_low_q;
  logic [HIGH_STEP_W-1:0] c_next_high_q;
  logic [   COARSE_W-1:0] c_coarse_q;
  logic [      EXP_W-1:0] c_exp_q;
  logic [      EXP_W-1:0] c_exp_up_q;
  logic                   c_keep_q;
  logic [     HALF_W-1:0] fine_low;
  logic [FINE_HIGH_W-1:0] fine_high;
  logic [     HALF_W-1:0] next_low;
  logic [FINE_HIGH_W-1:0] next_high;

  assign fine_low  = b_fine_q[HALF_W-1:0];
  assign fine_high = b_fine_q[FINE_W-1:HALF_W];
  assign next_low  = b_next_q[HALF_W-1:0];
  assign next_high = b_next_q[FINE_W-1:HALF_W];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      c_fine_low_q  <= LOW_REST_W'(fine_low) * LOW_REST_W'(b_rest_q);
      c_fine_high_q <= HIGH_REST_W'(fine_high) * HIGH_REST_W'(b_rest_q);
      c_next_low_q  <= LOW_STEP_W'(next_low) * LOW_STEP_W'(b_step_q);
      c_next_high_q <= HIGH_STEP_W'(next_high) * HIGH_STEP_W'(b_step_q);
      c_coarse_q    <= b_coarse_q;
      c_exp_q       <= b_exp_q;
      c_exp_up_q    <= b_exp_up_q;
      c_keep_q      <= b_keep_q;
    end
  end

  // ===========================================================================
  // Stage D: interpolated step V
  // ===========================================================================

  logic [WEIGHT_W-1:0] weight;
  logic [  FINE_W-1:0] d_step_q;
  logic [COARSE_W-1:0] d_coarse_q;
  logic [   EXP_W-1:0] d_exp_q;
  logic [   EXP_W-1:0] d_exp_up_q;
  logic                d_keep_q;

  assign weight = WEIGHT_W'(c_fine_low_q) + WEIGHT_W'(c_next_low_q)
                  + (WEIGHT_W'(c_fine_high_q) << HALF_W) + (WEIGHT_W'(c_next_high_q) << HALF_W);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      d_step_q   <= FINE_W'(weight >> STEP_W);
      d_coarse_q <= c_coarse_q;
      d_exp_q    <= c_exp_q;
      d_exp_up_q <= c_exp_up_q;
      d_keep_q   <= c_keep_q;
    end
  end

  // ===========================================================================
  // Stage E: partial products of (T1 >> 9) x V
  // ===========================================================================

  logic [     FULL_W-1:0] e_low_low_q;
  logic [     PART_W-1:0] e_low_high_q;
  logic [     FULL_W-1:0] e_high_low_q;
  logic [     PART_W-1:0] e_high_high_q;
  logic [   COARSE_W-1:0] e_coarse_q;
  logic [      EXP_W-1:0] e_exp_q;
  logic [      EXP_W-1:0] e_exp_up_q;
  logic                   e_keep_q;
  logic [     HALF_W-1:0] scale_low;
  logic [     HALF_W-1:0] scale_high;
  logic [     HALF_W-1:0] step_low;
  logic [FINE_HIGH_W-1:0] step_high;

  assign scale_low  = d_coarse_q[COARSE_W-SCALE_W+:HALF_W];
  assign scale_high = d_coarse_q[COARSE_W-1-:HALF_W];
  assign step_low   = d_step_q[HALF_W-1:0];
  assign step_high  = d_step_q[FINE_W-1:HALF_W];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      e_low_low_q   <= FULL_W'(scale_low) * FULL_W'(step_low);
      e_low_high_q  <= PART_W'(scale_low) * PART_W'(step_high);
      e_high_low_q  <= FULL_W'(scale_high) * FULL_W'(step_low);
      e_high_high_q <= PART_W'(scale_high) * PART_W'(step_high);
      e_coarse_q    <= d_coarse_q;
      e_exp_q       <= d_exp_q;
      e_exp_up_q    <= d_exp_up_q;
      e_keep_q      <= d_keep_q;
    end
  end

  // ===========================================================================
  // Stage F: y, then p and p24 rounded from it
  // ===========================================================================

  // Each rounding adds its half unit as one more input of the carry-save tree,
  // so a single carry-propagate add gives the rounded value and no increment
  // follows it. A tie shows as all zeros below the kept bits.
  logic [      SUM_W-1:0] product;
  logic [      SUM_W-1:0] rounded_p;
  logic [      SUM_W-1:0] rounded_p24;
  logic                   tie_p;
  logic                   tie_p24;
  logic                   carry_p;
  logic                   carry_p24;
  logic [ X40_FRAC_W-1:0] fraction_p;
  logic [FP32_FRAC_W-1:0] fraction_p24;
  logic [   EW_X40_W-1:0] p;
  logic [           31:0] p24;
  logic [   EW_X40_W-1:0] p_q;
  logic [           31:0] p24_q;

  assign product = SUM_W'(e_low_low_q) + (SUM_W'(e_low_high_q) << HALF_W)
                   + (SUM_W'(e_high_low_q) << HALF_W) + (SUM_W'(e_high_high_q) << (2 * HALF_W));
  assign rounded_p = (SUM_W'(e_coarse_q) << PRODUCT_SHIFT) + product + HALF_P;
  assign rounded_p24 = (SUM_W'(e_coarse_q) << PRODUCT_SHIFT) + product + HALF_P24;

  assign tie_p = (rounded_p[PRODUCT_SHIFT+:P_DROP] == '0);
  assign tie_p24 = (rounded_p24[PRODUCT_SHIFT+:P24_DROP] == '0);
  assign carry_p = rounded_p[SUM_W-1];
  assign carry_p24 = rounded_p24[SUM_W-1];

  // A carry leaves zeros in every fraction bit, so only the exponent changes
  assign fraction_p = rounded_p[PRODUCT_SHIFT+P_DROP+:X40_FRAC_W] & ~X40_FRAC_W'(tie_p);
  assign fraction_p24 = rounded_p24[PRODUCT_SHIFT+P24_DROP+:FP32_FRAC_W] & ~FP32_FRAC_W'(tie_p24);
  assign p = e_keep_q ? {1'b0, carry_p ? e_exp_up_q : e_exp_q, fraction_p} : '0;
  assign p24 = e_keep_q ? {1'b0, carry_p24 ? e_exp_up_q : e_exp_q, fraction_p24} : '0;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      p_q   <= p;
      p24_q <= p24;
    end
  end

  assign p_o   = p_q;
  assign p24_o = p24_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Valid flags exist only for the checks below, so the datapath needs no reset
  localparam int STAGES = 6;

  logic [STAGES-1:0] check_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= '0;
    end else if (advance_i) begin
      check_valid_q <= {check_valid_q[STAGES-2:0], valid_i};
    end
  end

  // y lies in [2^40, 2^41), so the sum before rounding fits its window
  a_y_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_q[STAGES-2] && e_keep_q
    |-> (rounded_p[SUM_W-1:SUM_W-2] != 2'b00) && !(carry_p && rounded_p[SUM_W-2]));
  a_exp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_q[STAGES-1] && (p_q != '0)
    |-> (p_q[EW_X40_W-2-:EXP_W] >= EXP_W'(BIAS + FLOOR))
        && (p_q[EW_X40_W-2-:EXP_W] <= EXP_W'(BIAS + 1)) && !p_q[EW_X40_W-1]);
  a_p24_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_q[STAGES-1] |-> ((p_q == '0) == (p24_q == '0)));
  a_masked_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i && valid_i && !vis_i |=> (a_keep_q == 1'b0));
`endif

endmodule
