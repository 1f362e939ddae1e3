// =============================================================================
// ew_fp_rescale.sv
// FP32 multiply by 2^-k with flush to zero
// =============================================================================

module ew_fp_rescale (
    input  logic [31:0] x_i,
    input  logic [ 7:0] shift_i,
    output logic [31:0] y_o
);

  localparam logic [7:0] SHIFT_CLEAR = 8'd255;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  logic [7:0] exponent;
  logic       nonfinite;
  logic       clear;

  assign exponent  = x_i[30:23];
  assign nonfinite = (exponent == 8'hFF);
  assign clear     = (shift_i == SHIFT_CLEAR);

  // A shift of 255 stands for any larger shift and clears even an infinity
  always_comb begin
    if (nonfinite && (x_i[22:0] != '0)) begin
      y_o = QNAN;
    end else if (nonfinite) begin
      y_o = clear ? {x_i[31], 31'd0} : x_i;
    end else if (exponent == 8'd0) begin
      y_o = {x_i[31], 31'd0};
    end else if (shift_i == 8'd0) begin
      y_o = x_i;
    end else if (clear || (shift_i >= exponent)) begin
      y_o = {x_i[31], 31'd0};
    end else begin
      y_o = {x_i[31], exponent - shift_i, x_i[22:0]};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Combinational, with no handshake or state, so only the datapath is checked
`ifndef SYNTHESIS
  always_comb begin
    a_no_growth : assert final ((nonfinite && (x_i[22:0] != '0)) || (y_o[30:0] <= x_i[30:0]));
    a_sign_kept : assert final ((y_o == QNAN) || (y_o[31] == x_i[31]));
    a_fraction_kept :
    assert final ((y_o[30:23] == 8'd0) || (y_o[30:23] == 8'hFF) || (y_o[22:0] == x_i[22:0]));

    // NaN stays NaN, and infinity stays infinity unless cleared
    a_nan_out : assert final (!(nonfinite && (x_i[22:0] != '0)) || (y_o == QNAN));
    a_inf_kept : assert final (!(nonfinite && (x_i[22:0] == '0) && !clear) || (y_o == x_i));

    // No subnormal leaves, and a finite nonzero result is exact
    a_flush : assert final ((y_o[30:23] != 8'd0) || (y_o[22:0] == '0));
    a_exact_shift :
    assert final (nonfinite || (y_o[30:23] == 8'd0) || (y_o[30:23] == exponent - shift_i));
    a_identity : assert final (nonfinite || (exponent == 8'd0) || (shift_i != 8'd0) || (y_o == x_i));
  end
`endif

endmodule
