// =============================================================================
// ew_append_fv.sv
// Formal wrapper and landing credit properties for ew_append
// =============================================================================

module ew_append_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    cmd_valid_i,
    input ew_cmd_t cmd_i,

    input logic          done_valid_i,
    input logic          done_ready_i,
    input ew_done_t      done_i,

    input logic                rd_req_ready_i,
    input logic       [1:0]    rd_rsp_valid_i,
    input ew_rd_rsp_t [1:0]    rd_rsp_i,

    input logic wr_ready_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned LAND_DEPTH = 16;
  localparam int unsigned CNT_W = 6;
  localparam int TAG_BT = EW_TAG_W - 1;
  localparam int TAG_CLS = EW_TAG_W - 2;

  // ===========================================================================
  // Append writer under test
  // ===========================================================================

  logic                rd_req_valid;
  ew_rd_req_t          rd_req;
  logic                app_start_valid;
  logic [EW_CMD_W-1:0] app_start_cmd;
  logic                app_claim_valid;
  logic                app_claim_high;
  logic                app_wr_valid;
  ew_app_wr_t          app_wr;
  logic                app_ready_valid;
  ew_app_ready_t       app_ready;
  logic                wr_valid;
  ew_wr_req_t          wr;
  logic [(1<<EW_CMD_W)-1:0] abort;

  ew_append #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_i      (1'b1),
      .cmd_i            (cmd_i),
      .done_valid_i     (done_valid_i),
      .done_ready_i     (done_ready_i),
      .done_i           (done_i),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .app_start_valid_o(app_start_valid),
      .app_start_cmd_o  (app_start_cmd),
      .app_claim_valid_o(app_claim_valid),
      .app_claim_high_o (app_claim_high),
      .app_wr_valid_o   (app_wr_valid),
      .app_wr_o         (app_wr),
      .app_ready_valid_o(app_ready_valid),
      .app_ready_o      (app_ready),
      .abort_o          (abort),
      .wr_valid_o       (wr_valid),
      .wr_ready_i       (wr_ready_i),
      .wr_o             (wr)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Live slots and their open appends, the block-table read of each class
  // and the source beats of each class requested and not yet landed
  logic [SLOTS-1:0]            live_q;
  logic [SLOTS-1:0]            open_q;
  logic [    1:0]              bt_out_q;
  logic [    1:0][CNT_W-1:0]   src_out_q;
  logic                        req_take;
  logic                        done_take;
  logic                        end_take;
  logic [    1:0]              bt_beat;
  logic [    1:0][CNT_W-1:0]   src_beats;

  assign req_take  = rd_req_valid && rd_req_ready_i;
  assign done_take = done_valid_i && done_ready_i;
  assign end_take  = wr_valid && wr_ready_i && (wr.kind == EW_WR_APP_END);

  always_comb begin
    bt_beat   = '0;
    src_beats = '0;
    for (int p = 0; p < 2; p++) begin
      if (rd_rsp_valid_i[p] && rd_rsp_i[p].tag[TAG_BT]) begin
        bt_beat[rd_rsp_i[p].tag[TAG_CLS]] = 1'b1;
      end
      if (rd_rsp_valid_i[p] && !rd_rsp_i[p].tag[TAG_BT]) begin
        src_beats[rd_rsp_i[p].tag[TAG_CLS]] = src_beats[rd_rsp_i[p].tag[TAG_CLS]] + CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= '0;
      open_q    <= '0;
      bt_out_q  <= '0;
      src_out_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (cmd_valid_i && (cmd_i.slot == EW_CMD_W'(s))) begin
          live_q[s] <= 1'b1;
          open_q[s] <= cmd_i.desc.append;
        end else begin
          if (done_take && (done_i.cmd == EW_CMD_W'(s))) begin
            live_q[s] <= 1'b0;
          end
          if (end_take && (wr.cmd == EW_CMD_W'(s))) begin
            open_q[s] <= 1'b0;
          end
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (req_take && rd_req.tag[TAG_BT] && (rd_req.tag[TAG_CLS] == 1'(c))) begin
          bt_out_q[c] <= 1'b1;
        end else if (bt_beat[c]) begin
          bt_out_q[c] <= 1'b0;
        end
        src_out_q[c] <= src_out_q[c] - src_beats[c]
                        + ((req_take && !rd_req.tag[TAG_BT] && (rd_req.tag[TAG_CLS] == 1'(c))) ?
                           CNT_W'(rd_req.len) + CNT_W'(1) : '0);
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // A command takes a slot below cmd_slots that is not live, and its done
  // comes only after its APP_END. A block-table beat answers its class's
  // outstanding line read, and source beats never outnumber those requested.
  logic cmd_legal;
  logic done_legal;
  logic rsp_legal;

  assign cmd_legal  = !cmd_valid_i || ((32'(cmd_i.slot) < CFG.cmd_slots) && !live_q[cmd_i.slot]);
  assign done_legal = !done_take || (live_q[done_i.cmd] && !open_q[done_i.cmd]
                                     && !(cmd_valid_i && (cmd_i.slot == done_i.cmd)));

  always_comb begin
    rsp_legal = 1'b1;
    for (int c = 0; c < 2; c++) begin
      rsp_legal = rsp_legal && (!bt_beat[c] || bt_out_q[c]) && (src_beats[c] <= src_out_q[c]);
    end
    rsp_legal = rsp_legal && !(rd_rsp_valid_i[0] && rd_rsp_valid_i[1]
                               && rd_rsp_i[0].tag[TAG_BT] && rd_rsp_i[1].tag[TAG_BT]);
  end

`ifdef FORMAL
  always_comb begin
    m_cmd_legal  : assume (cmd_legal);
    m_done_legal : assume (done_legal);
    m_rsp_legal  : assume (rsp_legal);
  end
`else
  m_cmd_legal : assume property (@(posedge clk_i) cmd_legal);
  m_done_legal : assume property (@(posedge clk_i) done_legal);
  m_rsp_legal : assume property (@(posedge clk_i) rsp_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every held credit is a source beat in the request register, in flight or
  // in the landing FIFO, so the FIFO never takes more than its depth
  logic [CNT_W-1:0] held;
  logic [CNT_W-1:0] landed;
  logic [CNT_W-1:0] presented;
  logic [CNT_W-1:0] unread;
  logic             land_exact;
  logic             land_bound;
  logic             land_unread;
  logic             reset_quiet;

  assign held      = CNT_W'(u_dut.held_q);
  assign landed    = CNT_W'(u_dut.u_beat.land_count_q);
  assign presented = (rd_req_valid && !rd_req.tag[TAG_BT]) ? CNT_W'(rd_req.len) + CNT_W'(1) : '0;

  assign land_exact  = held == presented + src_out_q[0] + src_out_q[1] + landed;
  assign land_bound  = (32'(held) <= LAND_DEPTH) && (landed <= held)
                       && (32'(src_out_q[0]) <= LAND_DEPTH) && (32'(src_out_q[1]) <= LAND_DEPTH);
  assign reset_quiet = !rd_req_valid && !wr_valid && !app_ready_valid && !app_wr_valid;

  // A popped beat keeps its entry until its data is read, so every entry not
  // waiting in the FIFO belongs to a BF16 beat in stages 0 to 2
  assign unread      = CNT_W'(u_dut.u_beat.land_wait_q) + CNT_W'(u_dut.u_beat.late_ahead[0])
                       + CNT_W'(u_dut.u_beat.late_ahead[1]) + CNT_W'(u_dut.u_beat.late_ahead[2]);
  assign land_unread = CNT_W'(u_dut.u_beat.land_count_q) == unread;

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_land_exact : assert (land_exact);
      f_land_bound : assert (land_bound);
      f_land_unread : assert (land_unread);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_land_full : cover (32'(held) == LAND_DEPTH);
      c_land_many : cover (32'(landed) >= 8);
      c_app_end   : cover (end_take);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_land_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_exact);
  a_land_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_bound);
  a_land_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_unread);
`endif

endmodule
