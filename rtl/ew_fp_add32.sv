// =============================================================================
// ew_fp_add32.sv
// FP32 adder, flush to zero, round to nearest even
// =============================================================================

module ew_fp_add32 (
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] sum_o
);

  localparam int SIG_W = 24;
  localparam int GUARD_W = 26;
  localparam int WIN_W = SIG_W + GUARD_W;
  localparam int SUM_W = WIN_W + 1;
  localparam int LZ_W = 6;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // ===========================================================================
  // Operand decode
  // ===========================================================================

  logic a_zero;
  logic b_zero;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;

  assign a_zero = (a_i[30:23] == 8'd0);
  assign b_zero = (b_i[30:23] == 8'd0);
  assign a_nan  = (a_i[30:23] == 8'hFF) && (a_i[22:0] != '0);
  assign b_nan  = (b_i[30:23] == 8'hFF) && (b_i[22:0] != '0);
  assign a_inf  = (a_i[30:23] == 8'hFF) && (a_i[22:0] == '0);
  assign b_inf  = (b_i[30:23] == 8'hFF) && (b_i[22:0] == '0);

  // Larger magnitude first
  logic             swap;
  logic [     31:0] major;
  logic [     30:0] minor;
  logic [SIG_W-1:0] major_sig;
  logic [SIG_W-1:0] minor_sig;
  logic [      7:0] shift;
  logic             effective_sub;

  assign swap          = (b_i[30:0] > a_i[30:0]);
  assign major         = swap ? b_i : a_i;
  assign minor         = swap ? a_i[30:0] : b_i[30:0];
  assign major_sig     = (major[30:23] == 8'd0) ? '0 : {1'b1, major[22:0]};
  assign minor_sig     = (minor[30:23] == 8'd0) ? '0 : {1'b1, minor[22:0]};
  assign shift         = major[30:23] - minor[30:23];
  assign effective_sub = a_i[31] ^ b_i[31];

  // ===========================================================================
  // Align and add
  // ===========================================================================

  // Bits shifted past the window land in the sticky bit. The window keeps
  // two bits below the rounding point in every case where that matters.
  logic [      WIN_W-1:0] major_win;
  logic [WIN_W+SIG_W-1:0] minor_wide;
  logic [      WIN_W-1:0] minor_win;
  logic                   sticky;
  logic [      SUM_W-1:0] sum;

  always_comb begin
    major_win = {major_sig, {GUARD_W{1'b0}}};
    if (shift >= 8'(WIN_W)) begin
      minor_wide = '0;
      minor_win  = '0;
      sticky     = (minor_sig != '0);
    end else begin
      minor_wide = {minor_sig, {GUARD_W{1'b0}}, {SIG_W{1'b0}}} >> shift;
      minor_win  = minor_wide[WIN_W+SIG_W-1:SIG_W];
      sticky     = (minor_wide[SIG_W-1:0] != '0);
    end
    minor_win[0] = minor_win[0] | sticky;
    if (effective_sub) begin
      sum = {1'b0, major_win} - {1'b0, minor_win};
    end else begin
      sum = {1'b0, major_win} + {1'b0, minor_win};
    end
  end

  // ===========================================================================
  // Normalize and round
  // ===========================================================================

  logic        [ LZ_W-1:0] lead_zeros;
  logic        [SUM_W-1:0] norm;
  logic        [  SIG_W:0] rounded;
  logic                    round_up;
  logic signed [      9:0] exponent;
  logic        [     31:0] result;

  always_comb begin
    lead_zeros = LZ_W'(SUM_W);
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (sum[bit_index]) begin
        lead_zeros = LZ_W'(SUM_W - 1 - bit_index);
      end
    end
  end

  assign norm = sum << lead_zeros;
  assign round_up = norm[SUM_W-SIG_W-1] && ((norm[SUM_W-SIG_W-2:0] != '0) || norm[SUM_W-SIG_W]);
  assign rounded = {1'b0, norm[SUM_W-1:SUM_W-SIG_W]} + (SIG_W + 1)'(round_up);
  assign exponent = $signed(
      {2'b00, major[30:23]}
  ) + 10'sd1 - $signed(
      {4'd0, lead_zeros}
  ) + $signed(
      {9'd0, rounded[SIG_W]}
  );

  always_comb begin
    if (a_nan || b_nan || (a_inf && b_inf && effective_sub)) begin
      result = QNAN;
    end else if (a_inf || b_inf) begin
      result = {a_inf ? a_i[31] : b_i[31], 8'hFF, 23'd0};
    end else if (a_zero && b_zero) begin
      result = {a_i[31] && b_i[31], 31'd0};
    end else if (sum == '0) begin
      result = 32'd0;
    end else if (exponent <= 10'sd0) begin
      result = {major[31], 31'd0};
    end else if (exponent >= 10'sd255) begin
      result = {major[31], 8'hFF, 23'd0};
    end else begin
      result = {major[31], exponent[7:0], rounded[SIG_W] ? rounded[SIG_W-1:1] : rounded[SIG_W-2:0]};
    end
  end

  assign sum_o = result;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Combinational, with no handshake or state, so only the datapath is checked
`ifndef SYNTHESIS
  logic finite_in;
  logic major_normal;
  logic result_zero;

  assign finite_in    = !a_nan && !b_nan && !a_inf && !b_inf;
  assign major_normal = (major[30:23] != 8'd0);
  assign result_zero  = (result[30:0] == '0);

  always_comb begin
    a_normalized : assert final ((sum == '0) || norm[SUM_W-1]);
    a_round_carry : assert final (!rounded[SIG_W] || (rounded[SIG_W-1:0] == '0));
    a_nan_canonical :
    assert final ((result[30:23] != 8'hFF) || (result[22:0] == '0) || (result == QNAN));

    // NaN in, NaN out, and infinities of opposite sign cancel to NaN
    a_nan_in : assert final (!(a_nan || b_nan) || (result == QNAN));
    a_inf_cancel : assert final (!(a_inf && b_inf && effective_sub) || (result == QNAN));
    a_inf_kept :
    assert final (!(a_inf && !b_nan && !b_inf) || (result == a_i));
    a_inf_kept_b :
    assert final (!(b_inf && !a_nan && !a_inf) || (result == b_i));

    // Finite sums never give NaN or a subnormal
    a_finite_no_nan : assert final (!finite_in || (result != QNAN));
    a_flush : assert final ((result[30:23] != 8'd0) || (result[22:0] == '0));

    // Exact cancellation gives +0
    a_cancel_zero :
    assert final (!(finite_in && effective_sub && (a_i[30:0] == b_i[30:0])) || (result == 32'd0));

    // Rounding to nearest keeps an add at or above and a subtract at or below
    // the larger operand
    a_add_range :
    assert final (!(finite_in && major_normal && !effective_sub) || (result[30:0] >= major[30:0]));
    a_sub_range :
    assert final (!(finite_in && effective_sub) || (result[30:0] <= major[30:0]));

    // A nonzero finite result has the sign of the larger operand
    a_sign_major : assert final (!finite_in || result_zero || (result[31] == major[31]));
  end
`endif

endmodule
