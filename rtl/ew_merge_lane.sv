// =============================================================================
// ew_merge_lane.sv
// Partial sum and BF16 normalization of one lane
// =============================================================================

module ew_merge_lane
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Drain beat in the input register
    input logic           beat_i,
    input logic     [1:0] dcode_i,
    input logic     [1:0] acc_i,
    input ew_wacc_t       value_i,

    // Row terms, aligned with the partial products
    input logic [24:0] rc_i,
    input logic [ 7:0] l_exp_i,
    input logic        row_nan_i,
    input logic        row_empty_i,

    // Result stage holds a beat
    input logic out_valid_i,

    output logic [15:0] out_o,
    output logic        nan_o
);

  localparam int MAN_W = EW_WACC_MAN_W;
  localparam int PART_W = 16;
  localparam int PARTS = 3;
  localparam int RC_W = 25;
  localparam int RC_LOW_W = 13;
  localparam int RC_HIGH_W = RC_W - RC_LOW_W;
  localparam int PROD_W = MAN_W + RC_W - 1;
  localparam int LZ_W = 6;
  localparam int EXP_W = EW_WACC_EXP_W + 2;
  localparam int SIG_W = 8;
  // BF16 bias 127 plus FP32 bias 127 less the 24 fraction bits of rc, plus the
  // lowest place (69) the leading one can take after normalization
  localparam int EXP_OFFSET = 127 + 127 - 24 + (PROD_W - 3);
  localparam logic [15:0] QNAN16 = 16'h7FC0;

  typedef logic signed [EXP_W-1:0] exp_t;

  // ===========================================================================
  // Partial sums in the fixed order
  // ===========================================================================

  ew_wacc_t hold_a_q;
  ew_wacc_t hold_b_q;
  ew_wacc_t operand;
  ew_wacc_t level1;
  logic     second_pair;

  // At D = 128 acc 0 and 1 wait in the holds for acc 2 and 3. At D = 64 the
  // pair sum acc 0 + acc 1 waits in hold_b.
  assign second_pair = (dcode_i == 2'd1) && (acc_i == 2'd3);
  assign operand     = second_pair ? hold_b_q : hold_a_q;

  ew_wacc_add u_add_level1 (
      .x_i  (operand),
      .y_i  (value_i),
      .sum_o(level1)
  );

  always_ff @(posedge clk_i) begin
    if (beat_i) begin
      if ((acc_i == 2'd0) || ((acc_i == 2'd2) && (dcode_i == 2'd0))) begin
        hold_a_q <= value_i;
      end
      if (acc_i == 2'd1) begin
        hold_b_q <= (dcode_i == 2'd0) ? level1 : value_i;
      end
    end
  end

  ew_wacc_t s1_value_q;
  ew_wacc_t s1_pair_q;

  always_ff @(posedge clk_i) begin
    s1_value_q <= level1;
    s1_pair_q  <= hold_b_q;
  end

  ew_wacc_t level2;
  ew_wacc_t s2_value_q;

  ew_wacc_add u_add_level2 (
      .x_i  (s1_pair_q),
      .y_i  (s1_value_q),
      .sum_o(level2)
  );

  // D = 128 and 256 go straight from the input register to the products
  always_ff @(posedge clk_i) begin
    case (dcode_i)
      2'd0:    s2_value_q <= level2;
      2'd1:    s2_value_q <= level1;
      default: s2_value_q <= value_i;
    endcase
  end

  // ===========================================================================
  // Partial products of |o.man| x rc and the leading-zero count
  // ===========================================================================

  logic                         negative;
  logic [MAN_W-1:0]             magnitude;
  logic [ LZ_W-1:0]             lead_zeros;
  logic [PARTS-1:0][PART_W-1:0] man_part;
  logic [     15:0]             special;
  logic                         use_special;

  // |man| = (man xor sign) + sign, and the + sign term enters the product as
  // one more row (sign x rc), so no negation sits ahead of the multipliers.
  assign negative  = s2_value_q.man[MAN_W-1];
  assign magnitude = s2_value_q.man ^ {MAN_W{negative}};
  assign man_part  = magnitude;

  // Bit 47 of the magnitude is always clear
  always_comb begin
    lead_zeros = LZ_W'(MAN_W - 1);
    for (int bit_index = 0; bit_index < MAN_W - 1; bit_index++) begin
      if (magnitude[bit_index]) begin
        lead_zeros = LZ_W'(MAN_W - 2 - bit_index);
      end
    end
  end

  always_comb begin
    use_special = 1'b1;
    if (row_nan_i) begin
      special = QNAN16;
    end else if (row_empty_i) begin
      special = 16'h0000;
    end else if (s2_value_q.nan) begin
      special = QNAN16;
    end else if (s2_value_q.man == '0) begin
      special = 16'h0000;
    end else begin
      special     = '0;
      use_special = 1'b0;
    end
  end

  logic [PARTS-1:0][ PART_W+RC_LOW_W-1:0] s3_low_q;
  logic [PARTS-1:0][PART_W+RC_HIGH_W-1:0] s3_high_q;
  logic [ RC_W-1:0]                       s3_carry_row_q;
  logic [ LZ_W-1:0]                       s3_lz_q;
  exp_t                                   s3_exp_q;
  logic                                   s3_sign_q;
  logic                                   s3_special_q;
  logic [     15:0]                       s3_special_value_q;

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < PARTS; part++) begin
      s3_low_q[part]  <= (PART_W + RC_LOW_W)'(man_part[part]) * (PART_W + RC_LOW_W)'(rc_i[RC_LOW_W-1:0]);
      s3_high_q[part] <= (PART_W + RC_HIGH_W)'(man_part[part])
                         * (PART_W + RC_HIGH_W)'(rc_i[RC_W-1:RC_LOW_W]);
    end
    s3_carry_row_q <= negative ? rc_i : '0;
    s3_lz_q <= lead_zeros;
    s3_exp_q <= exp_t'($signed(
        s2_value_q.exp
    )) - exp_t'({1'b0, l_exp_i}) - exp_t'({1'b0, lead_zeros}) + exp_t'(EXP_OFFSET);
    s3_sign_q <= negative;
    s3_special_q <= use_special;
    s3_special_value_q <= special;
  end

  // ===========================================================================
  // Sum of the partial products
  // ===========================================================================

  logic [PROD_W-1:0] product;

  always_comb begin
    product = PROD_W'(s3_carry_row_q);
    for (int part = 0; part < PARTS; part++) begin
      product = product + (PROD_W'(s3_low_q[part]) << (PART_W * part))
                + (PROD_W'(s3_high_q[part]) << (PART_W * part + RC_LOW_W));
    end
  end

  logic [PROD_W-1:0] s4_product_q;
  logic [  LZ_W-1:0] s4_lz_q;
  exp_t              s4_exp_q;
  logic              s4_sign_q;
  logic              s4_special_q;
  logic [      15:0] s4_special_value_q;

  always_ff @(posedge clk_i) begin
    s4_product_q       <= product;
    s4_lz_q            <= s3_lz_q;
    s4_exp_q           <= s3_exp_q;
    s4_sign_q          <= s3_sign_q;
    s4_special_q       <= s3_special_q;
    s4_special_value_q <= s3_special_value_q;
  end

  // ===========================================================================
  // Normalize and round once to BF16
  // ===========================================================================

  logic [PROD_W-1:0] normalized;
  logic [       1:0] place;
  logic [ SIG_W-1:0] sig;
  logic              guard;
  logic              sticky;
  logic              round_up;
  logic [   SIG_W:0] rounded;
  exp_t              exponent;
  logic [      15:0] result;

  // rc lies in [2^23, 2^24], so after the shift by the count of |man| - sign
  // the leading one sits in one of the top three places
  assign normalized = s4_product_q << s4_lz_q;

  always_comb begin
    if (normalized[PROD_W-1]) begin
      place  = 2'd2;
      sig    = normalized[PROD_W-1-:SIG_W];
      guard  = normalized[PROD_W-1-SIG_W];
      sticky = (normalized[PROD_W-2-SIG_W:0] != '0);
    end else if (normalized[PROD_W-2]) begin
      place  = 2'd1;
      sig    = normalized[PROD_W-2-:SIG_W];
      guard  = normalized[PROD_W-2-SIG_W];
      sticky = (normalized[PROD_W-3-SIG_W:0] != '0);
    end else begin
      place  = 2'd0;
      sig    = normalized[PROD_W-3-:SIG_W];
      guard  = normalized[PROD_W-3-SIG_W];
      sticky = (normalized[PROD_W-4-SIG_W:0] != '0);
    end
  end

  assign round_up = guard && (sticky || sig[0]);
  assign rounded  = {1'b0, sig} + (SIG_W + 1)'(round_up);
  assign exponent = s4_exp_q + exp_t'({1'b0, place}) + exp_t'({1'b0, rounded[SIG_W]});

  always_comb begin
    if (s4_special_q) begin
      result = s4_special_value_q;
    end else if (exponent <= exp_t'(0)) begin
      result = {s4_sign_q, 15'd0};
    end else if (exponent >= exp_t'(255)) begin
      result = {s4_sign_q, 15'h7F80};
    end else begin
      result = {s4_sign_q, exponent[7:0], rounded[SIG_W] ? rounded[SIG_W-1:1] : rounded[SIG_W-2:0]};
    end
  end

  assign out_o = result;
  assign nan_o = (result[14:7] == 8'hFF) && (result[6:0] != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_leading_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_i && !s4_special_q) |-> (normalized[PROD_W-1-:3] != 3'b000));
`endif

endmodule
