// =============================================================================
// ew_merge_lane.sv
// Partial sum and BF16 normalization of one lane
// =============================================================================

module ew_merge_lane (
    input logic clk_i,

    // Drain beat in the input register
    input logic        beat_i,
    input logic [ 1:0] dcode_i,
    input logic [ 1:0] acc_i,
    input logic [31:0] value_i,

    // Row terms, aligned with the partial sum
    input logic        dim64_i,
    input logic [24:0] rc_i,
    input logic [ 7:0] l_exp_i,
    input logic        row_nan_i,
    input logic        row_empty_i,

    output logic [15:0] out_o,
    output logic        nan_o
);

  localparam logic [15:0] QNAN16 = 16'h7FC0;

  // ===========================================================================
  // Partial sums in the fixed order
  // ===========================================================================

  logic [31:0] hold_a_q;
  logic [31:0] hold_b_q;
  logic [31:0] operand;
  logic [31:0] level1;
  logic        second_pair;

  // At D = 128 acc 0 and 1 wait in the holds for acc 2 and 3. At D = 64 the
  // pair sum acc 0 + acc 1 waits in hold_b.
  assign second_pair = (dcode_i == 2'd1) && (acc_i == 2'd3);
  assign operand     = second_pair ? hold_b_q : hold_a_q;

  ew_fp_add32 u_add_level1 (
      .a_i  (operand),
      .b_i  (value_i),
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

  logic [31:0] s1_value_q;
  logic [31:0] s1_pair_q;

  always_ff @(posedge clk_i) begin
    s1_value_q <= (dcode_i == 2'd2) ? value_i : level1;
    s1_pair_q  <= hold_b_q;
  end

  logic [31:0] level2;
  logic [31:0] s2_value_q;

  ew_fp_add32 u_add_level2 (
      .a_i  (s1_pair_q),
      .b_i  (s1_value_q),
      .sum_o(level2)
  );

  always_ff @(posedge clk_i) begin
    s2_value_q <= dim64_i ? level2 : s1_value_q;
  end

  // ===========================================================================
  // o x rc over two stages, one rounding to BF16
  // ===========================================================================

  logic [ 7:0] o_exp;
  logic        o_zero;
  logic        o_nan;
  logic        o_inf;
  logic [23:0] o_sig;
  logic [15:0] special;
  logic        use_special;

  assign o_exp  = s2_value_q[30:23];
  assign o_zero = (o_exp == 8'd0);
  assign o_nan  = (o_exp == 8'hFF) && (s2_value_q[22:0] != '0);
  assign o_inf  = (o_exp == 8'hFF) && (s2_value_q[22:0] == '0);
  assign o_sig  = {1'b1, s2_value_q[22:0]};

  always_comb begin
    use_special = 1'b1;
    if (row_nan_i) begin
      special = QNAN16;
    end else if (row_empty_i) begin
      special = 16'h0000;
    end else if (o_nan) begin
      special = QNAN16;
    end else if (o_inf) begin
      special = {s2_value_q[31], 15'h7F80};
    end else if (o_zero) begin
      special = {s2_value_q[31], 15'd0};
    end else begin
      special     = '0;
      use_special = 1'b0;
    end
  end

  logic        [36:0] s3_low_q;
  logic        [35:0] s3_high_q;
  logic signed [ 9:0] s3_exp_q;
  logic               s3_sign_q;
  logic               s3_special_q;
  logic        [15:0] s3_special_value_q;

  always_ff @(posedge clk_i) begin
    s3_low_q           <= 37'(o_sig) * 37'(rc_i[12:0]);
    s3_high_q          <= 36'(o_sig) * 36'(rc_i[24:13]);
    s3_exp_q           <= $signed({2'b00, o_exp}) - $signed({2'b00, l_exp_i}) + 10'sd127;
    s3_sign_q          <= s2_value_q[31];
    s3_special_q       <= use_special;
    s3_special_value_q <= special;
  end

  logic        [47:0] product;
  logic        [ 7:0] sig;
  logic               round_up;
  logic        [ 8:0] rounded;
  logic signed [ 9:0] exponent;
  logic        [15:0] result;

  assign product = 48'(s3_low_q) + (48'(s3_high_q) << 13);
  assign sig = product[47] ? product[47:40] : product[46:39];
  assign round_up = product[47] ? (product[39] && ((product[38:0] != '0) || product[40]))
                                : (product[38] && ((product[37:0] != '0) || product[39]));
  assign rounded = {1'b0, sig} + 9'(round_up);
  assign exponent = s3_exp_q - 10'(!product[47]) + 10'(rounded[8]);

  always_comb begin
    if (s3_special_q) begin
      result = s3_special_value_q;
    end else if (exponent <= 10'sd0) begin
      result = {s3_sign_q, 15'd0};
    end else if (exponent >= 10'sd255) begin
      result = {s3_sign_q, 15'h7F80};
    end else begin
      result = {s3_sign_q, exponent[7:0], rounded[8] ? rounded[7:1] : rounded[6:0]};
    end
  end

  assign out_o = result;
  assign nan_o = (result[14:7] == 8'hFF) && (result[6:0] != '0);

endmodule
