// =============================================================================
// ew_score_row.sv
// Aligned product sum of one score array row
// =============================================================================

module ew_score_row
  import ew_pkg::*;
(
  input  logic                         clk_i,

  // Stage 1 capture
  input  logic                         load_i,
  input  logic [EW_LANES-1:0][15:0]    q_chunk_i,

  // Stage 1 operands
  input  logic [7:0]                   q_exp_i,
  input  logic [EW_LANES-1:0][7:0]     key_sig_i,
  input  logic [EW_LANES-1:0][7:0]     key_shift_i,
  input  logic [EW_LANES-1:0]          key_sign_i,

  // Stage enables
  input  logic                         s1_valid_i,
  input  logic                         s2_valid_i,
  input  logic                         s2_first_i,
  input  logic                         s3_end_i,

  output logic [EW_SUM_W-1:0]          sum_o
);

  localparam int SUM_W   = EW_SUM_W;
  localparam int PROD_W  = 16;                           // 8 x 8 significand product
  localparam int FRAC_W  = 22;                           // fraction bits kept below a product
  localparam int TERM_W  = PROD_W + FRAC_W;              // a shift of TERM_W or more gives 0
  localparam int SHIFT_W = $clog2(TERM_W);
  localparam int POP_W   = 7;
  localparam int L1_N    = EW_LANES / 2;

  typedef logic [SUM_W-1:0] sum_t;

  // ===========================================================================
  // Carry-save helpers
  // ===========================================================================

  function automatic sum_t csa_sum(input sum_t a, input sum_t b, input sum_t c);
    return a ^ b ^ c;
  endfunction

  function automatic sum_t csa_carry(input sum_t a, input sum_t b, input sum_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Four vectors to two, two full-adder delays
  function automatic logic [1:0][SUM_W-1:0] csa42(input sum_t a, input sum_t b,
                                                  input sum_t c, input sum_t d);
    sum_t s1;
    sum_t c1;
    s1 = csa_sum(a, b, c);
    c1 = csa_carry(a, b, c);
    return {csa_carry(s1, c1, d), csa_sum(s1, c1, d)};
  endfunction

  // Count of negative terms, as an adder tree
  function automatic logic [POP_W-1:0] popcount(input logic [EW_LANES-1:0] bits);
    logic [EW_LANES-1:0][POP_W-1:0] level;
    for (int n = 0; n < EW_LANES; n++) level[n] = POP_W'(bits[n]);
    for (int width = EW_LANES / 2; width >= 1; width /= 2) begin
      for (int n = 0; n < width; n++) level[n] = level[2*n] + level[2*n+1];
    end
    return level[0];
  endfunction

  // ===========================================================================
  // Stage 1: products, alignment and the first compressor level
  // ===========================================================================

  logic [EW_LANES-1:0][15:0] q1_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      q1_q <= q_chunk_i;
    end
  end

  // A negative term is entered as its ones' complement. The missing ones are
  // added back as the count of negative terms in stage 2.
  sum_t [EW_LANES-1:0] term1;
  sum_t [L1_N-1:0]     level1;
  logic [EW_LANES-1:0] neg1;
  logic [POP_W-1:0]    pop1;

  always_comb begin
    for (int lane = 0; lane < EW_LANES; lane++) begin
      logic [7:0]        q_exp;
      logic [7:0]        q_sig;
      logic [PROD_W-1:0] product;
      logic [8:0]        shift;
      logic [TERM_W-1:0] aligned;

      q_exp = q1_q[lane][14:7];
      q_sig = (q_exp != 8'd0) ? {1'b1, q1_q[lane][6:0]} : 8'd0;

      // Row bound minus own exponents, both differences are nonnegative
      shift   = {1'b0, q_exp_i - q_exp} + {1'b0, key_shift_i[lane]};
      product = q_sig * key_sig_i[lane];
      aligned = (shift >= 9'(TERM_W)) ? '0
              : ({product, FRAC_W'(0)} >> shift[SHIFT_W-1:0]);

      neg1[lane]  = q1_q[lane][15] ^ key_sign_i[lane];
      term1[lane] = {{(SUM_W - TERM_W) {1'b0}}, aligned} ^ {SUM_W{neg1[lane]}};
    end
    for (int n = 0; n < EW_LANES / 4; n++) begin
      {level1[2*n+1], level1[2*n]} = csa42(term1[4*n], term1[4*n+1], term1[4*n+2],
                                           term1[4*n+3]);
    end
  end

  assign pop1 = popcount(neg1);

  // ===========================================================================
  // Stage 2: sign correction, compressor tree and token accumulation
  // ===========================================================================

  sum_t [L1_N-1:0]  level2_q;
  logic [POP_W-1:0] pop2_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      level2_q <= level1;
      pop2_q   <= pop1;
    end
  end

  sum_t [L1_N-1:0]   level2a;
  sum_t [L1_N/2-1:0] level2b;
  sum_t [L1_N/4-1:0] level2c;
  sum_t [L1_N/8-1:0] level2d;
  sum_t [1:0]        level2e;
  sum_t [1:0]        acc2;
  sum_t [1:0]        acc3_q;

  always_comb begin
    level2a         = level2_q;
    level2a[L1_N-2] = csa_sum(level2_q[L1_N-2], level2_q[L1_N-1], SUM_W'(pop2_q));
    level2a[L1_N-1] = csa_carry(level2_q[L1_N-2], level2_q[L1_N-1], SUM_W'(pop2_q));
    for (int n = 0; n < L1_N / 4; n++) begin
      {level2b[2*n+1], level2b[2*n]} = csa42(level2a[4*n], level2a[4*n+1], level2a[4*n+2],
                                             level2a[4*n+3]);
    end
    for (int n = 0; n < L1_N / 8; n++) begin
      {level2c[2*n+1], level2c[2*n]} = csa42(level2b[4*n], level2b[4*n+1], level2b[4*n+2],
                                             level2b[4*n+3]);
    end
    for (int n = 0; n < L1_N / 16; n++) begin
      {level2d[2*n+1], level2d[2*n]} = csa42(level2c[4*n], level2c[4*n+1], level2c[4*n+2],
                                             level2c[4*n+3]);
    end
    level2e = csa42(level2d[0], level2d[1], level2d[2], level2d[3]);
    if (s2_first_i) begin
      acc2 = level2e;
    end else begin
      acc2 = csa42(level2e[0], level2e[1], acc3_q[0], acc3_q[1]);
    end
  end

  // ===========================================================================
  // Stage 3: accumulator and carry-propagate sum
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      acc3_q <= acc2;
    end
  end

  sum_t sum4_q;

  always_ff @(posedge clk_i) begin
    if (s3_end_i) begin
      sum4_q <= acc3_q[0] + acc3_q[1];
    end
  end

  assign sum_o = sum4_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [7:0] q_exp_max1;

  always_comb begin
    q_exp_max1 = '0;
    for (int lane = 0; lane < EW_LANES; lane++) begin
      if (q1_q[lane][14:7] > q_exp_max1) q_exp_max1 = q1_q[lane][14:7];
    end
  end

  // The row bound covers every query element of the chunk
  a_query_bound : assert property (@(posedge clk_i)
    s1_valid_i |-> (q_exp_max1 <= q_exp_i));

  a_accumulate_order : assert property (@(posedge clk_i)
    s3_end_i |-> !s2_valid_i || s2_first_i);

  // Up to 256 terms below 2^38 keep the sum below 2^46 in magnitude
  sum_t sum3;

  assign sum3 = acc3_q[0] + acc3_q[1];

  localparam logic signed [SUM_W-1:0] SUM_BOUND = {2'b01, {(SUM_W - 2) {1'b0}}};

  a_sum_range : assert property (@(posedge clk_i)
    s3_end_i |-> ((signed'(sum3) >= -SUM_BOUND) && (signed'(sum3) < SUM_BOUND)));
`endif

endmodule
