// =============================================================================
// ew_fifo.sv
// Synchronous FIFO with registered storage
// =============================================================================

module ew_fifo #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_o,

    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  T                 mem_q    [DEPTH];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;

  logic             push;
  logic             pop;
  logic             live_q;

  // Input ready comes from this flop, so nothing is taken in reset or in the
  // first cycle after it
  assign in_ready_o  = live_q && (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_o       = mem_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      live_q <= 1'b1;
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CNT_W'(DEPTH));
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == CNT_W'(DEPTH)) |-> !push);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !out_ready_i) |=> out_valid_o);
  a_reset_closed :
  assert property (@(posedge clk_i) !rst_ni |=> rst_ni || (!in_ready_o && !out_valid_o));
  a_pointer_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == '0) || (count_q == CNT_W'(DEPTH)) || (rd_ptr_q != wr_ptr_q));
`endif

endmodule
