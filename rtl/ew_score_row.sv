// =============================================================================
// ew_score_row.sv
// Aligned product sum of one score array row
// =============================================================================

module ew_score_row
  import ew_pkg::*;
(
  input  logic                              clk_i,

  // Stage 1 capture
  input  logic                              load_i,
  input  logic [EW_LANES-1:0][EW_X40_W-1:0] q_chunk_i,

  // Stage 1 operands
  input  logic [7:0]                        q_exp_i,
  input  logic [EW_LANES-1:0][7:0]          key_sig_i,
  input  logic [EW_LANES-1:0][7:0]          key_shift_i,
  input  logic [EW_LANES-1:0]               key_sign_i,

  // Stage enables
  input  logic                              s1_valid_i,
  input  logic                              s2_valid_i,
  input  logic                              s3_valid_i,
  input  logic                              s4_valid_i,
  input  logic                              s4_first_i,
  input  logic                              s5_end_i,

  output logic [EW_SUM_W-1:0]               sum_o
);

  localparam int SUM_W   = EW_SUM_W;
  localparam int FRAC_W  = EW_X40_SIG - 1;
  localparam int EXP_LO  = EW_X40_SIG - 1;
  localparam int EXP_HI  = EW_X40_W - 2;
  localparam int SIGN    = EW_X40_W - 1;
  localparam int PROD_W  = EW_X40_SIG + 8;               // 32 x 8 significand product
  localparam int GUARD_W = 6;                            // fraction bits kept below a product
  localparam int TERM_W  = PROD_W + GUARD_W;             // a shift of TERM_W or more gives 0
  localparam int SHIFT_W = $clog2(TERM_W);
  localparam int POP_W   = 7;
  localparam int L2_N    = EW_LANES / 2;
  localparam int L3_N    = EW_LANES / 8;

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

  // ===========================================================================
  // Stage 1: query capture, products and shift amounts
  // ===========================================================================

  logic [EW_LANES-1:0][EW_X40_W-1:0] q1_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      q1_q <= q_chunk_i;
    end
  end

  logic [EW_LANES-1:0][PROD_W-1:0]  prod1;
  logic [EW_LANES-1:0][SHIFT_W-1:0] shift1;
  logic [EW_LANES-1:0]              kill1;
  logic [EW_LANES-1:0]              neg1;
  logic [POP_W-1:0]                 pop1;

  // Count of negative terms, as an adder tree
  function automatic logic [POP_W-1:0] popcount(input logic [EW_LANES-1:0] bits);
    logic [EW_LANES-1:0][POP_W-1:0] level;
    for (int n = 0; n < EW_LANES; n++) level[n] = POP_W'(bits[n]);
    for (int width = EW_LANES / 2; width >= 1; width /= 2) begin
      for (int n = 0; n < width; n++) level[n] = level[2*n] + level[2*n+1];
    end
    return level[0];
  endfunction

  // The 32 x 8 product has the 256 partial-product bits of a 16 x 16
  // multiply and half its rows, so it is kept to this one stage.
  always_comb begin
    for (int lane = 0; lane < EW_LANES; lane++) begin
      logic [7:0]            q_exp;
      logic [EW_X40_SIG-1:0] q_sig;
      logic [8:0]            shift;

      q_exp = q1_q[lane][EXP_HI:EXP_LO];
      q_sig = (q_exp != 8'd0) ? {1'b1, q1_q[lane][FRAC_W-1:0]} : '0;

      // Row bound minus own exponents, both differences are nonnegative
      shift = {1'b0, q_exp_i - q_exp} + {1'b0, key_shift_i[lane]};

      prod1[lane]  = q_sig * key_sig_i[lane];
      shift1[lane] = shift[SHIFT_W-1:0];
      kill1[lane]  = (shift >= 9'(TERM_W));
      neg1[lane]   = q1_q[lane][SIGN] ^ key_sign_i[lane];
    end
  end

  assign pop1 = popcount(neg1);

  // ===========================================================================
  // Stage 2: alignment and first compressor level
  // ===========================================================================

  logic [EW_LANES-1:0][PROD_W-1:0]  prod2_q;
  logic [EW_LANES-1:0][SHIFT_W-1:0] shift2_q;
  logic [EW_LANES-1:0]              kill2_q;
  logic [EW_LANES-1:0]              neg2_q;
  logic [POP_W-1:0]                 pop2_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      prod2_q  <= prod1;
      shift2_q <= shift1;
      kill2_q  <= kill1;
      neg2_q   <= neg1;
      pop2_q   <= pop1;
    end
  end

  // A negative term is entered as its ones' complement. The missing ones are
  // added back as the count of negative terms in stage 3.
  sum_t [EW_LANES-1:0] term2;
  sum_t [L2_N-1:0]     level2;

  always_comb begin
    for (int lane = 0; lane < EW_LANES; lane++) begin
      logic [TERM_W-1:0] aligned;
      aligned     = kill2_q[lane] ? '0 : ({prod2_q[lane], GUARD_W'(0)} >> shift2_q[lane]);
      term2[lane] = {{(SUM_W - TERM_W) {1'b0}}, aligned} ^ {SUM_W{neg2_q[lane]}};
    end
    for (int n = 0; n < EW_LANES / 4; n++) begin
      {level2[2*n+1], level2[2*n]} = csa42(term2[4*n], term2[4*n+1], term2[4*n+2],
                                           term2[4*n+3]);
    end
  end

  // ===========================================================================
  // Stage 3: sign correction and two compressor levels
  // ===========================================================================

  sum_t [L2_N-1:0]   level3_q;
  logic [POP_W-1:0]  pop3_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      level3_q <= level2;
      pop3_q   <= pop2_q;
    end
  end

  sum_t [L2_N-1:0]   level3a;
  sum_t [L2_N/2-1:0] level3b;
  sum_t [L3_N-1:0]   level3c;

  always_comb begin
    level3a           = level3_q;
    level3a[L2_N-2]   = csa_sum(level3_q[L2_N-2], level3_q[L2_N-1], SUM_W'(pop3_q));
    level3a[L2_N-1]   = csa_carry(level3_q[L2_N-2], level3_q[L2_N-1], SUM_W'(pop3_q));
    for (int n = 0; n < L2_N / 4; n++) begin
      {level3b[2*n+1], level3b[2*n]} = csa42(level3a[4*n], level3a[4*n+1], level3a[4*n+2],
                                             level3a[4*n+3]);
    end
    for (int n = 0; n < L2_N / 8; n++) begin
      {level3c[2*n+1], level3c[2*n]} = csa42(level3b[4*n], level3b[4*n+1], level3b[4*n+2],
                                             level3b[4*n+3]);
    end
  end

  // ===========================================================================
  // Stage 4: last compressor levels and token accumulation
  // ===========================================================================

  sum_t [L3_N-1:0] level4_q;

  always_ff @(posedge clk_i) begin
    if (s3_valid_i) begin
      level4_q <= level3c;
    end
  end

  sum_t [3:0] level4a;
  sum_t [1:0] level4b;
  sum_t [1:0] acc4;
  sum_t [1:0] acc5_q;

  always_comb begin
    {level4a[1], level4a[0]} = csa42(level4_q[0], level4_q[1], level4_q[2], level4_q[3]);
    {level4a[3], level4a[2]} = csa42(level4_q[4], level4_q[5], level4_q[6], level4_q[7]);
    {level4b[1], level4b[0]} = csa42(level4a[0], level4a[1], level4a[2], level4a[3]);
    if (s4_first_i) begin
      acc4 = level4b;
    end else begin
      acc4 = csa42(level4b[0], level4b[1], acc5_q[0], acc5_q[1]);
    end
  end

  // ===========================================================================
  // Stages 5 and 6: accumulator and carry-propagate sum
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (s4_valid_i) begin
      acc5_q <= acc4;
    end
  end

  sum_t sum6_q;

  always_ff @(posedge clk_i) begin
    if (s5_end_i) begin
      sum6_q <= acc5_q[0] + acc5_q[1];
    end
  end

  assign sum_o = sum6_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [7:0] q_exp_max1;

  always_comb begin
    q_exp_max1 = '0;
    for (int lane = 0; lane < EW_LANES; lane++) begin
      if (q1_q[lane][EXP_HI:EXP_LO] > q_exp_max1) q_exp_max1 = q1_q[lane][EXP_HI:EXP_LO];
    end
  end

  // The row bound covers every query element of the chunk
  a_query_bound : assert property (@(posedge clk_i)
    s1_valid_i |-> (q_exp_max1 <= q_exp_i));

  a_accumulate_order : assert property (@(posedge clk_i)
    s5_end_i |-> !s4_valid_i || s4_first_i);

  // Up to 256 terms below 2^46 keep the sum below 2^54 in magnitude
  sum_t sum5;

  assign sum5 = acc5_q[0] + acc5_q[1];

  localparam logic signed [SUM_W-1:0] SUM_BOUND = {2'b01, {(SUM_W - 2) {1'b0}}};

  a_sum_range : assert property (@(posedge clk_i)
    s5_end_i |-> ((signed'(sum5) >= -SUM_BOUND) && (signed'(sum5) < SUM_BOUND)));
`endif

endmodule
