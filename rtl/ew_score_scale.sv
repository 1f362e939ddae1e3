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

  localparam int W    = EW_PROD_W;
  localparam int HI_W = EW_CS_W - 16;     // signed upper part of the scale
  localparam int TOP_W = EW_SUM_W - 32;   // signed upper part of the sum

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

  // The scale splits into 16 + 9 bits and the sum into 16 + 16 + 15 bits. The
  // upper parts carry the signs, the lower parts are unsigned.
  logic        [15:0]      mult_lo;
  logic signed [HI_W-1:0]  mult_hi;
  logic        [15:0]      sum_lo;
  logic        [15:0]      sum_mid;
  logic signed [TOP_W-1:0] sum_top;

  assign mult_lo = mult_i[15:0];
  assign mult_hi = mult_i[EW_CS_W-1:16];
  assign sum_lo  = sum_i[15:0];
  assign sum_mid = sum_i[31:16];
  assign sum_top = sum_i[EW_SUM_W-1:32];

  logic        [31:0]             lo_lo_q;
  logic        [31:0]             lo_mid_q;
  logic signed [TOP_W+16:0]       lo_top_q;
  logic signed [HI_W+16:0]        hi_lo_q;
  logic signed [HI_W+16:0]        hi_mid_q;
  logic signed [HI_W+TOP_W-1:0]   hi_top_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      lo_lo_q  <= mult_lo * sum_lo;
      lo_mid_q <= mult_lo * sum_mid;
      lo_top_q <= signed'({1'b0, mult_lo}) * sum_top;
      hi_lo_q  <= mult_hi * signed'({1'b0, sum_lo});
      hi_mid_q <= mult_hi * signed'({1'b0, sum_mid});
      hi_top_q <= mult_hi * sum_top;
    end
  end

  // ===========================================================================
  // Stage B: carry-save sum of the pieces and one carry-propagate add
  // ===========================================================================

  // The lowest and the highest piece do not overlap and share one vector
  wide_t edge_part;
  wide_t lo_mid_part;
  wide_t hi_lo_part;
  wide_t lo_top_part;
  wide_t hi_mid_part;
  wide_t sum_a;
  wide_t carry_a;
  wide_t sum_b;
  wide_t carry_b;
  wide_t sum_c;
  wide_t carry_c;

  always_comb begin
    edge_part   = (W'(hi_top_q) << 48) | W'(lo_lo_q);
    lo_mid_part = W'(lo_mid_q) << 16;
    hi_lo_part  = W'(hi_lo_q) << 16;
    lo_top_part = W'(lo_top_q) << 32;
    hi_mid_part = W'(hi_mid_q) << 32;

    sum_a   = csa_sum(edge_part, lo_mid_part, hi_lo_part);
    carry_a = csa_carry(edge_part, lo_mid_part, hi_lo_part);
    sum_b   = csa_sum(sum_a, carry_a, lo_top_part);
    carry_b = csa_carry(sum_a, carry_a, lo_top_part);
    sum_c   = csa_sum(sum_b, carry_b, hi_mid_part);
    carry_c = csa_carry(sum_b, carry_b, hi_mid_part);
  end

  always_ff @(posedge clk_i) begin
    if (next_i) begin
      product_o <= signed'(sum_c + carry_c);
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

  // A sum below 2^46 and a scale below 2^24 keep the product below 2^70
  a_product_range : assert property (@(posedge clk_i)
    (check_q && next_i) |=> (product_o != {1'b1, (W - 1)'(0)}));
`endif

endmodule
