// =============================================================================
// ew_write_path.sv
// AXI4 write manager with per-command B tracking
// =============================================================================

module ew_write_path
  import ew_pkg::*;
#(
    // The write path has no build option, and CFG is kept for the common
    // parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type     wr_req_t = ew_wr_req_t,
    parameter type     done_t   = ew_done_t,
    parameter type     rec_t    = ew_rec_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Output, LSE and end requests. The saturation count is not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    wr_valid_i,
    output logic    wr_ready_o,
    input  wr_req_t wr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Append rows and append ends
    input  logic                   app_start_valid_i,
    input  logic    [EW_CMD_W-1:0] app_start_cmd_i,
    input  logic                   app_valid_i,
    output logic                   app_ready_o,
    input  wr_req_t                app_i,

    // Completion records
    input  logic       rec_valid_i,
    output logic       rec_ready_o,
    input  rec_t       rec_i,
    output logic       rec_done_o,
    output logic [1:0] rec_resp_o,

    // Finished commands
    output logic  done_valid_o,
    input  logic  done_ready_i,
    output done_t done_o,

    // AXI4 write manager
    output logic [  EW_ID_W-1:0] awid_o,
    output logic [EW_ADDR_W-1:0] awaddr_o,
    output logic [          7:0] awlen_o,
    output logic [          2:0] awsize_o,
    output logic [          1:0] awburst_o,
    output logic                 awvalid_o,
    input  logic                 awready_i,
    output logic [EW_DATA_W-1:0] wdata_o,
    output logic [EW_STRB_W-1:0] wstrb_o,
    output logic                 wlast_o,
    output logic                 wvalid_o,
    input  logic                 wready_i,
    input  logic [  EW_ID_W-1:0] bid_i,
    input  logic [          1:0] bresp_i,
    input  logic                 bvalid_i,
    output logic                 bready_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 32;  // bursts awaiting their B response
  localparam int unsigned OUT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned REC_W = 256;

  // An append data beat carries its place in row order in detail, keys before
  // values, then token, then source beat
  localparam int unsigned APP_POS_W = 7;

  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [EW_ADDR_W-1:0] addr;
    logic [1:0]           len;
  } aw_entry_t;

  typedef struct packed {
    logic [EW_DATA_W-1:0] data;
    logic [EW_STRB_W-1:0] strb;
    logic                 last;
  } w_entry_t;

  typedef struct packed {
    logic                 rec;
    logic                 app;
    logic [APP_POS_W-1:0] pos;
    logic [EW_CMD_W-1:0]  cmd;
  } b_entry_t;

  // ===========================================================================
  // Request intake
  // ===========================================================================

  logic      live_q;
  logic      burst_open_q;
  logic      app_open_q;
  logic      app_turn_q;

  logic      aw_in_ready;
  logic      w_in_ready;
  logic      b_in_ready;
  logic      burst_room;
  logic      is_end;
  logic      data_take;
  logic      end_take;
  logic      rec_take;
  logic      aw_push;
  logic      w_push;
  aw_entry_t aw_in;
  w_entry_t  w_in;
  b_entry_t  b_in;

  logic      app_valid;
  logic      app_ready;
  // An append request carries no flags, and only the low detail bits
  /* verilator lint_off UNUSEDSIGNAL */
  wr_req_t   app;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      app_is_end;
  logic      wr_first;
  logic      app_first;
  logic      app_data_take;
  logic      app_end_take;

  // Append requests pass a skid first, so app_ready_o is a flop and the
  // arbitration below never reaches the append port
  ew_skid #(
      .T(wr_req_t)
  ) u_app_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (app_valid_i),
      .in_ready_o (app_ready_o),
      .in_i       (app_i),
      .out_valid_o(app_valid),
      .out_ready_i(app_ready),
      .out_o      (app)
  );

  assign burst_room  = aw_in_ready && w_in_ready && b_in_ready;
  assign is_end      = wr_i.kind == EW_WR_END;
  assign app_is_end  = app.kind == EW_WR_APP_END;
  assign wr_first    = wr_valid_i && !is_end && wr_i.first;
  assign app_first   = app_valid && !app_is_end && app.first;

  // A record goes between bursts and ahead of the next burst's first beat, so
  // it waits only for the burst in progress.
  assign rec_ready_o = live_q && !burst_open_q && !app_open_q && burst_room;
  assign rec_take    = rec_valid_i && rec_ready_o;

  // Bursts of the two streams alternate when both wait. The output stream's
  // ready does not look at its own valid.
  always_comb begin
    if (!live_q) begin
      wr_ready_o = 1'b0;
    end else if (is_end) begin
      wr_ready_o = 1'b1;
    end else if (wr_i.first) begin
      wr_ready_o = burst_room && !rec_valid_i && !app_open_q && !(app_turn_q && app_first);
    end else begin
      wr_ready_o = w_in_ready;
    end
  end

  always_comb begin
    if (!live_q) begin
      app_ready = 1'b0;
    end else if (app_is_end) begin
      app_ready = 1'b1;
    end else if (app.first) begin
      app_ready = burst_room && !rec_valid_i && !burst_open_q && !(!app_turn_q && wr_first);
    end else begin
      app_ready = w_in_ready;
    end
  end

  assign data_take     = wr_valid_i && wr_ready_o && !is_end;
  assign end_take      = wr_valid_i && wr_ready_o && is_end;
  assign app_data_take = app_valid && app_ready && !app_is_end;
  assign app_end_take  = app_valid && app_ready && app_is_end;
  assign aw_push       = rec_take || (data_take && wr_i.first) || (app_data_take && app.first);
  assign w_push        = rec_take || data_take || app_data_take;

  // A record fills the half of the 64-byte beat that its address selects
  always_comb begin
    if (rec_take) begin
      aw_in.addr = {rec_i.addr[EW_ADDR_W-1:6], 6'd0};
      aw_in.len  = 2'd0;
      w_in.data  = rec_i.addr[5] ? {rec_i.record, REC_W'(0)} : {REC_W'(0), rec_i.record};
      w_in.strb  = rec_i.addr[5] ? {32'hFFFF_FFFF, 32'd0} : {32'd0, 32'hFFFF_FFFF};
      w_in.last  = 1'b1;
      b_in.rec   = 1'b1;
      b_in.app   = 1'b0;
      b_in.pos   = '0;
      b_in.cmd   = '0;
    end else if (app_data_take) begin
      aw_in.addr = app.addr;
      aw_in.len  = app.len;
      w_in.data  = app.data;
      w_in.strb  = app.strb;
      w_in.last  = app.last;
      b_in.rec   = 1'b0;
      b_in.app   = 1'b1;
      b_in.pos   = app.detail[APP_POS_W-1:0];
      b_in.cmd   = app.cmd;
    end else begin
      aw_in.addr = wr_i.addr;
      aw_in.len  = wr_i.len;
      w_in.data  = wr_i.data;
      w_in.strb  = wr_i.strb;
      w_in.last  = wr_i.last;
      b_in.rec   = 1'b0;
      b_in.app   = 1'b0;
      b_in.pos   = '0;
      b_in.cmd   = wr_i.cmd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      burst_open_q <= 1'b0;
      app_open_q   <= 1'b0;
      app_turn_q   <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (data_take) begin
        burst_open_q <= !wr_i.last;
      end
      if (app_data_take) begin
        app_open_q <= !app.last;
      end
      if (data_take && wr_i.first) begin
        app_turn_q <= 1'b1;
      end else if (app_data_take && app.first) begin
        app_turn_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // AW, W and B attribution queues
  // ===========================================================================

  aw_entry_t                          aw_out;
  w_entry_t                           w_out;
  logic      [$clog2(AW_DEPTH+1)-1:0] aw_count;
  logic      [ $clog2(W_DEPTH+1)-1:0] w_count;
  logic      [ $clog2(B_DEPTH+1)-1:0] b_count;
  b_entry_t                           b_out;
  logic                               b_out_valid;
  logic                               b_take;

  ew_fifo #(
      .T    (aw_entry_t),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_i       (aw_in),
      .out_valid_o(awvalid_o),
      .out_ready_i(awready_i),
      .out_o      (aw_out),
      .count_o    (aw_count)
  );

  ew_fifo #(
      .T    (w_entry_t),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_push),
      .in_ready_o (w_in_ready),
      .in_i       (w_in),
      .out_valid_o(wvalid_o),
      .out_ready_i(wready_i),
      .out_o      (w_out),
      .count_o    (w_count)
  );

  // One entry per AW in issue order. With a single AWID the B responses come
  // back in the same order.
  ew_fifo #(
      .T    (b_entry_t),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (b_in_ready),
      .in_i       (b_in),
      .out_valid_o(b_out_valid),
      .out_ready_i(b_take),
      .out_o      (b_out),
      .count_o    (b_count)
  );

  assign awid_o    = '0;
  assign awaddr_o  = aw_out.addr;
  assign awlen_o   = 8'(aw_out.len);
  assign awsize_o  = SIZE_64B;
  assign awburst_o = BURST_INCR;
  assign wdata_o   = w_out.data;
  assign wstrb_o   = w_out.strb;
  assign wlast_o   = w_out.last;
  assign bready_o  = live_q;
  assign b_take    = bvalid_i && bready_o;

  // ===========================================================================
  // Per-command tracking
  // ===========================================================================

  logic       [   SLOTS-1:0][    OUT_W-1:0] out_q;
  logic       [   SLOTS-1:0]                out_err_q;
  logic       [   SLOTS-1:0][          1:0] out_err_resp_q;
  logic       [   SLOTS-1:0]                app_err_q;
  logic       [   SLOTS-1:0][          1:0] app_err_resp_q;
  logic       [   SLOTS-1:0][APP_POS_W-1:0] app_err_pos_q;
  logic       [   SLOTS-1:0]                end_q;
  ew_status_e [   SLOTS-1:0]                end_status_q;
  logic       [   SLOTS-1:0][         31:0] end_detail_q;
  logic       [   SLOTS-1:0][          7:0] end_flags_q;
  logic       [   SLOTS-1:0]                app_pend_q;
  logic       [   SLOTS-1:0]                app_seen_q;
  ew_status_e [   SLOTS-1:0]                app_status_q;
  logic       [   SLOTS-1:0][         31:0] app_detail_q;
  logic       [   SLOTS-1:0][         31:0] app_sat_q;
  logic       [   SLOTS-1:0]                app_sat_any_q;

  logic       [   SLOTS-1:0]                became_ready;
  logic                                     finish;
  logic       [EW_CMD_W-1:0]                finish_slot;
  logic                                     done_valid_q;
  done_t                                    done_q;
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic             burst_start;
    logic             burst_done;
    logic             out_fail;
    logic             app_fail;
    logic             end_here;
    logic             app_start;
    logic             app_end;
    logic             app_pend_next;
    logic [OUT_W-1:0] out_next;
    logic             ready_now;
    logic             ready_next;

    assign burst_start = (data_take && wr_i.first && (wr_i.cmd == EW_CMD_W'(s)))
                         || (app_data_take && app.first && (app.cmd == EW_CMD_W'(s)));
    assign burst_done = b_take && !b_out.rec && (b_out.cmd == EW_CMD_W'(s));
    assign out_fail = burst_done && !b_out.app && bresp_i[1];
    assign app_fail = burst_done && b_out.app && bresp_i[1];
    assign end_here = end_take && (wr_i.cmd == EW_CMD_W'(s));
    assign app_start = app_start_valid_i && (app_start_cmd_i == EW_CMD_W'(s));
    assign app_end = app_end_take && (app.cmd == EW_CMD_W'(s));
    assign app_pend_next = (app_pend_q[s] || app_start) && !app_end;
    assign out_next = out_q[s] + OUT_W'(burst_start) - OUT_W'(burst_done);

    // Ready once the END and the APP_END are in and the last B has returned,
    // whichever is latest
    assign ready_now = end_q[s] && !app_pend_q[s] && (out_q[s] == '0);
    assign ready_next = (end_q[s] || end_here) && !app_pend_next && (out_next == '0);
    assign became_ready[s] = ready_next && !ready_now;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_q[s]          <= '0;
        out_err_q[s]      <= 1'b0;
        out_err_resp_q[s] <= EW_RESP_OKAY;
        app_err_q[s]      <= 1'b0;
        app_err_resp_q[s] <= EW_RESP_OKAY;
        app_err_pos_q[s]  <= '0;
        end_q[s]          <= 1'b0;
        app_pend_q[s]     <= 1'b0;
        app_seen_q[s]     <= 1'b0;
      end else begin
        out_q[s]      <= out_next;
        app_pend_q[s] <= app_pend_next;

        // Output and LSE failures keep the first in issue order. Append
        // failures keep the earliest row, because the append writer sends
        // its beats in the order the source reads return.
        if (finish && (finish_slot == EW_CMD_W'(s))) begin
          out_err_q[s] <= 1'b0;
        end else if (out_fail && !out_err_q[s]) begin
          out_err_q[s]      <= 1'b1;
          out_err_resp_q[s] <= bresp_i;
        end

        if (finish && (finish_slot == EW_CMD_W'(s))) begin
          app_err_q[s] <= 1'b0;
        end else if (app_fail && (!app_err_q[s] || (b_out.pos < app_err_pos_q[s]))) begin
          app_err_q[s]      <= 1'b1;
          app_err_resp_q[s] <= bresp_i;
          app_err_pos_q[s]  <= b_out.pos;
        end

        if (finish && (finish_slot == EW_CMD_W'(s))) begin
          end_q[s] <= 1'b0;
        end else if (end_here) begin
          end_q[s] <= 1'b1;
        end

        if (finish && (finish_slot == EW_CMD_W'(s))) begin
          app_seen_q[s] <= 1'b0;
        end else if (app_end) begin
          app_seen_q[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (end_here) begin
        end_status_q[s] <= wr_i.status;
        end_detail_q[s] <= wr_i.detail;
        end_flags_q[s]  <= wr_i.flags;
      end
      if (app_end) begin
        app_status_q[s]  <= app.status;
        app_detail_q[s]  <= app.detail;
        app_sat_q[s]     <= app.sat_count;
        app_sat_any_q[s] <= app.sat_count != '0;
      end
    end
  end

  // ===========================================================================
  // Done
  // ===========================================================================

  // Commands leave in the order they became ready, and the lower slot first
  // when several become ready in the same cycle. At most three do, one by its
  // END, one by its APP_END and one by its last B.
  localparam int unsigned ORDER_CNT_W = $clog2(SLOTS + 1);

  logic [      SLOTS-1:0][EW_CMD_W-1:0] order_q;
  logic [      SLOTS-1:0][EW_CMD_W-1:0] order_next;
  logic [ORDER_CNT_W-1:0]               order_cnt_q;
  logic [ORDER_CNT_W-1:0]               order_cnt_next;

  assign finish      = (order_cnt_q != '0) && (!done_valid_q || done_ready_i);
  assign finish_slot = order_q[0];

  always_comb begin
    order_next     = order_q;
    order_cnt_next = order_cnt_q;
    if (finish) begin
      order_next     = {EW_CMD_W'(0), order_q[SLOTS-1:1]};
      order_cnt_next = order_cnt_q - 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (became_ready[s]) begin
        order_next[order_cnt_next[ORDER_CNT_W-2:0]] = EW_CMD_W'(s);
        order_cnt_next = order_cnt_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_cnt_q <= '0;
    end else begin
      order_cnt_q <= order_cnt_next;
    end
  end

  always_ff @(posedge clk_i) begin
    order_q <= order_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else if (finish) begin
      done_valid_q <= 1'b1;
    end else if (done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  // A failed append wins and reports no flags. Otherwise a read-side error
  // from the END wins over a write error, and a failed append write over a
  // failed output or LSE write.
  done_t done_next;

  always_comb begin
    done_next     = '0;
    done_next.cmd = finish_slot;
    if (app_seen_q[finish_slot] && (app_status_q[finish_slot] != EW_ST_OK)) begin
      done_next.status = app_status_q[finish_slot];
      done_next.detail = app_detail_q[finish_slot];
    end else begin
      done_next.flags = end_flags_q[finish_slot];
      if (app_seen_q[finish_slot]) begin
        done_next.flags[EW_CF_SATURATED] = end_flags_q[finish_slot][EW_CF_SATURATED]
            || app_sat_any_q[finish_slot];
        done_next.sat_count = app_sat_q[finish_slot];
      end
      if (end_status_q[finish_slot] != EW_ST_OK) begin
        done_next.status = end_status_q[finish_slot];
        done_next.detail = end_detail_q[finish_slot];
      end else if (app_err_q[finish_slot]) begin
        done_next.status = EW_ST_WRERR;
        done_next.detail = 32'(app_err_resp_q[finish_slot]);
      end else if (out_err_q[finish_slot]) begin
        done_next.status = EW_ST_WRERR;
        done_next.detail = 32'(out_err_resp_q[finish_slot]);
      end else begin
        done_next.status = EW_ST_OK;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      done_q <= done_next;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  // ===========================================================================
  // Record responses
  // ===========================================================================

  logic       rec_done_q;
  logic [1:0] rec_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_done_q <= 1'b0;
      rec_resp_q <= EW_RESP_OKAY;
    end else begin
      rec_done_q <= b_take && b_out.rec;
      if (b_take && b_out.rec) begin
        rec_resp_q <= bresp_i;
      end
    end
  end

  assign rec_done_o = rec_done_q;
  assign rec_resp_o = rec_resp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awvalid_o && !awready_i) |=> (awvalid_o && $stable(
      awaddr_o
  ) && $stable(
      awlen_o
  )));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wvalid_o && !wready_i) |=> (wvalid_o && $stable(
      wdata_o
  ) && $stable(
      wstrb_o
  ) && $stable(
      wlast_o
  )));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> b_out_valid);
  a_bid_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> (bid_i == '0));
  a_burst_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (data_take |-> (wr_i.first == !burst_open_q)));
  a_no_end_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_take |-> !burst_open_q);
  a_one_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_take |-> !end_q[wr_i.cmd]);
  a_no_data_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_take |-> !end_q[wr_i.cmd]);
  a_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_q[0] + out_q[1] + out_q[2] + out_q[3]) <= OUT_W'(b_count));
  a_aw_leads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(aw_count) <= AW_DEPTH) && (32'(w_count) <= W_DEPTH));
  a_burst_256 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (data_take && wr_i.first) |-> ((8'(wr_i.addr[7:6]) + 8'(wr_i.len)) < 8'd4));
  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_cnt_q <= ORDER_CNT_W'(SLOTS));
  a_done_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid_o && !done_ready_i) |=> (done_valid_o && $stable(
      done_o
  )));
  a_reset_quiet :
  assert property (@(posedge clk_i)
    !rst_ni |=> rst_ni || (!awvalid_o && !wvalid_o && !bready_o && !wr_ready_o && !rec_ready_o
                && !app_ready_o && !done_valid_o && !rec_done_o));

  // Append stream
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rec_take, data_take, app_data_take}
  ));
  a_wr_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> (wr_i.kind != EW_WR_APP_END));
  a_app_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_valid |-> (app.kind != EW_WR_END));
  a_app_burst_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (app_data_take |-> (app.first == !app_open_q)));
  a_app_burst_256 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (app_data_take && app.first) |-> ((8'(app.addr[7:6]) + 8'(app.len)) < 8'd4));
  a_app_end_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_end_take |-> !app_open_q);
  a_app_start_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    app_start_valid_i |-> !app_pend_q[app_start_cmd_i]);
  a_app_start_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_start_valid_i |-> !end_q[app_start_cmd_i]);
  a_app_end_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_end_take |-> app_pend_q[app.cmd]);
  a_app_data_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_data_take |-> app_pend_q[app.cmd]);
  a_done_after_append :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> !app_pend_q[finish_slot]);
  a_done_out_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> !app_pend_q[done_o.cmd]);
`endif

endmodule
