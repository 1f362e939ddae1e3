// =============================================================================
// ew_score_scale.sv
// Combined scale times one row's exact sum
// =============================================================================

module ew_score_scale
  import ew_pkg::*;
(
  input  logic                               clk_i,

  // Stage enables of the caller's pipeline, pieces then product
  input  logic                               load_i,
  input  logic                               next_i,

  input  logic signed [EW_CS_W-1:0]          mult_i,
  input  logic        [EW_SUM_W-1:0]         sum_i,
  output logic signed [EW_PROD_W-1:0]        product_o
);

  localparam int W     = EW_PROD_W;
  localparam int TOP_W = EW_SUM_W - 32;  // signed upper part of the sum

  typedef logic [W-1:0] wide_t;

  function automatic wide_t csa_sum(input wide_t a, input wide_t b, input wide_t c);
    return a ^ b ^ c;
  endfunction

  function automatic wide_t csa_carry(input wide_t a, input wide_t b, input wide_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // ===========================================================================
  // Stage A: six partial products of at most 16 x 16 bits
  // ===========================================================================

  // The scale splits into 16 + 16 bits and its sign bit, the sum into 16 + 16
  // + 15 bits with the sign in the top part. The sign bit of the scale weighs
  // -2^32, so a negative scale adds -S x 2^32 as ~S and a one at bit 32.
  logic        [15:0]      mult_lo;
  logic        [15:0]      mult_mid;
  logic                    mult_sign;
  logic        [15:0]      sum_lo;
  logic        [15:0]      sum_mid;
  logic signed [TOP_W-1:0] sum_top;

  assign mult_lo   = mult_i[15:0];
  assign mult_mid  = mult_i[31:16];
  assign mult_sign = mult_i[EW_CS_W-1];
  assign sum_lo    = sum_i[15:0];
  assign sum_mid   = sum_i[31:16];
  assign sum_top   = sum_i[EW_SUM_W-1:32];

  logic        [31:0]         lo_lo_q;
  logic        [31:0]         lo_mid_q;
  logic signed [TOP_W+16:0]   lo_top_q;
  logic        [31:0]         mid_lo_q;
  logic        [31:0]         mid_mid_q;
  logic signed [TOP_W+16:0]   mid_top_q;
  logic        [EW_SUM_W-1:0] negated_q;
  logic                       sign_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      lo_lo_q   <= mult_lo * sum_lo;
      lo_mid_q  <= mult_lo * sum_mid;
      lo_top_q  <= signed'({1'b0, mult_lo}) * sum_top;
      mid_lo_q  <= mult_mid * sum_lo;
      mid_mid_q <= mult_mid * sum_mid;
      mid_top_q <= signed'({1'b0, mult_mid}) * sum_top;
      negated_q <= mult_sign ? ~sum_i : '0;
      sign_q    <= mult_sign;
    end
  end

  // ===========================================================================
  // Stage B: carry-save sum of the pieces and one carry-propagate add
  // ===========================================================================

  // The lowest piece, the sign correction and the highest piece do not
  // overlap and share one vector
  wide_t edge_part;
  wide_t lo_mid_part;
  wide_t mid_lo_part;
  wide_t lo_top_part;
  wide_t mid_mid_part;
  wide_t negated_part;
  wide_t sum_a;
  wide_t carry_a;
  wide_t sum_b;
  wide_t carry_b;
  wide_t sum_c;
  wide_t carry_c;
  wide_t sum_d;
  wide_t carry_d;

  always_comb begin
    edge_part    = (W'(mid_top_q) << 48) | (W'(sign_q) << 32) | W'(lo_lo_q);
    lo_mid_part  = W'(lo_mid_q) << 16;
    mid_lo_part  = W'(mid_lo_q) << 16;
    lo_top_part  = W'(lo_top_q) << 32;
    mid_mid_part = W'(mid_mid_q) << 32;
    negated_part = W'(signed'(negated_q)) << 32;

    sum_a   = csa_sum(edge_part, lo_mid_part, mid_lo_part);
    carry_a = csa_carry(edge_part, lo_mid_part, mid_lo_part);
    sum_b   = csa_sum(lo_top_part, mid_mid_part, negated_part);
    carry_b = csa_carry(lo_top_part, mid_mid_part, negated_part);
    sum_c   = csa_sum(sum_a, carry_a, sum_b);
    carry_c = csa_carry(sum_a, carry_a, sum_b);
    sum_d   = csa_sum(sum_c, carry_c, carry_b);
    carry_d = csa_carry(sum_c, carry_c, carry_b);
  end

  always_ff @(posedge clk_i) begin
    if (next_i) begin
      product_o <= signed'(sum_d + carry_d);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic                        check_q;
  logic signed [EW_CS_W-1:0]   mult_q;
  logic signed [EW_SUM_W-1:0]  sum_q;
  logic signed [W-1:0]         want_q;

  // The pieces reproduce the full product exactly
  always_ff @(posedge clk_i) begin
    check_q <= load_i;
    if (load_i) begin
      mult_q <= mult_i;
      sum_q  <= signed'(sum_i);
    end
    if (next_i) begin
      want_q <= W'(mult_q) * W'(sum_q);
    end
  end

  a_pieces_exact : assert property (@(posedge clk_i)
    (check_q && next_i) |=> (product_o == want_q));

  // A sum below 2^46 and a scale below 2^32 keep the product below 2^78
  a_product_range : assert property (@(posedge clk_i)
    (check_q && next_i) |=> (product_o != {1'b1, (W - 1)'(0)}));
`endif

endmodule
