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

endmodule
