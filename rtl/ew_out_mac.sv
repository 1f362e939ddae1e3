// =============================================================================
// ew_out_mac.sv
// Four FP32 accumulators of one row and lane
// =============================================================================

module ew_out_mac (
    input logic clk_i,

    // Operation in the array's input register
    input logic [ 1:0] read_acc_i,
    input logic        touch_i,
    input logic        fresh_i,
    input logic [ 7:0] shift_i,
    input logic [31:0] p_i,
    input logic        vis_i,
    input logic [15:0] v_i,

    // Result of the operation in the last stage
    input logic       write_i,
    input logic [1:0] write_acc_i,

    // Drain
    input  logic [ 1:0] drain_acc_i,
    input  logic        clear_i,
    output logic [31:0] acc_o
);

  localparam int X_W = 11;
  localparam int M_W = 32;
  localparam int LOW_W = 35;
  localparam int WIN_W = M_W + LOW_W;
  localparam int SUM_W = WIN_W + 1;
  localparam int LZ_W = 7;
  localparam int SIG_W = 24;
  localparam int ACCS = 4;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  typedef logic signed [X_W-1:0] exp_t;

  logic [31:0] acc_q       [ACCS];

  // ===========================================================================
  // Stage 1: rescale at first touch, exact 24 x 8 product
  // ===========================================================================

  logic [31:0] current;
  logic [31:0] rescaled;
  logic [31:0] base;
  logic        p_zero;
  logic        v_zero;
  logic        v_nonfinite;
  logic        acc_nan;
  logic        skip;

  assign current = acc_q[read_acc_i];

  ew_fp_rescale u_rescale (
      .x_i    (current),
      .shift_i(shift_i),
      .y_o    (rescaled)
  );

  assign base        = fresh_i ? 32'd0 : (touch_i ? rescaled : current);
  assign p_zero      = (p_i[30:23] == 8'd0);
  assign v_zero      = (v_i[14:7] == 8'd0);
  assign v_nonfinite = (v_i[14:7] == 8'hFF);
  assign acc_nan     = (base[30:23] == 8'hFF) && (base[22:0] != '0);

  // A skipped token adds a zero of the accumulator's own sign, which leaves
  // every accumulator value, infinities and signed zeros included, unchanged.
  assign skip        = p_zero || !vis_i || (base[30:23] == 8'hFF);

  logic [   31:0] s1_base_q;
  logic [M_W-1:0] s1_prod_q;
  exp_t           s1_pexp_q;
  logic           s1_psign_q;
  logic           s1_nan_q;

  always_ff @(posedge clk_i) begin
    s1_base_q  <= base;
    s1_prod_q  <= (skip || v_zero) ? '0 : M_W'({1'b1, p_i[22:0]}) * M_W'({1'b1, v_i[6:0]});
    s1_pexp_q  <= exp_t'({1'b0, p_i[30:23]}) + exp_t'({1'b0, v_i[14:7]}) - exp_t'(126);
    s1_psign_q <= skip ? base[31] : (p_i[31] ^ v_i[15]);
    s1_nan_q   <= acc_nan || (vis_i && v_nonfinite);
  end

  // ===========================================================================
  // Stage 2: order by magnitude and align
  // ===========================================================================

  logic                 a_zero;
  logic                 prod_zero;
  logic [      M_W-1:0] acc_m;
  logic [      M_W-1:0] prod_m;
  exp_t                 acc_x;
  exp_t                 prod_x;
  logic                 acc_major;
  logic [      M_W-1:0] major_m;
  logic [      M_W-1:0] minor_m;
  exp_t                 major_x;
  exp_t                 distance;
  logic [WIN_W+M_W-1:0] minor_wide;
  logic [    WIN_W-1:0] minor_win;

  assign a_zero    = (s1_base_q[30:23] == 8'd0);
  assign prod_zero = (s1_prod_q == '0);
  assign acc_m     = a_zero ? '0 : {1'b1, s1_base_q[22:0], 8'd0};
  assign acc_x     = exp_t'({1'b0, s1_base_q[30:23]});
  assign prod_m    = s1_prod_q[M_W-1] ? s1_prod_q : (s1_prod_q << 1);
  assign prod_x    = s1_prod_q[M_W-1] ? s1_pexp_q : (s1_pexp_q - exp_t'(1));

  always_comb begin
    acc_major = !a_zero && (prod_zero || (acc_x > prod_x) || ((acc_x == prod_x) && (acc_m >= prod_m)));
    major_m = acc_major ? acc_m : prod_m;
    minor_m = acc_major ? prod_m : acc_m;
    major_x = acc_major ? acc_x : prod_x;
    distance = acc_major ? (acc_x - prod_x) : (prod_x - acc_x);
    if (a_zero || prod_zero) begin
      distance = '0;
    end
    // Bits below the window only matter as a sticky bit
    if (distance >= exp_t'(WIN_W)) begin
      minor_wide = '0;
      minor_win  = {{(WIN_W - 1) {1'b0}}, (minor_m != '0)};
    end else begin
      minor_wide   = {minor_m, {LOW_W{1'b0}}, {M_W{1'b0}}} >> distance;
      minor_win    = minor_wide[WIN_W+M_W-1:M_W];
      minor_win[0] = minor_win[0] | (minor_wide[M_W-1:0] != '0);
    end
  end

  logic [  M_W-1:0] s2_major_q;
  logic [WIN_W-1:0] s2_minor_q;
  exp_t             s2_x_q;
  logic             s2_sign_q;
  logic             s2_sub_q;
  logic             s2_zero_sign_q;
  logic             s2_nan_q;

  always_ff @(posedge clk_i) begin
    s2_major_q     <= major_m;
    s2_minor_q     <= minor_win;
    s2_x_q         <= major_x;
    s2_sign_q      <= acc_major ? s1_base_q[31] : s1_psign_q;
    s2_sub_q       <= s1_base_q[31] ^ s1_psign_q;
    s2_zero_sign_q <= s1_base_q[31] && s1_psign_q;
    s2_nan_q       <= s1_nan_q;
  end

  // ===========================================================================
  // Stage 3: add and count leading zeros
  // ===========================================================================

  logic [SUM_W-1:0] sum;
  logic [ LZ_W-1:0] lead_zeros;

  assign sum = s2_sub_q ? ({1'b0, s2_major_q, {LOW_W{1'b0}}} - {1'b0, s2_minor_q})
                        : ({1'b0, s2_major_q, {LOW_W{1'b0}}} + {1'b0, s2_minor_q});

  always_comb begin
    lead_zeros = LZ_W'(SUM_W);
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (sum[bit_index]) begin
        lead_zeros = LZ_W'(SUM_W - 1 - bit_index);
      end
    end
  end

  logic [SUM_W-1:0] s3_sum_q;
  logic [ LZ_W-1:0] s3_lz_q;
  exp_t             s3_x_q;
  logic             s3_sign_q;
  logic             s3_zero_sign_q;
  logic             s3_nan_q;

  always_ff @(posedge clk_i) begin
    s3_sum_q       <= sum;
    s3_lz_q        <= lead_zeros;
    s3_x_q         <= s2_x_q;
    s3_sign_q      <= s2_sign_q;
    s3_zero_sign_q <= s2_zero_sign_q;
    s3_nan_q       <= s2_nan_q;
  end

  // ===========================================================================
  // Stage 4: normalize, round and write back
  // ===========================================================================

  logic [SUM_W-1:0] norm;
  logic             round_up;
  logic [  SIG_W:0] rounded;
  exp_t             exponent;
  logic [     31:0] result;

  assign norm     = s3_sum_q << s3_lz_q;
  assign round_up = norm[SUM_W-SIG_W-1] && ((norm[SUM_W-SIG_W-2:0] != '0) || norm[SUM_W-SIG_W]);
  assign rounded  = {1'b0, norm[SUM_W-1:SUM_W-SIG_W]} + (SIG_W + 1)'(round_up);
  assign exponent = s3_x_q + exp_t'(1) - exp_t'({1'b0, s3_lz_q}) + exp_t'({1'b0, rounded[SIG_W]});

  always_comb begin
    if (s3_nan_q) begin
      result = QNAN;
    end else if (s3_sum_q == '0) begin
      result = {s3_zero_sign_q, 31'd0};
    end else if (exponent <= exp_t'(0)) begin
      result = {s3_sign_q, 31'd0};
    end else if (exponent >= exp_t'(255)) begin
      result = {s3_sign_q, 8'hFF, 23'd0};
    end else begin
      result = {s3_sign_q, exponent[7:0], rounded[SIG_W] ? rounded[SIG_W-1:1] : rounded[SIG_W-2:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < ACCS; a++) begin
      if (write_i && (write_acc_i == 2'(a))) begin
        acc_q[a] <= result;
      end else if (clear_i && (drain_acc_i == 2'(a))) begin
        acc_q[a] <= 32'd0;
      end
    end
  end

  assign acc_o = acc_q[drain_acc_i];

endmodule
