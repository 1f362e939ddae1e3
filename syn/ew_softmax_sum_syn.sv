// =============================================================================
// ew_softmax_sum_syn.sv
// Row sum between registers, for timing only
// =============================================================================

// Every input of ew_softmax_sum is driven from a register of ew_softmax, and
// l_o is written into the row-state FIFO. The same registers are placed here,
// so the port paths are timed against their neighbours instead of the SDC's
// external budget.
module ew_softmax_sum_syn
  import ew_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   p_valid_i,
    input  logic [            3:0] tok_i,
    input  logic [           31:0] p_i,
    input  logic [            7:0] shift_i,
    input  logic                   clear_i,
    input  logic                   part_seen_i,
    input  logic                   bank_seen_i,
    input  logic [EW_WACC_EXP_W:0] bank_shift_i,
    input  logic [EW_WACC_EXP_W:0] part_shift_i,
    input  logic                   merge_any_i,
    input  logic                   keep_i,
    output logic                   l_valid_o,
    output logic [           31:0] l_o
);

  localparam int SHIFT_W = 8;
  localparam int MERGE_W = EW_WACC_EXP_W + 1;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = '1;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic               p_valid_q;
  logic [        3:0] tok_q;
  logic [       31:0] p_q;
  logic [SHIFT_W-1:0] shift_q;
  logic               clear_q;
  logic               part_seen_q;
  logic               bank_seen_q;
  logic [MERGE_W-1:0] bank_shift_q;
  logic [MERGE_W-1:0] part_shift_q;
  logic               merge_any_q;
  logic               keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= p_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tok_q        <= tok_i;
    p_q          <= p_i;
    shift_q      <= shift_i;
    clear_q      <= clear_i;
    part_seen_q  <= part_seen_i;
    bank_seen_q  <= bank_seen_i;
    bank_shift_q <= bank_shift_i;
    part_shift_q <= part_shift_i;
    merge_any_q  <= merge_any_i;
    keep_q       <= keep_i;
  end

  // ===========================================================================
  // Row sum
  // ===========================================================================

  // Shift saturation as in ew_softmax
  function automatic logic [SHIFT_W-1:0] sum_shift(input logic [MERGE_W-1:0] shift);
    return (shift > MERGE_W'(SHIFT_MAX)) ? SHIFT_MAX : shift[SHIFT_W-1:0];
  endfunction

  logic        l_valid;
  logic [31:0] l;

  ew_softmax_sum u_sum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .p_valid_i   (p_valid_q),
      .tok_i       (tok_q),
      .p_i         (p_q),
      .shift_i     (shift_q),
      .clear_i     (clear_q),
      .part_seen_i (part_seen_q),
      .bank_seen_i (bank_seen_q),
      .bank_shift_i(sum_shift(bank_shift_q)),
      .part_shift_i(sum_shift(part_shift_q)),
      .merge_any_i (merge_any_q),
      .l_valid_o   (l_valid),
      .l_o         (l)
  );

  // ===========================================================================
  // Row-state write
  // ===========================================================================

  // A row without a valid bank is written as zero, as in the FIFO input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_o <= 1'b0;
    end else begin
      l_valid_o <= l_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l_valid) begin
      l_o <= keep_q ? l : '0;
    end
  end

endmodule
