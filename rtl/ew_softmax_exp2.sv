// =============================================================================
// ew_softmax_exp2.sv
// One row of the p = 2^(s - m) pipeline
// =============================================================================

module ew_softmax_exp2
  import ew_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  advance_i,
    input  logic [EW_SCORE_W-1:8] score_i,
    input  logic [    EW_M_W-1:0] m_i,
    input  logic                  vis_i,
    output logic [          31:0] p_o
);

  localparam int INTERP_W = 14;
  localparam int HALF_W = INTERP_W / 2;
  localparam int TABLE_W = 32;
  localparam int DIFF_W = 21;
  localparam int PROD_W = DIFF_W + HALF_W;
  localparam int SIG_W = 24;
  localparam int FLOOR = -64;
  localparam int BIAS = 127;

  // ===========================================================================
  // Stage A: integer and fraction of s - m
  // ===========================================================================

  logic        [              7:0] a_int_q;
  logic        [EW_SCORE_FRAC-1:8] a_frac_q;
  logic                            a_keep_q;
  logic signed [       EW_M_W-1:0] a_int;

  assign a_int = EW_M_W'($signed(score_i[EW_SCORE_W-1:EW_SCORE_FRAC])) - $signed(m_i);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      a_int_q  <= a_int[7:0];
      a_frac_q <= score_i[EW_SCORE_FRAC-1:8];
      a_keep_q <= vis_i && (a_int >= EW_M_W'(FLOOR));
    end
  end

  // ===========================================================================
  // Stage B: table lookup
  // ===========================================================================

  logic [ TABLE_W-1:0] entry;
  logic [ TABLE_W-1:0] next;
  logic [ TABLE_W-1:0] b_entry_q;
  logic [ TABLE_W-1:0] b_next_q;
  logic [INTERP_W-1:0] b_interp_q;
  logic [         7:0] b_int_q;
  logic                b_keep_q;

  ew_exp2_table u_table (
      .index_i(a_frac_q[31:22]),
      .entry_o(entry),
      .next_o (next)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      b_entry_q  <= entry;
      b_next_q   <= next;
      b_interp_q <= a_frac_q[21:8];
      b_int_q    <= a_int_q;
      b_keep_q   <= a_keep_q;
    end
  end

  // ===========================================================================
  // Stage C: step between neighbouring entries
  // ===========================================================================

  logic [  DIFF_W-1:0] c_diff_q;
  logic [ TABLE_W-1:0] c_entry_q;
  logic [INTERP_W-1:0] c_interp_q;
  logic [         7:0] c_int_q;
  logic                c_keep_q;
  logic [  DIFF_W-1:0] diff;

  // Neighbouring entries differ by less than 2^21
  assign diff = DIFF_W'(b_next_q - b_entry_q);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      c_diff_q   <= diff;
      c_entry_q  <= b_entry_q;
      c_interp_q <= b_interp_q;
      c_int_q    <= b_int_q;
      c_keep_q   <= b_keep_q;
    end
  end

  // ===========================================================================
  // Stage D: interpolation products, split in two halves of u
  // ===========================================================================

  logic [ PROD_W-1:0] d_high_q;
  logic [ PROD_W-1:0] d_low_q;
  logic [TABLE_W-1:0] d_entry_q;
  logic [        7:0] d_int_q;
  logic               d_keep_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      d_high_q  <= PROD_W'(c_diff_q) * PROD_W'(c_interp_q[INTERP_W-1:HALF_W]);
      d_low_q   <= PROD_W'(c_diff_q) * PROD_W'(c_interp_q[HALF_W-1:0]);
      d_entry_q <= c_entry_q;
      d_int_q   <= c_int_q;
      d_keep_q  <= c_keep_q;
    end
  end

  // ===========================================================================
  // Stage E: interpolated value y, 30 fraction bits
  // ===========================================================================

  logic [PROD_W+HALF_W:0] product;
  logic [    TABLE_W-2:0] y;
  logic [    TABLE_W-2:0] e_y_q;
  logic [            7:0] e_int_q;
  logic                   e_keep_q;

  assign product = ({1'b0, d_high_q, {HALF_W{1'b0}}}) + (PROD_W + HALF_W + 1)'(d_low_q);
  assign y       = (TABLE_W - 1)'(d_entry_q + TABLE_W'(product >> INTERP_W));

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      e_y_q    <= y;
      e_int_q  <= d_int_q;
      e_keep_q <= d_keep_q;
    end
  end

  // ===========================================================================
  // Output: round y to 24 bits and place the exponent
  // ===========================================================================

  logic           round_up;
  logic [SIG_W:0] rounded;
  logic [    7:0] exponent;
  logic [   31:0] p;
  logic [   31:0] p_q;

  assign round_up = e_y_q[6] && ((e_y_q[5:0] != '0) || e_y_q[7]);
  assign rounded = {1'b0, e_y_q[30:7]} + (SIG_W + 1)'(round_up);
  // The integer part lies in [-64, 0], so eight bits of the sum suffice
  assign exponent = e_int_q + 8'(BIAS) + 8'(rounded[SIG_W]);
  assign p        = e_keep_q ? {1'b0, exponent, rounded[SIG_W] ? rounded[SIG_W-1:1]
                                                                     : rounded[SIG_W-2:0]}
                           : 32'd0;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      p_q <= p;
    end
  end

  assign p_o = p_q;

endmodule
