// =============================================================================
// ew_softmax_sum.sv
// Formal stand-in for one row sum, control only
// =============================================================================

module ew_softmax_sum (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        p_valid_i,
    input  logic [ 3:0] tok_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [31:0] p_i,
    input  logic [ 7:0] shift_i,
    input  logic        part_seen_i,
    input  logic        bank_seen_i,
    input  logic [ 7:0] bank_shift_i,
    input  logic [ 7:0] part_shift_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        clear_i,
    input  logic        part_first_i,
    input  logic        merge_any_i,
    output logic        part_end_o,
    output logic [31:0] bank_sum_o,
    output logic [31:0] run_sum_o
);

  // ===========================================================================
  // Token register and tree levels
  // ===========================================================================

  logic       in_valid_q;
  logic [3:0] in_tok_q;
  logic       valid1_q;
  logic       valid2_q;
  logic       valid3_q;
  logic       page_valid_q;
  logic [2:0] index1_q;
  logic [1:0] index2_q;
  logic       index3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      valid1_q     <= 1'b0;
      valid2_q     <= 1'b0;
      valid3_q     <= 1'b0;
      page_valid_q <= 1'b0;
    end else begin
      in_valid_q   <= p_valid_i;
      valid1_q     <= in_valid_q && in_tok_q[0];
      valid2_q     <= valid1_q && index1_q[0];
      valid3_q     <= valid2_q && index2_q[0];
      page_valid_q <= valid3_q && index3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    in_tok_q <= tok_i;
    if (in_valid_q && in_tok_q[0]) begin
      index1_q <= in_tok_q[3:1];
    end
    if (valid1_q && index1_q[0]) begin
      index2_q <= index1_q[2:1];
    end
    if (valid2_q && index2_q[0]) begin
      index3_q <= index2_q[1];
    end
  end

  // ===========================================================================
  // Running sum, reduced to whether it is zero
  // ===========================================================================

  // The rescale input is zero when the sum is empty or the page starts a
  // partition. The wrapper reads scaled_zero_q at the page's add.
  logic empty_q;
  logic scaled_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else if (page_valid_q) begin
      empty_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q && index3_q) begin
      scaled_zero_q <= empty_q || part_first_i;
    end
  end

  // ===========================================================================
  // Partition end
  // ===========================================================================

  logic merge1_q;
  logic merge2_q;
  logic part_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge1_q   <= 1'b0;
      merge2_q   <= 1'b0;
      part_end_q <= 1'b0;
    end else begin
      merge1_q   <= page_valid_q && clear_i && merge_any_i;
      merge2_q   <= merge1_q;
      part_end_q <= merge_any_i ? merge1_q : (valid3_q && index3_q && clear_i);
    end
  end

  assign part_end_o = part_end_q;
  assign bank_sum_o = '0;
  assign run_sum_o  = '0;

endmodule
