// =============================================================================
// ew_score_cs.sv
// Combined scale cs from c and the page's K scale
// =============================================================================

module ew_score_cs
  import ew_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,

  // Stage enables of the caller's pipeline, stages 1 and 2, then the result
  input  logic [1:0]        valid_i,
  input  logic              load_i,

  input  logic [31:0]       c_i,
  input  logic [31:0]       ks_i,
  input  logic              fp8_i,
  output ew_cscale_t        cs_o
);

  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam int          BIAS_SUM = 285;  // 2 x 150 minus the 15 bits dropped below the kept 32

  // ===========================================================================
  // Stage 1: operand decode and the four partial products
  // ===========================================================================

  // A BF16 page multiplies by 1.0, which leaves c exact
  logic [31:0] ks;
  logic [23:0] c_sig;
  logic [23:0] ks_sig;

  assign ks     = fp8_i ? ks_i : ONE;
  assign c_sig  = {1'b1, c_i[22:0]};
  assign ks_sig = {1'b1, ks[22:0]};

  logic [31:0]  low_low_q;
  logic [23:0]  low_high_q;
  logic [23:0]  high_low_q;
  logic [15:0]  high_high_q;
  logic [8:0]   exp_sum2_q;
  logic         sign2_q;
  logic         zero2_q;
  logic         bad2_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[0]) begin
      low_low_q   <= c_sig[15:0] * ks_sig[15:0];
      low_high_q  <= c_sig[15:0] * ks_sig[23:16];
      high_low_q  <= c_sig[23:16] * ks_sig[15:0];
      high_high_q <= c_sig[23:16] * ks_sig[23:16];
      exp_sum2_q  <= 9'(c_i[30:23]) + 9'(ks[30:23]);
      sign2_q     <= c_i[31] ^ ks[31];
      zero2_q     <= (c_i[30:23] == 8'd0) || (ks[30:23] == 8'd0);
      bad2_q      <= fp32_nonfinite(c_i) || fp32_nonfinite(ks);
    end
  end

  // ===========================================================================
  // Stage 2: exact 48-bit product
  // ===========================================================================

  logic [47:0] edge_part;
  logic [47:0] low_high_part;
  logic [47:0] high_low_part;
  logic [47:0] product;

  always_comb begin
    edge_part     = {high_high_q, low_low_q};
    low_high_part = 48'(low_high_q) << 16;
    high_low_part = 48'(high_low_q) << 16;
    product       = (edge_part ^ low_high_part ^ high_low_part)
                  + (((edge_part & low_high_part) | (edge_part & high_low_part)
                      | (low_high_part & high_low_part)) << 1);
  end

  logic [47:0] product3_q;
  logic [8:0]  exp_sum3_q;
  logic        sign3_q;
  logic        zero3_q;
  logic        bad3_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[1]) begin
      product3_q <= product;
      exp_sum3_q <= exp_sum2_q;
      sign3_q    <= sign2_q;
      zero3_q    <= zero2_q;
      bad3_q     <= bad2_q;
    end
  end

  // ===========================================================================
  // Stage 3: rounding to 32 bits, nearest even, and the sign
  // ===========================================================================

  // The product of two significands lies in [2^46, 2^48). A negative scale is
  // formed in the rounding adder as ~kept + !up, which equals -(kept + up).
  logic                          top;
  logic [31:0]                   kept;
  logic                          round_bit;
  logic                          sticky;
  logic                          up;
  logic                          carry;
  logic [EW_CS_W-1:0]            signed_sig;
  logic signed [EW_CS_EXP_W-1:0] exponent;
  logic signed [EW_CS_W-1:0]     mult;

  always_comb begin
    top        = product3_q[47];
    kept       = top ? product3_q[47:16] : product3_q[46:15];
    round_bit  = top ? product3_q[15] : product3_q[14];
    sticky     = top ? (product3_q[14:0] != '0) : (product3_q[13:0] != '0);
    up         = round_bit && (sticky || kept[0]);
    carry      = up && (&kept);
    signed_sig = {sign3_q, kept ^ {32{sign3_q}}} + EW_CS_W'(up ^ sign3_q);
    exponent   = signed'(EW_CS_EXP_W'(exp_sum3_q)) - EW_CS_EXP_W'(BIAS_SUM)
               + EW_CS_EXP_W'(top) + EW_CS_EXP_W'(carry);
    if (zero3_q || bad3_q) begin
      mult = '0;
    end else if (carry) begin
      mult = signed'({sign3_q, 1'b1, 31'd0});
    end else begin
      mult = signed'(signed_sig);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      cs_o.mult      <= mult;
      cs_o.exp       <= exponent;
      cs_o.nonfinite <= bad3_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic stage3_q;
  logic result_q;
  logic zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_q <= 1'b0;
      result_q <= 1'b0;
    end else begin
      stage3_q <= valid_i[1];
      result_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) zero_q <= zero3_q;
  end

  a_product_top : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (load_i && stage3_q && !zero3_q && !bad3_q) |-> (product3_q[47:46] != 2'b00));

  // NaN and infinity never leave a significand behind
  a_nonfinite_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (result_q && cs_o.nonfinite) |-> (cs_o.mult == '0));

  // A finite nonzero scale has its significand in [2^31, 2^32)
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [EW_CS_W-1:0]     magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [EW_CS_EXP_W-1:0] exp_check;

  assign magnitude = cs_o.mult[EW_CS_W-1] ? -cs_o.mult : cs_o.mult;
  assign exp_check = cs_o.exp;

  a_sig_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (result_q && !cs_o.nonfinite && !zero_q) |-> (magnitude[EW_CS_W-1:EW_CS_W-2] == 2'b01));

  a_exp_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (result_q && !cs_o.nonfinite && !zero_q) |-> ((exp_check >= -10'sd283) && (exp_check <= 10'sd224)));
`endif

endmodule
