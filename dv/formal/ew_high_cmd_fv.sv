// =============================================================================
// ew_high_cmd_fv.sv
// Formal wrapper for the high command path of ew_cmd_proc
// =============================================================================

`ifndef FV_CFG
`define FV_CFG EW_CFG_SMALL
`endif

module ew_high_cmd_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = `FV_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR port, free
    input logic [11:0] s_axil_awaddr_i,
    input logic        s_axil_awvalid_i,
    input logic [31:0] s_axil_wdata_i,
    input logic [ 3:0] s_axil_wstrb_i,
    input logic        s_axil_wvalid_i,
    input logic        s_axil_bready_i,
    input logic [11:0] s_axil_araddr_i,
    input logic        s_axil_arvalid_i,
    input logic        s_axil_rready_i,

    // Descriptor reads
    input logic                   rd_req_ready_i,
    input logic       [1:0]       rd_rsp_valid_i,
    input ew_rd_rsp_t [1:0]       rd_rsp_i,

    // Scheduler, write path and completion ring
    input logic     cmd_ready_i,
    input logic     done_valid_i,
    input ew_done_t done_i,
    input logic     rec_ready_i,
    input logic     rec_done_i,
    input logic [1:0] rec_resp_i,

    input logic [31:0] stat_data_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned CNT_W = $clog2(CFG.cmd_slots + 1) + 1;

  // ===========================================================================
  // Command processor under test
  // ===========================================================================

  logic                s_axil_awready;
  logic                s_axil_wready;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_bvalid;
  logic                s_axil_arready;
  logic [        31:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                s_axil_rvalid;
  logic                rd_req_valid;
  ew_rd_req_t          rd_req;
  logic                cmd_valid;
  ew_cmd_t             cmd;
  logic [        15:0] part_default;
  logic [        31:0] starve_limit;
  logic [        15:0] starve_pages;
  logic                done_ready;
  logic                rec_valid;
  ew_rec_t             rec;
  logic                irq;
  logic                stat_busy;
  logic                stat_accept_high;
  logic [EW_CMD_W-1:0] stat_accept_slot;
  logic                stat_retire;
  logic                stat_retire_high;
  logic [         7:0] stat_retire_status;
  logic [        31:0] stat_retire_sat;
  logic                stat_slot_free;
  logic [EW_CMD_W-1:0] stat_free_slot;
  logic                stat_snapshot;
  logic                stat_clear;
  logic [        11:2] stat_addr;

  ew_cmd_proc #(
      .CFG(CFG)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready),
      .s_axil_bresp_o      (s_axil_bresp),
      .s_axil_bvalid_o     (s_axil_bvalid),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready),
      .s_axil_rdata_o      (s_axil_rdata),
      .s_axil_rresp_o      (s_axil_rresp),
      .s_axil_rvalid_o     (s_axil_rvalid),
      .s_axil_rready_i     (s_axil_rready_i),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_ready_i      (rd_req_ready_i),
      .rd_req_o            (rd_req),
      .rd_rsp_valid_i      (rd_rsp_valid_i),
      .rd_rsp_i            (rd_rsp_i),
      .cmd_valid_o         (cmd_valid),
      .cmd_ready_i         (cmd_ready_i),
      .cmd_o               (cmd),
      .part_default_o      (part_default),
      .starve_limit_o      (starve_limit),
      .starve_pages_o      (starve_pages),
      .done_valid_i        (done_valid_i),
      .done_ready_o        (done_ready),
      .done_i              (done_i),
      .rec_valid_o         (rec_valid),
      .rec_ready_i         (rec_ready_i),
      .rec_o               (rec),
      .rec_done_i          (rec_done_i),
      .rec_resp_i          (rec_resp_i),
      .irq_o               (irq),
      .stat_busy_o         (stat_busy),
      .stat_accept_high_o  (stat_accept_high),
      .stat_accept_slot_o  (stat_accept_slot),
      .stat_retire_o       (stat_retire),
      .stat_retire_high_o  (stat_retire_high),
      .stat_retire_status_o(stat_retire_status),
      .stat_retire_sat_o   (stat_retire_sat),
      .stat_slot_free_o    (stat_slot_free),
      .stat_free_slot_o    (stat_free_slot),
      .stat_snapshot_o     (stat_snapshot),
      .stat_clear_o        (stat_clear),
      .stat_addr_o         (stat_addr),
      .stat_data_i         (stat_data_i)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Descriptor reads: per ring, a request taken and the beats landed of it
  logic [1:0] open_q;
  logic [1:0] beat_q;
  logic       req_take;
  logic [1:0] ring_beat;

  assign req_take = rd_req_valid && rd_req_ready_i;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ring_beat[r] = 1'b0;
      for (int p = 0; p < 2; p++) begin
        ring_beat[r] = ring_beat[r] || (rd_rsp_valid_i[p] && (rd_rsp_i[p].tag == EW_TAG_W'(r)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      beat_q <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (req_take && (rd_req.tag == EW_TAG_W'(r))) begin
          open_q[r] <= 1'b1;
          beat_q[r] <= 1'b0;
        end else if (ring_beat[r]) begin
          open_q[r] <= !beat_q[r];
          beat_q[r] <= 1'b1;
        end
      end
    end
  end

  // Slot life as seen by the completion unit: running from acceptance to the
  // done, then waiting for the record's write response. High commands are
  // live from acceptance to that response. A running slot is taken once by
  // the scheduler.
  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_RUN,
    SLOT_QUEUED
  } slot_e;

  slot_e [SLOTS-1:0]       slot_q;
  logic  [SLOTS-1:0]       slot_high_q;
  logic  [SLOTS-1:0]       slot_taken_q;
  logic  [CNT_W-1:0]       sent_q;
  logic  [CNT_W-1:0]       high_live;
  logic                    acc_take;
  logic                    cmd_take;
  logic                    done_take;

  assign acc_take  = u_dut.acc_valid && u_dut.acc_ok;
  assign cmd_take  = cmd_valid && cmd_ready_i;
  assign done_take = done_valid_i && done_ready;

  always_comb begin
    high_live = '0;
    for (int s = 0; s < SLOTS; s++) begin
      high_live = high_live + CNT_W'((slot_q[s] != SLOT_IDLE) && slot_high_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q       <= {SLOTS{SLOT_IDLE}};
      slot_high_q  <= '0;
      slot_taken_q <= '0;
      sent_q       <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (acc_take && (stat_accept_slot == EW_CMD_W'(s))) begin
          slot_q[s]       <= SLOT_RUN;
          slot_high_q[s]  <= u_dut.acc_high;
          slot_taken_q[s] <= 1'b0;
        end else if (done_take && (done_i.cmd == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_QUEUED;
        end else if (stat_slot_free && (stat_free_slot == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_IDLE;
        end
        if (cmd_take && (cmd.slot == EW_CMD_W'(s))) begin
          slot_taken_q[s] <= 1'b1;
        end
      end
      sent_q <= sent_q + CNT_W'(u_dut.rec_sent) - CNT_W'(rec_done_i);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Two beats answer each descriptor read, on either lane, at most one per
  // ring per cycle, with the ring's tag. A done comes only for a running slot
  // that the scheduler has taken and is held until taken, and a write
  // response only for a record sent.
  logic     live_q;
  logic     done_wait_q;
  ew_done_t done_q;
  logic     rsp_legal;
  logic     done_legal;
  logic     ret_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= 1'b0;
      done_wait_q <= 1'b0;
    end else begin
      live_q      <= 1'b1;
      done_wait_q <= done_valid_i && !done_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    done_q <= done_i;
  end

  always_comb begin
    rsp_legal = 1'b1;
    for (int p = 0; p < 2; p++) begin
      if (rd_rsp_valid_i[p]) begin
        rsp_legal = rsp_legal && (rd_rsp_i[p].tag < EW_TAG_W'(2)) &&
                    open_q[rd_rsp_i[p].tag[0]] &&
                    (rd_rsp_i[p].beat == 2'(beat_q[rd_rsp_i[p].tag[0]])) &&
                    (rd_rsp_i[p].last == beat_q[rd_rsp_i[p].tag[0]]) &&
                    !(req_take && (rd_req.tag == rd_rsp_i[p].tag));
      end
    end
    rsp_legal = rsp_legal && !(rd_rsp_valid_i[0] && rd_rsp_valid_i[1] &&
                               (rd_rsp_i[0].tag == rd_rsp_i[1].tag));
  end

  assign done_legal = (!(live_q && done_wait_q) || (done_valid_i && (done_i == done_q))) &&
                      (!done_valid_i || ((slot_q[done_i.cmd] == SLOT_RUN) &&
                                         slot_taken_q[done_i.cmd]));
  assign ret_legal  = !rec_done_i || (sent_q != '0);

`ifdef FORMAL
  always_comb begin
    m_rsp_legal  : assume (rsp_legal);
    m_done_legal : assume (done_legal);
    m_ret_legal  : assume (ret_legal);
  end
`else
  m_rsp_legal : assume property (@(posedge clk_i) rsp_legal);
  m_done_legal : assume property (@(posedge clk_i) done_legal);
  m_ret_legal : assume property (@(posedge clk_i) ret_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Check: a high descriptor whose last beat lands without error is checked
  // two cycles later, ahead of any normal descriptor
  logic [1:0] high_land_q;
  logic       high_land;
  logic       check_next;

  assign high_land = u_dut.ring_advance[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_land_q <= '0;
    end else begin
      high_land_q <= {high_land_q[0], high_land};
    end
  end

  assign check_next = !high_land_q[1] || (u_dut.acc_valid && u_dut.acc_high);

  // Offer: a high command accepted while no other high command waits in the
  // queue is offered to the scheduler in the next cycle, with its slot and tag,
  // ahead of any normal command, and
  // every offered command is held until taken, except that a high command
  // may take the place of a normal one
  logic                accept_q;
  logic                accept_alone_q;
  logic [EW_CMD_W-1:0] accept_slot_q;
  logic [        15:0] accept_tag_q;
  logic                offer_wait_q;
  ew_cmd_t             offer_q;
  logic                high_offer;
  logic                offer_hold;
  logic                offer_fields;
  logic                high_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q       <= 1'b0;
      accept_alone_q <= 1'b0;
      offer_wait_q   <= 1'b0;
    end else begin
      accept_q       <= stat_accept_high;
      accept_alone_q <= stat_accept_high && (u_dut.q_count[1] == '0);
      offer_wait_q   <= cmd_valid && !cmd_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    accept_slot_q <= stat_accept_slot;
    accept_tag_q  <= u_dut.acc_desc.tag;
    offer_q       <= cmd;
  end

  assign high_offer   = !accept_alone_q ||
                        (cmd_valid && cmd.high && (cmd.slot == accept_slot_q) &&
                         (cmd.desc.tag == accept_tag_q));
  assign offer_hold   = !offer_wait_q ||
                        (cmd_valid && ((cmd == offer_q) || (!offer_q.high && cmd.high)));
  assign offer_fields = !cmd_valid ||
                        ((cmd.desc.k_base[8:0] == '0) && (cmd.desc.page_shift >= 6'd9));
  assign high_first   = !(cmd_valid && u_dut.q_out_valid[1]) || cmd.high;

  // Queues: the pointers agree with the count, and every entry holds a
  // command of the queue's class with the check's alignment (induction
  // strengthening)
  localparam int unsigned QDEPTH = CFG.desc_queue;
  localparam int unsigned QPTR_W = (QDEPTH > 1) ? $clog2(QDEPTH) : 1;

  logic    [1:0][QDEPTH-1:0] entry_live;
  ew_cmd_t [1:0][QDEPTH-1:0] entry;
  logic    [1:0][QPTR_W-1:0] rd_ptr;
  logic    [1:0][QPTR_W-1:0] wr_ptr;
  logic                      queue_match;

  for (genvar c = 0; c < 2; c++) begin : g_queue_ref
    assign rd_ptr[c] = u_dut.g_queue[c].u_queue.rd_ptr_q;
    assign wr_ptr[c] = u_dut.g_queue[c].u_queue.wr_ptr_q;
    for (genvar i = 0; i < QDEPTH; i++) begin : g_entry
      assign entry[c][i]      = u_dut.g_queue[c].u_queue.mem_q[i];
      assign entry_live[c][i] = 32'(QPTR_W'(QPTR_W'(i) - rd_ptr[c])) < 32'(u_dut.q_count[c]);
    end
  end

  always_comb begin
    queue_match = 1'b1;
    for (int c = 0; c < 2; c++) begin
      if ((32'(u_dut.q_count[c]) > QDEPTH) ||
          (wr_ptr[c] != QPTR_W'(rd_ptr[c] + QPTR_W'(u_dut.q_count[c])))) begin
        queue_match = 1'b0;
      end
      for (int i = 0; i < QDEPTH; i++) begin
        if (entry_live[c][i] &&
            ((entry[c][i].high != 1'(c)) || (entry[c][i].desc.k_base[8:0] != '0) ||
             (entry[c][i].desc.page_shift < 6'd9))) begin
          queue_match = 1'b0;
        end
      end
    end
  end

  logic reset_quiet;

  assign reset_quiet = !cmd_valid && !rd_req_valid && !done_ready && !rec_valid;

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_check_next   : assert (check_next);
      f_high_offer   : assert (high_offer);
      f_offer_hold   : assert (offer_hold);
      f_offer_fields : assert (offer_fields);
      f_high_first   : assert (high_first);
      f_queue_match  : assert (queue_match);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_accept_busy : cover (stat_accept_high && (high_live == '0) && (u_dut.q_count[0] != '0) &&
                             cmd_valid && !cmd.high && !cmd_ready_i);
      c_accept_full : cover (stat_accept_high && (high_live == '0) &&
                             (32'(u_dut.q_count[0]) == CFG.cmd_slots - 1));
      c_accept_port : cover (stat_accept_high && (high_live == '0) &&
                             (u_dut.u_fetch.state_q[0] == 2'd1) && !rd_req_ready_i);
      c_offer_swap  : cover (offer_wait_q && !offer_q.high && cmd.high);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_check_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_next);
  a_high_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) high_offer);
  a_offer_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_hold);
  a_offer_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_fields);
  a_high_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) high_first);
  a_queue_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_match);
`endif

endmodule
