// =============================================================================
// ew_query_scale.sv
// One query beat times the softmax scale
// =============================================================================

module ew_query_scale
  import ew_pkg::*;
#(
  parameter int unsigned ELEMS = 32
) (
  input  logic                           clk_i,

  input  logic                           load_i,
  input  logic [ELEMS-1:0][15:0]         q_i,
  input  logic [31:0]                    scale_i,

  input  logic                           round_i,
  output logic [ELEMS-1:0][EW_X40_W-1:0] q_scaled_o
);

  localparam int                  FRAC_W = EW_X40_SIG - 1;
  localparam logic [EW_X40_W-1:0] NAN40  = 40'h7F_C000_0000;

  typedef enum logic [1:0] {
    CLS_NUMBER = 2'd0,
    CLS_ZERO   = 2'd1,
    CLS_INF    = 2'd2,
    CLS_NAN    = 2'd3
  } cls_e;

  // ===========================================================================
  // Stage 1: significand product and exponent sum
  // ===========================================================================

  logic [ELEMS-1:0]       sign1;
  cls_e [ELEMS-1:0]       cls1;
  logic [ELEMS-1:0][31:0] prod1;
  logic [ELEMS-1:0][8:0]  exp1;

  always_comb begin
    logic       c_zero;
    logic       c_inf;
    logic       c_nan;
    c_zero = (scale_i[30:23] == 8'd0);
    c_inf  = (scale_i[30:23] == 8'hFF) && (scale_i[22:0] == '0);
    c_nan  = (scale_i[30:23] == 8'hFF) && (scale_i[22:0] != '0);
    for (int n = 0; n < ELEMS; n++) begin
      logic q_zero;
      logic q_inf;
      logic q_nan;
      q_zero = (q_i[n][14:7] == 8'd0);
      q_inf  = (q_i[n][14:7] == 8'hFF) && (q_i[n][6:0] == '0);
      q_nan  = (q_i[n][14:7] == 8'hFF) && (q_i[n][6:0] != '0);

      if (q_nan || c_nan || (q_inf && c_zero) || (q_zero && c_inf)) begin
        cls1[n] = CLS_NAN;
      end else if (q_inf || c_inf) begin
        cls1[n] = CLS_INF;
      end else if (q_zero || c_zero) begin
        cls1[n] = CLS_ZERO;
      end else begin
        cls1[n] = CLS_NUMBER;
      end

      sign1[n] = q_i[n][15] ^ scale_i[31];
      prod1[n] = {1'b1, q_i[n][6:0]} * {1'b1, scale_i[22:0]};
      exp1[n]  = {1'b0, q_i[n][14:7]} + {1'b0, scale_i[30:23]};
    end
  end

  logic [ELEMS-1:0]       sign2_q;
  cls_e [ELEMS-1:0]       cls2_q;
  logic [ELEMS-1:0][31:0] prod2_q;
  logic [ELEMS-1:0][8:0]  exp2_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sign2_q <= sign1;
      cls2_q  <= cls1;
      prod2_q <= prod1;
      exp2_q  <= exp1;
    end
  end

  // ===========================================================================
  // Stage 2: normalize, flush and overflow
  // ===========================================================================

  // The 32-bit product fits the X40 significand, so nothing is rounded.
  logic [ELEMS-1:0][EW_X40_W-1:0] scaled2;

  always_comb begin
    for (int n = 0; n < ELEMS; n++) begin
      logic               top;
      logic [FRAC_W-1:0]  frac;
      logic signed [10:0] biased;

      // The product of two significands lies in [2^30, 2^32)
      top    = prod2_q[n][31];
      frac   = top ? prod2_q[n][30:0] : {prod2_q[n][29:0], 1'b0};
      biased = signed'({2'b00, exp2_q[n]}) - 11'sd127 + 11'(top);

      case (cls2_q[n])
        CLS_NAN:  scaled2[n] = NAN40;
        CLS_INF:  scaled2[n] = {sign2_q[n], 8'hFF, FRAC_W'(0)};
        CLS_ZERO: scaled2[n] = {sign2_q[n], 39'd0};
        default: begin
          if (biased < 11'sd1) begin
            scaled2[n] = {sign2_q[n], 39'd0};
          end else if (biased > 11'sd254) begin
            scaled2[n] = {sign2_q[n], 8'hFF, FRAC_W'(0)};
          end else begin
            scaled2[n] = {sign2_q[n], biased[7:0], frac};
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_i) begin
      q_scaled_o <= scaled2;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The product of two normal significands has its top bit at 30 or 31
  for (genvar n = 0; n < ELEMS; n++) begin : g_check
    a_product_range : assert property (@(posedge clk_i)
      (round_i && (cls2_q[n] == CLS_NUMBER)) |-> (prod2_q[n][31:30] != 2'b00));
  end
`endif

endmodule
