// =============================================================================
// ew_fifo_fv.sv
// Formal wrapper and properties for ew_fifo
// =============================================================================

module ew_fifo_fv #(
    parameter int unsigned DEPTH = 2
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input logic [3:0] in_i,
    input logic       out_ready_i,
    input logic       mark_i
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [3:0] data_t;

  logic             in_ready;
  logic             out_valid;
  data_t            out;
  logic [CNT_W-1:0] count;

  ew_fifo #(
      .T    (data_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out),
      .count_o    (count)
  );

  // ===========================================================================
  // Reset and history
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  logic             push;
  logic             pop;
  logic             live_q;
  logic             push_q;
  logic             pop_q;
  logic             hold_q;
  logic [CNT_W-1:0] count_q;
  data_t            out_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    push_q  <= push;
    pop_q   <= pop;
    hold_q  <= out_valid && !out_ready_i;
    count_q <= count;
    out_q   <= out;
  end

  // ===========================================================================
  // Marked entry
  // ===========================================================================

  // One pushed entry, picked by mark_i, is followed to the output. ahead
  // counts the entries in front of it.
  logic             track_q;
  data_t            track_data_q;
  logic [CNT_W-1:0] track_ahead_q;
  logic             track_out;

  assign track_out = track_q && pop && (track_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      track_ahead_q <= '0;
    end else if (!track_q) begin
      if (push && mark_i) begin
        track_q       <= 1'b1;
        track_ahead_q <= count - CNT_W'(pop);
      end
    end else if (pop) begin
      if (track_ahead_q == '0) begin
        track_q <= 1'b0;
      end else begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!track_q && push && mark_i) begin
      track_data_q <= in_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (!out_valid && !in_ready && (count == '0));
    end else begin
      f_count_bound : assert (count <= CNT_W'(DEPTH));
      f_ready_full  : assert (in_ready == (live_q && (count != CNT_W'(DEPTH))));
      f_valid_empty : assert (out_valid == (count != '0));
      f_track_held  : assert (!track_q || (track_ahead_q < count));
      f_track_order : assert (!track_out || (out == track_data_q));
      if (live_q) begin
        f_count_step : assert (count == count_q + CNT_W'(push_q) - CNT_W'(pop_q));
        f_out_hold   : assert (!hold_q || (out_valid && (out == out_q)));
      end
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !out_valid && !in_ready && (count == '0));
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= CNT_W'(DEPTH));
  a_ready_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready == (live_q && (count != CNT_W'(DEPTH))));
  a_valid_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (count != '0));
  a_track_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_q |-> track_ahead_q < count);
  a_track_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_out |-> out == track_data_q);
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q |-> count == $past(count) + CNT_W'($past(push)) - CNT_W'($past(pop)));
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid && !out_ready_i) |=> out_valid && $stable(out));
`endif

endmodule
