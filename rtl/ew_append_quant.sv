// =============================================================================
// ew_append_quant.sv
// BF16 to E4M3 append quantizer with saturation flags
// =============================================================================

module ew_append_quant
  import ew_pkg::*;
#(
    parameter int unsigned LANES = 32
) (
    input  logic                   clk_i,
    input  logic                   en_i,   // every stage advances
    input  logic [LANES-1:0][15:0] x_i,    // BF16
    input  logic [     31:0]       inv_i,  // FP32 inverse scale
    output logic [LANES-1:0][ 7:0] y_o,    // E4M3, three enabled cycles later
    output logic [LANES-1:0]       sat_o
);

  typedef enum logic [1:0] {
    CLS_FINITE = 2'd0,
    CLS_ZERO   = 2'd1,
    CLS_INF    = 2'd2,
    CLS_NAN    = 2'd3
  } cls_e;

  localparam int PROD_W = 32;  // 8-bit by 24-bit significand
  localparam int BE_W = 10;  // signed biased exponent

  // Largest finite E4M3 magnitude, 448, as FP32 fields
  localparam logic [BE_W-1:0] MAX_BE = BE_W'(135);
  localparam logic [22:0] MAX_MANT = 23'h60_0000;

  // Smallest biased exponent that stays normal in E4M3, 2^-6
  localparam logic [BE_W-1:0] NORM_BE = BE_W'(121);

  // ===========================================================================
  // Stage 1: classes and significand product
  // ===========================================================================

  logic [7:0] inv_e;
  logic       inv_zero;
  logic       inv_inf;
  logic       inv_nan;

  assign inv_e    = inv_i[30:23];
  assign inv_zero = (inv_e == 8'd0);
  assign inv_inf  = (inv_e == 8'hFF) && (inv_i[22:0] == '0);
  assign inv_nan  = (inv_e == 8'hFF) && (inv_i[22:0] != '0);

  cls_e [LANES-1:0]             s1_cls_q;
  logic [LANES-1:0]             s1_xnan_q;
  logic [LANES-1:0]             s1_xsign_q;
  logic [LANES-1:0]             s1_sign_q;
  logic [LANES-1:0][PROD_W-1:0] s1_prod_q;
  logic [LANES-1:0][       8:0] s1_esum_q;

  for (genvar l = 0; l < LANES; l++) begin : g_s1
    logic [7:0] x_e;
    logic       x_zero;
    logic       x_inf;
    logic       x_nan;
    cls_e       cls;

    assign x_e    = x_i[l][14:7];
    assign x_zero = (x_e == 8'd0);
    assign x_inf  = (x_e == 8'hFF) && (x_i[l][6:0] == '0);
    assign x_nan  = (x_e == 8'hFF) && (x_i[l][6:0] != '0);

    always_comb begin
      if (x_nan || inv_nan || ((x_inf || inv_inf) && (x_zero || inv_zero))) begin
        cls = CLS_NAN;
      end else if (x_inf || inv_inf) begin
        cls = CLS_INF;
      end else if (x_zero || inv_zero) begin
        cls = CLS_ZERO;
      end else begin
        cls = CLS_FINITE;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        s1_cls_q[l]   <= cls;
        s1_xnan_q[l]  <= x_nan;
        s1_xsign_q[l] <= x_i[l][15];
        s1_sign_q[l]  <= x_i[l][15] ^ inv_i[31];
        s1_prod_q[l]  <= PROD_W'({1'b1, x_i[l][6:0]}) * PROD_W'({1'b1, inv_i[22:0]});
        s1_esum_q[l]  <= {1'b0, x_e} + {1'b0, inv_e};
      end
    end
  end

  // ===========================================================================
  // Stage 2: FP32 rounding of the product
  // ===========================================================================

  cls_e [LANES-1:0]           s2_cls_q;
  logic [LANES-1:0]           s2_xnan_q;
  logic [LANES-1:0]           s2_xsign_q;
  logic [LANES-1:0]           s2_sign_q;
  logic [LANES-1:0][    22:0] s2_mant_q;
  logic [LANES-1:0][BE_W-1:0] s2_be_q;

  for (genvar l = 0; l < LANES; l++) begin : g_s2
    logic            top;
    logic [    23:0] keep;
    logic [     7:0] rem;
    logic            up;
    logic [    24:0] sum;
    logic [BE_W-1:0] be_base;

    // The product lies in [2^30, 2^32), so 7 or 8 bits drop out
    assign top  = s1_prod_q[l][31];
    assign keep = top ? s1_prod_q[l][31:8] : s1_prod_q[l][30:7];
    assign rem  = top ? s1_prod_q[l][7:0] : {s1_prod_q[l][6:0], 1'b0};
    assign up   = rem[7] && ((rem[6:0] != '0) || keep[0]);
    assign sum  = {1'b0, keep} + 25'(up);

    // The hidden bit of a result without carry
    logic unused_hidden;
    assign unused_hidden = sum[23];

    // Biased FP32 exponent: esum - 127, plus one for a top bit or a carry out
    assign be_base = BE_W'(s1_esum_q[l]) - BE_W'(127) + BE_W'(top);

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        s2_cls_q[l]   <= s1_cls_q[l];
        s2_xnan_q[l]  <= s1_xnan_q[l];
        s2_xsign_q[l] <= s1_xsign_q[l];
        s2_sign_q[l]  <= s1_sign_q[l];
        s2_mant_q[l]  <= sum[24] ? 23'd0 : sum[22:0];
        s2_be_q[l]    <= sum[24] ? be_base + BE_W'(1) : be_base;
      end
    end
  end

  // ===========================================================================
  // Stage 3: E4M3 rounding, saturation
  // ===========================================================================

  logic [LANES-1:0][7:0] s3_y_q;
  logic [LANES-1:0]      s3_sat_q;

  for (genvar l = 0; l < LANES; l++) begin : g_s3
    logic signed [BE_W-1:0] be;
    logic                   flush;
    logic                   over;
    logic                   normal;
    logic        [     4:0] shift;
    logic        [    23:0] sig;
    logic        [     4:0] kept;
    logic        [    23:0] lost_mask;
    logic        [    23:0] lost;
    logic        [    26:0] half;
    logic        [     4:0] q;
    logic        [     4:0] qr;
    logic        [     6:0] mag;
    logic        [     7:0] y;
    logic                   sat;

    assign be = $signed(s2_be_q[l]);
    assign flush = (be < $signed(BE_W'(1)));
    assign over = (be >= $signed(
        BE_W'(255)
    )) || (be > $signed(
        MAX_BE
    )) || ((be == $signed(
        MAX_BE
    )) && (s2_mant_q[l] > MAX_MANT));
    assign normal = (be >= $signed(NORM_BE));
    assign sig = {1'b1, s2_mant_q[l]};

    // Right shift to the E4M3 quantum: 20 when normal, 141 - be below, capped
    // where every bit is lost anyway
    always_comb begin
      if (normal) begin
        shift = 5'd20;
      end else if (be < $signed(BE_W'(115))) begin
        shift = 5'd26;
      end else begin
        shift = 5'(BE_W'(141) - s2_be_q[l]);
      end
    end

    assign kept      = 5'(sig >> shift);
    assign lost_mask = ~(24'hFF_FFFF << shift);
    assign lost      = sig & lost_mask;
    assign half      = 27'(1) << (shift - 5'd1);
    assign q         = kept[4:0];
    assign qr        = q + 5'((27'(lost) > half) || ((27'(lost) == half) && q[0]));

    // Normal results count whole binades from 2^-6, so a carry to 16 moves up
    assign mag       = normal ? 7'({s2_be_q[l][3:0] - 4'd9, 3'd0} + 7'(qr)) : 7'(qr);

    always_comb begin
      sat = 1'b0;
      case (s2_cls_q[l])
        CLS_NAN:  y = 8'h7F;
        CLS_ZERO: y = {s2_sign_q[l], 7'd0};
        CLS_INF: begin
          y   = {s2_sign_q[l], 7'h7E};
          sat = 1'b1;
        end
        default: begin
          if (flush) begin
            y = {s2_sign_q[l], 7'd0};
          end else if (over) begin
            y   = {s2_sign_q[l], 7'h7E};
            sat = 1'b1;
          end else begin
            y = {s2_sign_q[l], mag};
          end
        end
      endcase
      if (s2_xnan_q[l]) begin
        y   = {s2_xsign_q[l], 7'h7F};
        sat = 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        s3_y_q[l]   <= y;
        s3_sat_q[l] <= sat;
      end
    end
  end

  assign y_o   = s3_y_q;
  assign sat_o = s3_sat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_checks
    a_sat_code :
    assert property (@(posedge clk_i) g_s3[l].sat |-> (g_s3[l].y[6:0] == 7'h7E));

    a_nan_no_sat :
    assert property (@(posedge clk_i) ((s2_cls_q[l] == CLS_NAN) || s2_xnan_q[l]) |-> !g_s3[l].sat);
  end
`endif

endmodule
