// =============================================================================
// ew_query_mask.sv
// Visibility of one page's tokens for every row
// =============================================================================

module ew_query_mask
  import ew_pkg::*;
(
  // Clock of the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                                  clk_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic [EW_LPAGE_W-1:0]                 lpage_i,
  input  logic [EW_LEN_W-1:0]                   len_i,        // L
  input  logic [EW_LEN_W-5:0]                   new_page_i,   // page of position L - T
  input  logic [EW_LEN_W-5:0]                   new_next_i,   // the page after it
  input  logic [3:0]                            rows_i,
  input  logic [EW_ROWS-1:0][EW_LEN_W-1:0]      window_lo_i,  // first visible position
  input  logic [EW_ROWS-1:0][EW_TOKENS-1:0]     new_first_i,  // tree bits of page (L - T) / 16
  input  logic [EW_ROWS-1:0][EW_TOKENS-1:0]     new_second_i, // tree bits of the page after it
  output logic [EW_ROWS-1:0][EW_TOKENS-1:0]     mask_o
);

  localparam int PAGE_W = EW_LEN_W - 4;

  logic [PAGE_W-1:0]         page;
  logic [EW_TOKENS-1:0]      tail;
  logic [EW_TOKENS-1:0]      tree_bits [EW_ROWS];
  logic [EW_TOKENS-1:0]      window_bits [EW_ROWS];

  assign page = PAGE_W'(lpage_i);

  // Thermometer of the positions of one page at or above a bound
  function automatic logic [EW_TOKENS-1:0] at_or_above(input logic [PAGE_W-1:0] page_no,
                                                       input logic [EW_LEN_W-1:0] bound);
    logic [EW_TOKENS-1:0] bits;
    for (int t = 0; t < EW_TOKENS; t++) begin
      bits[t] = (page_no > bound[EW_LEN_W-1:4])
             || ((page_no == bound[EW_LEN_W-1:4]) && (4'(t) >= bound[3:0]));
    end
    return bits;
  endfunction

  // Tail
  assign tail = ~at_or_above(page, len_i);

  // Window and tree bits per row
  always_comb begin
    for (int row = 0; row < EW_ROWS; row++) begin
      window_bits[row] = at_or_above(page, window_lo_i[row]);
      if (page < new_page_i) begin
        tree_bits[row] = '1;
      end else if (page == new_page_i) begin
        tree_bits[row] = new_first_i[row];
      end else if (page == new_next_i) begin
        tree_bits[row] = new_second_i[row];
      end else begin
        tree_bits[row] = '0;
      end
      mask_o[row] = (4'(row) < rows_i) ? (tail & window_bits[row] & tree_bits[row]) : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Rows beyond the pass, the tail and the window start stay hidden
  for (genvar row = 0; row < EW_ROWS; row++) begin : g_check
    for (genvar t = 0; t < EW_TOKENS; t++) begin : g_token
      logic [EW_LEN_W-1:0] position;

      assign position = {page, 4'(t)};

      a_row_live : assert property (@(posedge clk_i)
        mask_o[row][t] |-> (4'(row) < rows_i));

      a_before_tail : assert property (@(posedge clk_i)
        mask_o[row][t] |-> (position < len_i));

      a_in_window : assert property (@(posedge clk_i)
        mask_o[row][t] |-> (position >= window_lo_i[row]));
    end
  end
`endif

endmodule
