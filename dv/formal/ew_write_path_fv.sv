// =============================================================================
// ew_write_path_fv.sv
// Formal wrapper and completion properties for ew_write_path
// =============================================================================

module ew_write_path_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       wr_valid_i,
    input ew_wr_req_t wr_i,

    input logic                app_start_valid_i,
    input logic [EW_CMD_W-1:0] app_start_cmd_i,
    input logic                app_valid_i,
    input ew_wr_req_t          app_i,

    input logic    rec_valid_i,
    input ew_rec_t rec_i,

    input logic done_ready_i,

    input logic       awready_i,
    input logic       wready_i,
    input logic [1:0] bresp_i,
    input logic       bvalid_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned PEND = 8;  // bursts awaiting B in the reference
  localparam int unsigned PEND_W = $clog2(PEND + 1);
  localparam int unsigned OUT_W = 6;

  // ===========================================================================
  // Write path under test
  // ===========================================================================

  logic                 wr_ready;
  logic                 app_ready;
  logic                 rec_ready;
  logic                 rec_done;
  logic [          1:0] rec_resp;
  logic                 done_valid;
  ew_done_t             done;
  logic [  EW_ID_W-1:0] awid;
  logic [EW_ADDR_W-1:0] awaddr;
  logic [          7:0] awlen;
  logic [          2:0] awsize;
  logic [          1:0] awburst;
  logic                 awvalid;
  logic [EW_DATA_W-1:0] wdata;
  logic [EW_STRB_W-1:0] wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 bready;

  ew_write_path #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid_i),
      .wr_ready_o       (wr_ready),
      .wr_i             (wr_i),
      .app_start_valid_i(app_start_valid_i),
      .app_start_cmd_i  (app_start_cmd_i),
      .app_valid_i      (app_valid_i),
      .app_ready_o      (app_ready),
      .app_i            (app_i),
      .rec_valid_i      (rec_valid_i),
      .rec_ready_o      (rec_ready),
      .rec_i            (rec_i),
      .rec_done_o       (rec_done),
      .rec_resp_o       (rec_resp),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready_i),
      .done_o           (done),
      .awid_o           (awid),
      .awaddr_o         (awaddr),
      .awlen_o          (awlen),
      .awsize_o         (awsize),
      .awburst_o        (awburst),
      .awvalid_o        (awvalid),
      .awready_i        (awready_i),
      .wdata_o          (wdata),
      .wstrb_o          (wstrb),
      .wlast_o          (wlast),
      .wvalid_o         (wvalid),
      .wready_i         (wready_i),
      .bid_i            ('0),
      .bresp_i          (bresp_i),
      .bvalid_i         (bvalid_i),
      .bready_o         (bready)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  logic       live_q;
  logic       wr_wait_q;
  logic       app_wait_q;
  logic       rec_wait_q;
  ew_wr_req_t wr_q;
  ew_wr_req_t app_q;
  ew_rec_t    rec_q;
  logic       wr_take;
  logic       app_take;
  logic       rec_take;
  logic       aw_take;
  logic       w_take;
  logic       b_take;

  assign wr_take  = wr_valid_i && wr_ready;
  assign app_take = app_valid_i && app_ready;
  assign rec_take = rec_valid_i && rec_ready;
  assign aw_take  = awvalid && awready_i;
  assign w_take   = wvalid && wready_i;
  assign b_take   = bvalid_i && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      wr_wait_q  <= 1'b0;
      app_wait_q <= 1'b0;
      rec_wait_q <= 1'b0;
    end else begin
      live_q     <= 1'b1;
      wr_wait_q  <= wr_valid_i && !wr_ready;
      app_wait_q <= app_valid_i && !app_ready;
      rec_wait_q <= rec_valid_i && !rec_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_q  <= wr_i;
    app_q <= app_i;
    rec_q <= rec_i;
  end

  // ===========================================================================
  // Reference commands and bursts
  // ===========================================================================

  // Every beat names its owner in its low data bits (slot, append flag) with
  // all strobes set, and a record has half its strobes, so the W channel tells
  // whose burst is next to be answered. B answers bursts in W order.
  typedef enum logic {
    CMD_OPEN,
    CMD_ENDED
  } cmd_e;

  typedef struct packed {
    logic                rec;
    logic [EW_CMD_W-1:0] cmd;
  } owner_t;

  cmd_e   [SLOTS-1:0]             cmd_q;
  logic   [SLOTS-1:0]             app_open_q;
  logic   [SLOTS-1:0]             app_started_q;
  logic   [SLOTS-1:0][OUT_W-1:0]  out_q;
  owner_t [ PEND-1:0]             pend_q;
  logic   [PEND_W-1:0]            pend_count_q;
  logic   [OUT_W-1:0]             aw_out_q;
  owner_t                         w_owner;
  owner_t                         b_owner;
  logic                           wr_open_q;
  logic                           app_burst_q;
  logic   [          1:0]         wr_left_q;
  logic   [          1:0]         app_left_q;
  logic   [EW_CMD_W-1:0]          wr_cmd_q;
  logic   [EW_CMD_W-1:0]          app_cmd_q;

  assign w_owner.rec = wstrb != '1;
  assign w_owner.cmd = wdata[EW_CMD_W-1:0];
  assign b_owner     = pend_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q         <= {SLOTS{CMD_OPEN}};
      app_open_q    <= '0;
      app_started_q <= '0;
      out_q         <= '0;
      pend_count_q  <= '0;
      aw_out_q      <= '0;
      wr_open_q     <= 1'b0;
      app_burst_q   <= 1'b0;
      wr_left_q     <= '0;
      app_left_q    <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (wr_take && (wr_i.kind == EW_WR_END) && (wr_i.cmd == EW_CMD_W'(s))) begin
          cmd_q[s] <= CMD_ENDED;
        end else if (done_valid && done_ready_i && (done.cmd == EW_CMD_W'(s))) begin
          cmd_q[s] <= CMD_OPEN;
        end
        if (done_valid && done_ready_i && (done.cmd == EW_CMD_W'(s))) begin
          app_started_q[s] <= 1'b0;
        end else if (app_start_valid_i && (app_start_cmd_i == EW_CMD_W'(s))) begin
          app_open_q[s]    <= 1'b1;
          app_started_q[s] <= 1'b1;
        end else if (app_take && (app_i.kind == EW_WR_APP_END) && (app_i.cmd == EW_CMD_W'(s))) begin
          app_open_q[s] <= 1'b0;
        end
        out_q[s] <= out_q[s]
                    + OUT_W'(wr_take && (wr_i.kind == EW_WR_DATA) && wr_i.first &&
                             (wr_i.cmd == EW_CMD_W'(s)))
                    + OUT_W'(app_take && (app_i.kind == EW_WR_DATA) && app_i.first &&
                             (app_i.cmd == EW_CMD_W'(s)))
                    - OUT_W'(b_take && !b_owner.rec && (b_owner.cmd == EW_CMD_W'(s)));
      end

      aw_out_q <= aw_out_q + OUT_W'(aw_take) - OUT_W'(b_take);

      // Bursts waiting for B, in W order
      if (w_take && wlast && b_take) begin
        for (int i = 0; i < int'(PEND) - 1; i++) begin
          pend_q[i] <= pend_q[i+1];
        end
        pend_q[pend_count_q-PEND_W'(1)] <= w_owner;
      end else if (w_take && wlast) begin
        pend_q[pend_count_q] <= w_owner;
        pend_count_q         <= pend_count_q + PEND_W'(1);
      end else if (b_take) begin
        for (int i = 0; i < int'(PEND) - 1; i++) begin
          pend_q[i] <= pend_q[i+1];
        end
        pend_count_q <= pend_count_q - PEND_W'(1);
      end

      // Burst framing of the two request streams
      if (wr_take && (wr_i.kind == EW_WR_DATA)) begin
        wr_open_q <= !wr_i.last;
        wr_left_q <= wr_i.first ? wr_i.len - 2'd1 : wr_left_q - 2'd1;
      end
      if (app_take && (app_i.kind == EW_WR_DATA)) begin
        app_burst_q <= !app_i.last;
        app_left_q  <= app_i.first ? app_i.len - 2'd1 : app_left_q - 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take && wr_i.first) begin
      wr_cmd_q <= wr_i.cmd;
    end
    if (app_take && app_i.first) begin
      app_cmd_q <= app_i.cmd;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Each stream sends whole bursts of len + 1 beats within 256 bytes, then one
  // END (or APP_END) per command after its last burst. A slot's next command
  // starts after its done. A B response comes only for a burst whose last W
  // beat and AW have gone out, and at most PEND bursts wait for theirs.
  logic wr_legal;
  logic app_legal;
  logic rec_legal;
  logic b_legal;
  logic w_legal;

  function automatic logic beat_ok(input ew_wr_req_t req, input logic open,
                                   input logic [1:0] left);
    logic ok;
    ok = (req.strb == '1) && (req.data[EW_CMD_W-1:0] == req.cmd) &&
         ((8'(req.addr[7:6]) + 8'(req.len)) < 8'd4);
    if (open) begin
      ok = ok && !req.first && (req.last == (left == '0));
    end else begin
      ok = ok && req.first && (req.last == (req.len == '0));
    end
    return ok;
  endfunction

  assign wr_legal = (!(live_q && wr_wait_q) || (wr_valid_i && (wr_i == wr_q))) &&
                    (!wr_valid_i || (cmd_q[wr_i.cmd] == CMD_OPEN)) &&
                    (!wr_valid_i || (wr_i.kind == EW_WR_DATA) || (wr_i.kind == EW_WR_END)) &&
                    (!wr_valid_i || (wr_i.kind != EW_WR_DATA) || beat_ok(wr_i, wr_open_q, wr_left_q)) &&
                    (!wr_valid_i || (wr_i.kind != EW_WR_END) || !wr_open_q) &&
                    (!(wr_valid_i && wr_open_q) ||
                     ((wr_i.kind == EW_WR_DATA) && (wr_i.cmd == wr_cmd_q)));

  assign app_legal = (!(live_q && app_wait_q) || (app_valid_i && (app_i == app_q))) &&
                     (!app_valid_i || (app_open_q[app_i.cmd] &&
                                       ((app_i.kind == EW_WR_DATA) ||
                                        (app_i.kind == EW_WR_APP_END)))) &&
                     (!app_valid_i || (app_i.kind != EW_WR_DATA) ||
                      beat_ok(app_i, app_burst_q, app_left_q)) &&
                     (!app_valid_i || (app_i.kind != EW_WR_APP_END) || !app_burst_q) &&
                     (!app_start_valid_i || ((cmd_q[app_start_cmd_i] == CMD_OPEN) &&
                                             !app_started_q[app_start_cmd_i])) &&
                     !(app_start_valid_i && app_valid_i && (app_i.cmd == app_start_cmd_i)) &&
                     (!(app_valid_i && app_burst_q) ||
                      ((app_i.kind == EW_WR_DATA) && (app_i.cmd == app_cmd_q)));

  assign rec_legal = !(live_q && rec_wait_q) || (rec_valid_i && (rec_i == rec_q));
  assign b_legal   = !bvalid_i || ((pend_count_q != '0) && (aw_out_q != '0));
  assign w_legal   = !(w_take && wlast && !b_take) || (32'(pend_count_q) < PEND);

`ifdef FORMAL
  always_comb begin
    m_wr_legal  : assume (wr_legal);
    m_app_legal : assume (app_legal);
    m_rec_legal : assume (rec_legal);
    m_b_legal   : assume (b_legal);
    m_w_legal   : assume (w_legal);
  end
`else
  m_wr_legal  : assume property (@(posedge clk_i) wr_legal);
  m_app_legal : assume property (@(posedge clk_i) app_legal);
  m_rec_legal : assume property (@(posedge clk_i) rec_legal);
  m_b_legal   : assume property (@(posedge clk_i) b_legal);
  m_w_legal   : assume property (@(posedge clk_i) w_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A done names a command that has sent its END, has closed any append it
  // started, and has every burst answered, and it is given exactly once
  logic done_after_b;
  logic done_once;
  logic rec_once;
  logic reset_quiet;
  logic rec_done_q;

  // The order queue holds only commands that are ready (END and APP_END
  // taken, every burst answered) and not yet given as done, less the one
  // waiting in the done register. An APP_END waits in the append skid, so
  // the queue can hold fewer.
  localparam int unsigned ORDER_W = $clog2(SLOTS + 1);

  logic [ORDER_W-1:0] ready_count;
  logic [ORDER_W-1:0] order_count;
  logic               order_exact;
  logic               order_bound;

  always_comb begin
    ready_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      ready_count = ready_count + ORDER_W'((cmd_q[s] == CMD_ENDED) && !app_open_q[s]
                                           && (out_q[s] == '0));
    end
  end

  assign order_count = u_dut.order_cnt_q;
  assign order_exact = order_count + ORDER_W'(done_valid) <= ready_count;
  assign order_bound = 32'(order_count) <= SLOTS;

  assign done_after_b = !done_valid || ((out_q[done.cmd] == '0) && !app_open_q[done.cmd]);
  assign done_once    = !done_valid || (cmd_q[done.cmd] == CMD_ENDED);
  assign reset_quiet  = !awvalid && !wvalid && !bready && !wr_ready && !rec_ready && !done_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_done_q <= 1'b0;
    end else begin
      rec_done_q <= b_take && b_owner.rec;
    end
  end

  assign rec_once = rec_done == rec_done_q;

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_done_after_b : assert (done_after_b);
      f_done_once    : assert (done_once);
      f_rec_once     : assert (rec_once);
      f_order_exact  : assert (order_exact);
      f_order_bound  : assert (order_bound);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_done_append : cover (done_valid && app_started_q[done.cmd]);
      c_done_error  : cover (done_valid && (done.status == EW_ST_WRERR));
      c_rec_done    : cover (rec_done);
      c_order_full  : cover (32'(order_count) == SLOTS - 1);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_done_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_after_b);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_once);
  a_rec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_once);
  a_order_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_exact);
  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_bound);
`endif

  // ===========================================================================
  // Strengthening for the induction
  // ===========================================================================

  // Bursts in attribution order: answered next are those whose last beat has
  // left W, then those still in the W FIFO, then the one open at the input
  localparam int unsigned B_DEPTH = 32;

  typedef struct packed {
    logic                rec;
    logic                app;
    logic [6:0]          pos;
    logic [EW_CMD_W-1:0] cmd;
  } b_ent_t;

  typedef struct packed {
    logic [EW_DATA_W-1:0] data;
    logic [EW_STRB_W-1:0] strb;
    logic                 last;
  } w_ent_t;

  logic       [5:0]       b_count;
  logic       [4:0]       b_rd;
  b_ent_t     [B_DEPTH-1:0] b_mem;
  logic       [1:0]       w_count;
  w_ent_t     [1:0]       w_mem;
  logic                   w_rd;
  logic       [2:0]       aw_count;
  ew_wr_req_t [1:0]       skid_ent;
  logic       [1:0]       skid_valid;
  logic                   burst_open;
  logic                   input_open;
  logic                   fifo_ok;
  logic                   burst_ok;
  logic                   slot_ok;
  logic                   order_ok;

  assign b_count     = u_dut.u_b_fifo.count_q;
  assign b_rd        = u_dut.u_b_fifo.rd_ptr_q;
  assign w_count     = u_dut.u_w_fifo.count_q;
  assign w_rd        = u_dut.u_w_fifo.rd_ptr_q;
  assign aw_count    = u_dut.u_aw_fifo.count_q;
  assign skid_ent[0] = u_dut.u_app_skid.main_q;
  assign skid_ent[1] = u_dut.u_app_skid.skid_q;
  assign skid_valid  = {u_dut.u_app_skid.skid_valid_q, u_dut.u_app_skid.main_valid_q};
  assign burst_open  = u_dut.burst_open_q;
  assign input_open  = u_dut.burst_open_q || u_dut.app_open_q;

  for (genvar i = 0; i < int'(B_DEPTH); i++) begin : g_b_mem
    assign b_mem[i] = b_ent_t'(u_dut.u_b_fifo.mem_q[i]);
  end

  for (genvar j = 0; j < 2; j++) begin : g_w_mem
    assign w_mem[j] = w_ent_t'(u_dut.u_w_fifo.mem_q[j]);
  end

  function automatic b_ent_t b_at(input b_ent_t [B_DEPTH-1:0] mem, input logic [4:0] rd,
                                  input logic [5:0] index);
    return mem[rd+index[4:0]];
  endfunction

  assign fifo_ok = (b_count <= 6'd32) && (u_dut.u_b_fifo.wr_ptr_q == b_rd + b_count[4:0])
                && (w_count <= 2'd2) && (u_dut.u_w_fifo.wr_ptr_q == (w_rd ^ w_count[0]))
                && (aw_count <= 3'd4)
                && (u_dut.u_aw_fifo.wr_ptr_q == u_dut.u_aw_fifo.rd_ptr_q + aw_count[1:0])
                && (!skid_valid[1] || skid_valid[0])
                && (32'(pend_count_q) <= PEND)
                && (OUT_W'(b_count) == OUT_W'(aw_count) + aw_out_q);

  // Every burst's owner matches its attribution entry
  always_comb begin
    logic [5:0] index;
    logic       app_after;
    burst_ok = !(u_dut.burst_open_q && u_dut.app_open_q) && (wr_open_q == u_dut.burst_open_q);
    for (int i = 0; i < int'(PEND); i++) begin
      if ((PEND_W'(i) < pend_count_q)
          && ((pend_q[i].rec != b_at(b_mem, b_rd, 6'(i)).rec)
              || (!pend_q[i].rec && (pend_q[i].cmd != b_at(b_mem, b_rd, 6'(i)).cmd)))) begin
        burst_ok = 1'b0;
      end
    end
    index = 6'(pend_count_q);
    for (int j = 0; j < 2; j++) begin
      w_ent_t entry;
      entry = w_mem[w_rd^1'(j)];
      if (2'(j) < w_count) begin
        if (((entry.strb != '1) != b_at(b_mem, b_rd, index).rec)
            || (!b_at(b_mem, b_rd, index).rec
                && (entry.data[EW_CMD_W-1:0] != b_at(b_mem, b_rd, index).cmd))
            || ((entry.strb != '1) && !entry.last)) begin
          burst_ok = 1'b0;
        end
        index = index + 6'(entry.last);
      end
    end
    if (b_count != index + 6'(input_open)) begin
      burst_ok = 1'b0;
    end
    if ((w_count != '0) && !w_mem[w_rd^(w_count == 2'd2)].last && !input_open) begin
      burst_ok = 1'b0;
    end
    if (input_open && (b_at(b_mem, b_rd, index).rec
                       || (b_at(b_mem, b_rd, index).app != u_dut.app_open_q))) begin
      burst_ok = 1'b0;
    end
    if (burst_open && (b_at(b_mem, b_rd, index).cmd != wr_cmd_q)) begin
      burst_ok = 1'b0;
    end

    // The append skid's beats continue the open burst or start new ones
    app_after = u_dut.app_open_q;
    for (int k = 0; k < 2; k++) begin
      if (skid_valid[k] && (skid_ent[k].kind == EW_WR_DATA)) begin
        if ((skid_ent[k].strb != '1) || (skid_ent[k].data[EW_CMD_W-1:0] != skid_ent[k].cmd)
            || (skid_ent[k].first == app_after)) begin
          burst_ok = 1'b0;
        end
        if (!skid_ent[k].first
            && (skid_ent[k].cmd != ((k == 0) ? b_at(b_mem, b_rd, index).cmd
                                             : skid_ent[0].cmd))) begin
          burst_ok = 1'b0;
        end
        app_after = !skid_ent[k].last;
      end else if (skid_valid[k]) begin
        if ((skid_ent[k].kind != EW_WR_APP_END) || app_after) begin
          burst_ok = 1'b0;
        end
      end
    end
    if (app_burst_q != app_after) begin
      burst_ok = 1'b0;
    end
    if (app_burst_q && (app_cmd_q != (skid_valid[1] && (skid_ent[1].kind == EW_WR_DATA)
                                      ? skid_ent[1].cmd
                                      : skid_valid[0] && (skid_ent[0].kind == EW_WR_DATA)
                                      ? skid_ent[0].cmd : b_at(b_mem, b_rd, index).cmd))) begin
      burst_ok = 1'b0;
    end
  end

  // Per-slot state of the write path against the reference
  always_comb begin
    slot_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      logic [OUT_W-1:0] held;
      logic [OUT_W-1:0] skid_first;
      logic             skid_any;
      logic             skid_end;
      logic             in_done;
      held       = '0;
      skid_first = '0;
      skid_any   = 1'b0;
      skid_end   = 1'b0;
      for (int i = 0; i < int'(B_DEPTH); i++) begin
        if ((6'(i) < b_count) && !b_at(b_mem, b_rd, 6'(i)).rec
            && (b_at(b_mem, b_rd, 6'(i)).cmd == EW_CMD_W'(s))) begin
          held = held + 1'b1;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (skid_valid[k] && (skid_ent[k].cmd == EW_CMD_W'(s))) begin
          skid_any = 1'b1;
          if ((skid_ent[k].kind == EW_WR_DATA) && skid_ent[k].first) begin
            skid_first = skid_first + 1'b1;
          end
          if (skid_ent[k].kind == EW_WR_APP_END) begin
            skid_end = 1'b1;
          end
        end
      end
      in_done = done_valid && (done.cmd == EW_CMD_W'(s));
      if ((OUT_W'(u_dut.out_q[s]) != held) || (out_q[s] != held + skid_first)
          || ((cmd_q[s] == CMD_ENDED) != (u_dut.end_q[s] || in_done))
          || (u_dut.end_q[s] && in_done)
          || (app_open_q[s] != (u_dut.app_pend_q[s] && !skid_end))
          || (skid_any && !u_dut.app_pend_q[s])
          || (u_dut.app_pend_q[s] && !app_started_q[s])
          || (in_done && ((u_dut.out_q[s] != '0) || u_dut.app_pend_q[s]))) begin
        slot_ok = 1'b0;
      end
    end
  end

  // The order queue holds each ready slot once
  always_comb begin
    logic [ORDER_W-1:0] ready_now;
    ready_now = '0;
    order_ok  = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      logic ready;
      logic [ORDER_W-1:0] seen;
      ready = u_dut.end_q[s] && !u_dut.app_pend_q[s] && (u_dut.out_q[s] == '0);
      ready_now = ready_now + ORDER_W'(ready);
      seen = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if ((ORDER_W'(i) < order_count) && (u_dut.order_q[i] == EW_CMD_W'(s))) begin
          seen = seen + 1'b1;
        end
      end
      if (seen != ORDER_W'(ready)) begin
        order_ok = 1'b0;
      end
    end
    if (order_count != ready_now) begin
      order_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_fifo_ok  : assert (fifo_ok);
      f_burst_ok : assert (burst_ok);
      f_slot_ok  : assert (slot_ok);
      f_order_ok : assert (order_ok);
    end
  end
`else
  a_fifo_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_ok);
  a_burst_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) burst_ok);
  a_slot_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok);
  a_order_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
`endif

endmodule
