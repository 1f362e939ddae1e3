// =============================================================================
// ew_kv_stage_e4m3.sv
// E4M3 to BF16 conversion of one chunk
// =============================================================================

module ew_kv_stage_e4m3 #(
    parameter int unsigned LANES = 64
) (
    input  logic [LANES-1:0][ 7:0] fp8_i,
    output logic [LANES-1:0][15:0] bf16_o
);

  // Every E4M3 value is exact in BF16. Subnormals become normals with biased
  // exponent 118 to 120, and S.1111.111 of either sign becomes the canonical NaN.
  function automatic logic [15:0] to_bf16(input logic [7:0] x);
    logic       sign;
    logic [3:0] exponent;
    logic [2:0] mantissa;
    {sign, exponent, mantissa} = x;
    if (exponent == 4'hF && mantissa == 3'h7) begin
      return 16'h7FC0;
    end else if (exponent != 4'h0) begin
      return {sign, 8'(exponent) + 8'd120, mantissa, 4'b0};
    end else if (mantissa[2]) begin
      return {sign, 8'd120, mantissa[1:0], 5'b0};
    end else if (mantissa[1]) begin
      return {sign, 8'd119, mantissa[0], 6'b0};
    end else if (mantissa[0]) begin
      return {sign, 8'd118, 7'b0};
    end
    return {sign, 15'b0};
  endfunction

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      bf16_o[i] = to_bf16(fp8_i[i]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Combinational, with no handshake or state, so only the datapath is checked
`ifndef SYNTHESIS
  logic [LANES-1:0] nan_ok;
  logic [LANES-1:0] sign_ok;
  logic [LANES-1:0] zero_ok;
  logic [LANES-1:0] range_ok;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      nan_ok[i]   = (fp8_i[i][6:0] == 7'h7F) == (bf16_o[i] == 16'h7FC0);
      sign_ok[i]  = (fp8_i[i][6:0] == 7'h7F) || (bf16_o[i][15] == fp8_i[i][7]);
      zero_ok[i]  = (fp8_i[i][6:0] == '0) == (bf16_o[i][14:0] == '0);
      range_ok[i] = (fp8_i[i][6:0] == 7'h7F) || (bf16_o[i][14:0] == '0)
                 || ((bf16_o[i][14:7] >= 8'd118) && (bf16_o[i][14:7] <= 8'd135)
                     && (bf16_o[i][3:0] == '0));
    end
  end

  always_comb begin
    a_nan_map : assert final (&nan_ok);
    a_sign_kept : assert final (&sign_ok);
    a_zero_map : assert final (&zero_ok);
    a_exact_range : assert final (&range_ok);
  end
`endif

endmodule
