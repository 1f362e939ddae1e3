// =============================================================================
// ew_merge_prep.sv
// Per-row reciprocal and log-sum-exp of the running sum
// =============================================================================

module ew_merge_prep
  import ew_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic [EW_ROWS-1:0][      31:0] l_i,
    input  logic [EW_ROWS-1:0][EW_M_W-1:0] m_i,
    output logic                           rc_valid_o,
    output logic [        2:0]             rc_row_o,
    output logic [       24:0]             rc_o,
    output logic                           lse_valid_o,
    output logic [        2:0]             lse_row_o,
    output logic [       31:0]             lse_o
);

  localparam int ROWS = EW_ROWS;
  localparam int STAGES = 9;
  localparam int RC_AT = 3;
  localparam int LSE_AT = STAGES - 1;
  localparam int U_W = 13;
  localparam int U_HI_W = 7;
  localparam int U_LO_W = U_W - U_HI_W;
  localparam int R_W = 25;
  localparam int R_DIFF_W = 14;
  localparam int G_W = 31;
  localparam int G_DIFF_W = 21;
  localparam int N_W = 19;
  localparam int V_W = N_W + 30;
  localparam int LZ_W = 6;
  localparam logic [23:0] LN2_SIG = 24'hB1_7218;

  // ===========================================================================
  // Row sequencing
  // ===========================================================================

  logic                   busy_q;
  logic [       2:0]      row_q;
  logic [STAGES-1:0]      valid_q;
  logic [STAGES-1:0][2:0] stage_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      row_q   <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], busy_q};
      if (start_i) begin
        busy_q <= 1'b1;
        row_q  <= '0;
      end else if (busy_q) begin
        row_q <= row_q + 1'b1;
        if (row_q == 3'(ROWS - 1)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_row_q <= {stage_row_q[STAGES-2:0], row_q};
  end

  // ===========================================================================
  // Stage 0: table lookups
  // ===========================================================================

  logic [   30:0] l_row;
  logic [R_W-1:0] r_entry;
  logic [R_W-1:0] r_next;
  logic [G_W-1:0] g_entry;
  logic [G_W-1:0] g_next;

  assign l_row = l_i[row_q][30:0];

  ew_recip_table u_recip (
      .index_i(l_row[22:13]),
      .entry_o(r_entry),
      .next_o (r_next)
  );

  ew_log2_table u_log2 (
      .index_i(l_row[22:13]),
      .entry_o(g_entry),
      .next_o (g_next)
  );

  logic        [R_W-1:0] s0_r_q;
  logic        [R_W-1:0] s0_r_next_q;
  logic        [G_W-1:0] s0_g_q;
  logic        [G_W-1:0] s0_g_next_q;
  logic        [U_W-1:0] s0_u_q;
  logic signed [N_W-1:0] s0_n_q;

  always_ff @(posedge clk_i) begin
    s0_r_q      <= r_entry;
    s0_r_next_q <= r_next;
    s0_g_q      <= g_entry;
    s0_g_next_q <= g_next;
    s0_u_q      <= l_row[U_W-1:0];
    s0_n_q      <= N_W'($signed(m_i[row_q])) + N_W'($signed({1'b0, l_row[30:23]})) - N_W'(127);
  end

  // ===========================================================================
  // Stage 1: steps between neighbouring entries
  // ===========================================================================

  logic        [     R_W-1:0] s1_r_q;
  logic        [R_DIFF_W-1:0] s1_r_diff_q;
  logic        [     G_W-1:0] s1_g_q;
  logic        [G_DIFF_W-1:0] s1_g_diff_q;
  logic        [     U_W-1:0] s1_u_q;
  logic signed [     N_W-1:0] s1_n_q;
  logic        [R_DIFF_W-1:0] r_diff;
  logic        [G_DIFF_W-1:0] g_diff;

  // Neighbouring entries differ by less than 2^14 and 2^21
  assign r_diff = R_DIFF_W'(s0_r_q - s0_r_next_q);
  assign g_diff = G_DIFF_W'(s0_g_next_q - s0_g_q);

  always_ff @(posedge clk_i) begin
    s1_r_q      <= s0_r_q;
    s1_r_diff_q <= r_diff;
    s1_g_q      <= s0_g_q;
    s1_g_diff_q <= g_diff;
    s1_u_q      <= s0_u_q;
    s1_n_q      <= s0_n_q;
  end

  // ===========================================================================
  // Stage 2: interpolation products
  // ===========================================================================

  localparam int RP_W = R_DIFF_W + U_W;
  localparam int GP_W = G_DIFF_W + U_HI_W;

  logic        [ R_W-1:0] s2_r_q;
  logic        [RP_W-1:0] s2_r_prod_q;
  logic        [ G_W-1:0] s2_g_q;
  logic        [GP_W-1:0] s2_g_high_q;
  logic        [GP_W-1:0] s2_g_low_q;
  logic signed [ N_W-1:0] s2_n_q;

  always_ff @(posedge clk_i) begin
    s2_r_q      <= s1_r_q;
    s2_r_prod_q <= RP_W'(s1_r_diff_q) * RP_W'(s1_u_q);
    s2_g_q      <= s1_g_q;
    s2_g_high_q <= GP_W'(s1_g_diff_q) * GP_W'(s1_u_q[U_W-1:U_LO_W]);
    s2_g_low_q  <= GP_W'(s1_g_diff_q) * GP_W'(s1_u_q[U_LO_W-1:0]);
    s2_n_q      <= s1_n_q;
  end

  // ===========================================================================
  // Stage 3: reciprocal, and m + e + lg as fixed point
  // ===========================================================================

  logic        [      R_W-1:0] rc;
  logic        [GP_W+U_LO_W:0] g_prod;
  logic        [         29:0] lg;
  logic        [      R_W-1:0] s3_rc_q;
  logic signed [      V_W-1:0] s3_v_q;

  assign rc     = s2_r_q - R_W'(s2_r_prod_q >> U_W);
  assign g_prod = {1'b0, s2_g_high_q, {U_LO_W{1'b0}}} + (GP_W + U_LO_W + 1)'(s2_g_low_q);
  assign lg     = 30'(s2_g_q + G_W'(g_prod >> U_W));

  // lg stays below 2^30, so the sum is a concatenation
  always_ff @(posedge clk_i) begin
    s3_rc_q <= rc;
    s3_v_q  <= {s2_n_q, lg};
  end

  // ===========================================================================
  // Stages 4 to 6: fixed point to FP32
  // ===========================================================================

  logic           s4_sign_q;
  logic [V_W-1:0] s4_mag_q;

  always_ff @(posedge clk_i) begin
    s4_sign_q <= s3_v_q[V_W-1];
    s4_mag_q  <= s3_v_q[V_W-1] ? V_W'(-s3_v_q) : V_W'(s3_v_q);
  end

  logic [LZ_W-1:0] lead_zeros;
  logic            s5_sign_q;
  logic            s5_zero_q;
  logic [ V_W-1:0] s5_norm_q;
  logic [LZ_W-1:0] s5_lz_q;

  always_comb begin
    lead_zeros = LZ_W'(V_W - 1);
    for (int bit_index = 0; bit_index < V_W; bit_index++) begin
      if (s4_mag_q[bit_index]) begin
        lead_zeros = LZ_W'(V_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s5_sign_q <= s4_sign_q;
    s5_zero_q <= (s4_mag_q == '0);
    s5_norm_q <= s4_mag_q << lead_zeros;
    s5_lz_q   <= lead_zeros;
  end

  // Leading one at bit 48 weighs 2^(18 - lz)
  logic        tl_round;
  logic [24:0] tl_sig;
  logic [ 7:0] tl_exp;
  logic [31:0] s6_tl_q;

  assign tl_round = s5_norm_q[V_W-25] && ((s5_norm_q[V_W-26:0] != '0) || s5_norm_q[V_W-24]);
  assign tl_sig   = {1'b0, s5_norm_q[V_W-1:V_W-24]} + 25'(tl_round);
  assign tl_exp   = 8'(127 + V_W - 1 - 30) - 8'(s5_lz_q) + 8'(tl_sig[24]);

  always_ff @(posedge clk_i) begin
    s6_tl_q <= s5_zero_q ? 32'd0 : {s5_sign_q, tl_exp, tl_sig[24] ? tl_sig[23:1] : tl_sig[22:0]};
  end

  // ===========================================================================
  // Stages 7 and 8: times ln 2, 24 x 24 over two stages
  // ===========================================================================

  logic [35:0] s7_low_q;
  logic [35:0] s7_high_q;
  logic [ 7:0] s7_exp_q;
  logic        s7_sign_q;
  logic        s7_zero_q;

  always_ff @(posedge clk_i) begin
    s7_low_q  <= 36'({1'b1, s6_tl_q[22:0]}) * 36'(LN2_SIG[11:0]);
    s7_high_q <= 36'({1'b1, s6_tl_q[22:0]}) * 36'(LN2_SIG[23:12]);
    s7_exp_q  <= s6_tl_q[30:23];
    s7_sign_q <= s6_tl_q[31];
    s7_zero_q <= (s6_tl_q[30:23] == 8'd0);
  end

  logic [47:0] product;
  logic [23:0] lse_sig;
  logic        lse_round;
  logic [24:0] lse_rounded;
  logic [ 7:0] lse_exp;
  logic [31:0] s8_lse_q;

  assign product = 48'(s7_low_q) + (48'(s7_high_q) << 12);
  assign lse_sig = product[47] ? product[47:24] : product[46:23];
  assign lse_round   = product[47] ? (product[23] && ((product[22:0] != '0) || product[24]))
                                   : (product[22] && ((product[21:0] != '0) || product[23]));
  assign lse_rounded = {1'b0, lse_sig} + 25'(lse_round);
  assign lse_exp = s7_exp_q - 8'(!product[47]) + 8'(lse_rounded[24]);

  // |tl| lies between 2^-30 and 2^18, so the product never leaves the normal range
  always_ff @(posedge clk_i) begin
    s8_lse_q <= s7_zero_q ? {s7_sign_q, 31'd0}
                          : {s7_sign_q, lse_exp,
                             lse_rounded[24] ? lse_rounded[23:1] : lse_rounded[22:0]};
  end

  assign rc_valid_o  = valid_q[RC_AT];
  assign rc_row_o    = stage_row_q[RC_AT];
  assign rc_o        = s3_rc_q;
  assign lse_valid_o = valid_q[LSE_AT];
  assign lse_row_o   = stage_row_q[LSE_AT];
  assign lse_o       = s8_lse_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q && (valid_q == '0));
  a_row_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> (row_q == '0));
  a_rc_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rc_valid_o && (rc_row_o != 3'(ROWS - 1))) |=> rc_valid_o && (rc_row_o == $past(
      rc_row_o
  ) + 3'd1));
  a_lse_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lse_valid_o && (lse_row_o != 3'(ROWS - 1))) |=> lse_valid_o && (lse_row_o == $past(
      lse_row_o
  ) + 3'd1));
`endif

endmodule
