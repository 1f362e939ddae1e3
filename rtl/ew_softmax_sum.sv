// =============================================================================
// ew_softmax_sum.sv
// Page sum tree and running sum of one row
// =============================================================================

module ew_softmax_sum (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        p_valid_i,
    input  logic [ 3:0] tok_i,
    input  logic [31:0] p_i,
    input  logic [ 7:0] shift_i,
    input  logic        clear_i,
    input  logic        part_first_i,
    input  logic        part_seen_i,
    input  logic        bank_seen_i,
    input  logic [ 7:0] bank_shift_i,
    input  logic [ 7:0] part_shift_i,
    input  logic        merge_any_i,
    output logic        part_end_o,
    output logic [31:0] bank_sum_o,
    output logic [31:0] run_sum_o
);

  // ===========================================================================
  // Token register
  // ===========================================================================

  logic        in_valid_q;
  logic [ 3:0] in_tok_q;
  logic [31:0] in_p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= p_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_tok_q <= tok_i;
    in_p_q   <= p_i;
  end

  // ===========================================================================
  // Fixed tree, one adder per level
  // ===========================================================================

  logic [31:0] hold1_q;
  logic [31:0] hold2_q;
  logic [31:0] hold3_q;
  logic [31:0] hold4_q;
  logic [31:0] sum1_q;
  logic [31:0] sum2_q;
  logic [31:0] sum3_q;
  logic [31:0] page_q;
  logic [31:0] sum1;
  logic [31:0] sum2;
  logic [31:0] sum3;
  logic [31:0] page;
  logic        valid1_q;
  logic        valid2_q;
  logic        valid3_q;
  logic        page_valid_q;
  logic [ 2:0] index1_q;
  logic [ 1:0] index2_q;
  logic        index3_q;

  ew_fp_add32 u_add1 (
      .a_i  (hold1_q),
      .b_i  (in_p_q),
      .sum_o(sum1)
  );

  ew_fp_add32 u_add2 (
      .a_i  (hold2_q),
      .b_i  (sum1_q),
      .sum_o(sum2)
  );

  ew_fp_add32 u_add3 (
      .a_i  (hold3_q),
      .b_i  (sum2_q),
      .sum_o(sum3)
  );

  ew_fp_add32 u_add4 (
      .a_i  (hold4_q),
      .b_i  (sum3_q),
      .sum_o(page)
  );

  // Level valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q     <= 1'b0;
      valid2_q     <= 1'b0;
      valid3_q     <= 1'b0;
      page_valid_q <= 1'b0;
    end else begin
      valid1_q     <= in_valid_q && in_tok_q[0];
      valid2_q     <= valid1_q && index1_q[0];
      valid3_q     <= valid2_q && index2_q[0];
      page_valid_q <= valid3_q && index3_q;
    end
  end

  // Level data
  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      if (in_tok_q[0]) begin
        sum1_q   <= sum1;
        index1_q <= in_tok_q[3:1];
      end else begin
        hold1_q <= in_p_q;
      end
    end
    if (valid1_q) begin
      if (index1_q[0]) begin
        sum2_q   <= sum2;
        index2_q <= index1_q[2:1];
      end else begin
        hold2_q <= sum1_q;
      end
    end
    if (valid2_q) begin
      if (index2_q[0]) begin
        sum3_q   <= sum3;
        index3_q <= index2_q[1];
      end else begin
        hold3_q <= sum2_q;
      end
    end
    if (valid3_q) begin
      if (index3_q) begin
        page_q <= page;
      end else begin
        hold4_q <= sum3_q;
      end
    end
  end

  // ===========================================================================
  // Running sum
  // ===========================================================================

  logic        empty_q;
  logic [31:0] sum_q;
  logic [31:0] scaled;
  logic [31:0] scaled_q;
  logic [31:0] updated;

  // The sum restarts from +0 after reset, after every partition and at every
  // partition's first page, so the register itself needs no reset. The first
  // page's flag is needed because a page of another command can follow a cut
  // page before the cut's flush page clears the sum.
  ew_fp_rescale u_rescale (
      .x_i    ((empty_q || part_first_i) ? 32'd0 : sum_q),
      .shift_i(shift_i),
      .y_o    (scaled)
  );

  ew_fp_add32 u_add_sum (
      .a_i  (scaled_q),
      .b_i  (page_q),
      .sum_o(updated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else if (page_valid_q) begin
      empty_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q && index3_q) begin
      scaled_q <= scaled;
    end
    if (page_valid_q) begin
      sum_q <= updated;
    end
  end

  // ===========================================================================
  // Merge into the bank at the end of a partition
  // ===========================================================================

  logic        bank_add;
  logic        merge1_q;
  logic        merge2_q;
  logic        part_end_q;
  logic [31:0] bank_q;
  logic [31:0] bank_scaled;
  logic [31:0] part_scaled;
  logic [31:0] bank_scaled_q;
  logic [31:0] part_scaled_q;
  logic [31:0] merged;

  assign bank_add = part_seen_i && bank_seen_i;

  ew_fp_rescale u_rescale_bank (
      .x_i    (bank_q),
      .shift_i(bank_shift_i),
      .y_o    (bank_scaled)
  );

  ew_fp_rescale u_rescale_part (
      .x_i    (sum_q),
      .shift_i(part_shift_i),
      .y_o    (part_scaled)
  );

  ew_fp_add32 u_add_bank (
      .a_i  (bank_scaled_q),
      .b_i  (part_scaled_q),
      .sum_o(merged)
  );

  // The partition end flag is formed a cycle ahead from controls that hold
  // from the page's last token on, so it leaves a register in the cycle of the
  // last add, and the sum is in the bank register from the next cycle. A
  // partition end with no add in any row takes the running sum at once, so a
  // pass of one partition waits for no merge.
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

  always_ff @(posedge clk_i) begin
    if (page_valid_q && clear_i && part_seen_i && !bank_seen_i) begin
      bank_q <= updated;
    end
    if (merge1_q) begin
      bank_scaled_q <= bank_scaled;
      part_scaled_q <= part_scaled;
    end
    if (merge2_q && bank_add) begin
      bank_q <= merged;
    end
  end

  assign part_end_o = part_end_q;
  assign bank_sum_o = bank_q;
  assign run_sum_o  = sum_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int LEVELS = 5;
  localparam logic [3:0] LAST_TOK = '1;

  // The tree pairs tokens by position, so they must arrive in order
  logic [3:0] expect_tok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_tok_q <= '0;
    end else if (p_valid_i) begin
      expect_tok_q <= tok_i + 1'b1;
    end
  end

  a_tok_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid_i |-> (tok_i == expect_tok_q));
  a_page_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_valid_q |-> $past(
      p_valid_i && (tok_i == LAST_TOK), LEVELS
  ));
  a_page_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (p_valid_i && (tok_i == LAST_TOK)) |-> ##LEVELS page_valid_q);
  a_p_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid_i |-> !p_i[31]);
  a_first_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid3_q && index3_q && part_first_i) |=> (scaled_q == '0));
  a_merge_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (merge1_q || merge2_q) |-> !page_valid_q);

  // The flag formed a cycle ahead must match the controls of its own cycle
  a_part_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_end_q == (merge_any_i ? merge2_q : (page_valid_q && clear_i)));
  a_l_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (part_end_q && (part_seen_i || bank_seen_i)) |=> !bank_q[31]);
`endif

endmodule
