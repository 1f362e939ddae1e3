// =============================================================================
// ew_score_convert_syn.sv
// Score conversion between registers, for timing only
// =============================================================================

// In ew_score_array the product comes from the output register of the row's
// scale multiply and the plan from the stage 6 register. The converted score
// goes into the write port of the score FIFO, which the output register stands
// for here.
module ew_score_convert_syn
  import ew_pkg::*;
#(
    parameter int SHIFT_W = $clog2(EW_PROD_W)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic                  left_i,
    input  logic                  beyond_i,
    input  logic [   SHIFT_W-1:0] amount_i,
    input  logic [   SHIFT_W-1:0] spill_i,
    input  logic [ EW_PROD_W-1:0] product_i,
    output logic [EW_SCORE_W-1:0] score_o
);

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic                  valid_q;
  logic                  left_q;
  logic                  beyond_q;
  logic [   SHIFT_W-1:0] amount_q;
  logic [   SHIFT_W-1:0] spill_q;
  logic [ EW_PROD_W-1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    left_q    <= left_i;
    beyond_q  <= beyond_i;
    amount_q  <= amount_i;
    spill_q   <= spill_i;
    product_q <= product_i;
  end

  // ===========================================================================
  // Conversion
  // ===========================================================================

  logic [EW_SCORE_W-1:0] converted;

  ew_score_convert #(
      .SHIFT_W(SHIFT_W)
  ) u_convert (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q),
      .left_i   (left_q),
      .beyond_i (beyond_q),
      .amount_i (amount_q),
      .spill_i  (spill_q),
      .product_i(product_q),
      .score_o  (converted)
  );

  // ===========================================================================
  // FIFO write
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      score_o <= converted;
    end
  end

endmodule
