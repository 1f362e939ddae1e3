// =============================================================================
// ew_kv_fetch.sv
// KV fetch engine with two AXI4 read managers
// =============================================================================

module ew_kv_fetch
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t CFG          = EW_CFG_DEFAULT,
    parameter type     job_t        = ew_job_t,
    parameter type     rd_req_t     = ew_rd_req_t,
    parameter type     rd_rsp_t     = ew_rd_rsp_t,
    parameter type     stage_wr_t   = ew_stage_wr_t,
    parameter type     stage_done_t = ew_stage_done_t,
    parameter type     stage_page_t = ew_stage_page_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Translated page jobs
    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    // Suspend cut, commands accepted by the scheduler, and the first key read
    // of a high command
    input  ew_cut_t                  cut_i,
    input  logic      [EW_SLOTS-1:0] accept_i,
    input  logic                     hoist_valid_i,
    output logic                     hoist_ready_o,
    input  ew_hoist_t                hoist_i,

    // Read clients
    input  logic    [EW_CLIENTS-1:0]      cl_req_valid_i,
    output logic    [EW_CLIENTS-1:0]      cl_req_ready_o,
    input  rd_req_t [EW_CLIENTS-1:0]      cl_req_i,
    output logic    [EW_CLIENTS-1:0][1:0] cl_rsp_valid_o,
    output rd_rsp_t [           1:0]      cl_rsp_o,

    // AXI4 read ports, [0] is m_axi_rd0
    output logic [1:0][  EW_ID_W-1:0] arid_o,
    output logic [1:0][EW_ADDR_W-1:0] araddr_o,
    output logic [1:0][          7:0] arlen_o,
    output logic [1:0][          2:0] arsize_o,
    output logic [1:0][          1:0] arburst_o,
    output logic [1:0]                arvalid_o,
    input  logic [1:0]                arready_i,
    input  logic [1:0][  EW_ID_W-1:0] rid_i,
    input  logic [1:0][EW_DATA_W-1:0] rdata_i,
    input  logic [1:0][          1:0] rresp_i,
    input  logic [1:0]                rlast_i,
    input  logic [1:0]                rvalid_i,
    output logic [1:0]                rready_o,

    // Staging buffer
    output logic        [1:0]      stage_wr_valid_o,
    output stage_wr_t   [1:0]      stage_wr_o,
    output logic        [1:0]      stage_done_valid_o,
    output stage_done_t [1:0]      stage_done_o,
    output logic                   stage_page_valid_o,
    input  logic                   stage_page_ready_i,
    output stage_page_t            stage_page_o,
    input  logic        [1:0]      stage_free_valid_i,
    input  logic        [1:0][5:0] stage_free_units_i,

    // Page burst errors out, and aborts of the other units in, which stop
    // the jobs of a pass and later passes that are not yet given staging units
    output logic [EW_SLOTS-1:0]                abort_o,
    input  logic [EW_SLOTS-1:0]                drop_i,
    input  logic [EW_SLOTS-1:0][EW_PASS_W-1:0] drop_pass_i,
    input  logic [EW_SLOTS-1:0][          1:0] drop_resp_i,

    // Statistics, AR fields qualified by the AR handshake of each port
    output logic [1:0]               stat_ar_page_o,
    output logic [1:0]               stat_ar_key_o,
    output logic [1:0][EW_CMD_W-1:0] stat_ar_cmd_o,
    output logic                     stat_trk_stall_o,
    output logic                     stat_stage_stall_o
);

  // ===========================================================================
  // Intake and allocation
  // ===========================================================================

  logic                                       blk_valid;
  ew_fetch_blk_t                              blk;
  logic          [         1:0]               blk_ready;
  logic          [         1:0]               blk_empty;
  logic                                       blk_push;
  logic          [         1:0][EW_SLOTS-1:0] kill;
  logic          [         1:0][         1:0] kill_resp;
  logic          [         1:0][EW_POS_W-1:0] kill_pos;
  logic          [         1:0]               abort_resp;

  logic          [EW_SLOTS-1:0][         1:0] abort_code_q;
  logic          [EW_SLOTS-1:0][         1:0] abort_code;
  logic          [EW_SLOTS-1:0][EW_POS_W-1:0] abort_pos;
  logic          [EW_SLOTS-1:0]               abort_port1;

  assign blk_push   = blk_valid && (&blk_ready);
  assign abort_o    = kill[0] | kill[1];
  assign abort_resp = (kill[0] != '0) ? kill_resp[0] : kill_resp[1];

  // Failing page and code per command. When both ports fail one command in
  // the same cycle, the earlier page in job order marks the bursts.
  always_comb begin
    for (int s = 0; s < EW_SLOTS; s++) begin
      abort_port1[s] = kill[1][s] && (!kill[0][s] || (kill_pos[1] < kill_pos[0]));
      abort_pos[s]   = abort_port1[s] ? kill_pos[1] : kill_pos[0];
      abort_code[s]  = !abort_o[s] ? abort_code_q[s] : abort_port1[s] ? kill_resp[1] : kill_resp[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_code_q <= '0;
    end else begin
      abort_code_q <= abort_code;
    end
  end

  logic                 first_valid;
  logic [ EW_CMD_W-1:0] first_cmd;
  logic [EW_ADDR_W-1:0] first_kaddr;
  logic [EW_UNIT_W-1:0] first_unit;
  logic                 first_need;
  logic                 first_take;
  logic                 first_skip;

  ew_kv_fetch_plan #(
      .CFG         (CFG),
      .job_t       (job_t),
      .stage_page_t(stage_page_t)
  ) u_plan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .job_i        (job_i),
      .page_valid_o (stage_page_valid_o),
      .page_ready_i (stage_page_ready_i),
      .page_o       (stage_page_o),
      .free_valid_i (stage_free_valid_i),
      .free_units_i (stage_free_units_i),
      .blk_valid_o  (blk_valid),
      .blk_o        (blk),
      .blk_ready_i  (&blk_ready),
      .blk_idle_i   (&blk_empty),
      .abort_i      (abort_o),
      .abort_pos_i  (abort_pos),
      .abort_resp_i (abort_resp),
      .drop_i       (drop_i),
      .drop_pass_i  (drop_pass_i),
      .drop_resp_i  (drop_resp_i),
      .cut_i        (cut_i),
      .accept_i     (accept_i),
      .first_valid_o(first_valid),
      .first_cmd_o  (first_cmd),
      .first_kaddr_o(first_kaddr),
      .first_unit_o (first_unit),
      .first_need_o (first_need),
      .first_take_o (first_take),
      .first_skip_i (first_skip)
  );

  // ===========================================================================
  // Read-ahead key buffer
  // ===========================================================================

  localparam int unsigned HOIST_BEATS = EW_BURST_B / (EW_DATA_W / 8);

  logic                                  hoist_busy_q;
  logic                                  hoist_sent_q;
  logic                                  hoist_landed_q;
  logic                                  hoist_bound_q;
  logic                                  hoist_drop_q;
  logic                                  hoist_stale_q;
  logic [   EW_CMD_W-1:0]                hoist_cmd_q;
  logic [  EW_ADDR_W-1:0]                hoist_addr_q;
  logic [  EW_UNIT_W-1:0]                hoist_unit_q;
  logic [            1:0]                hoist_count_q;
  logic [            1:0]                hoist_resp_q;
  logic [            1:0]                hoist_replay_q;
  logic [HOIST_BEATS-1:0][EW_DATA_W-1:0] hoist_buf_q;
  logic [   EW_SLOTS-1:0]                hoist_seen_q;

  logic                                  hoist_take;
  logic                                  hoist_keep;
  logic                                  hoist_ar_valid;
  logic                                  hoist_ar_ready;
  logic                                  hoist_beat;
  logic                                  hoist_last;
  logic [            1:0]                hoist_beat_resp;
  logic [  EW_DATA_W-1:0]                hoist_data;
  logic                                  hoist_match;
  logic                                  hoist_bind;
  logic                                  hoist_unbind;
  logic                                  replay_valid;
  logic                                  replay_ready;
  logic                                  replay_stale;
  logic                                  replay_end;
  logic                                  hoist_free;
  logic                                  hoist_late;
  logic                                  run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // A request whose first job has already gone by is taken and dropped, so a
  // late request never holds the buffer.
  assign hoist_ready_o  = run_q && !hoist_busy_q;
  assign hoist_take     = hoist_valid_i && hoist_ready_o;
  assign hoist_late     = first_take && first_valid && !hoist_match;
  assign hoist_keep     = hoist_take && !hoist_seen_q[hoist_i.cmd]
                          && !(hoist_late && (first_cmd == hoist_i.cmd));
  assign hoist_ar_valid = hoist_busy_q && !hoist_sent_q;

  assign hoist_match    = hoist_busy_q && !hoist_bound_q && !hoist_drop_q && first_valid
                          && (first_cmd == hoist_cmd_q);
  assign first_skip     = hoist_match && first_need && (first_kaddr == hoist_addr_q);
  assign hoist_bind     = first_take && first_skip;
  assign hoist_unbind   = first_take && hoist_match && !first_skip;

  assign replay_valid   = hoist_busy_q && hoist_bound_q && hoist_landed_q;
  assign replay_stale   = hoist_stale_q || abort_o[hoist_cmd_q];
  assign replay_end     = replay_valid && replay_ready && (hoist_replay_q == 2'(HOIST_BEATS - 1));
  assign hoist_free     = replay_end || (hoist_busy_q && hoist_drop_q && hoist_landed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hoist_busy_q   <= 1'b0;
      hoist_sent_q   <= 1'b0;
      hoist_landed_q <= 1'b0;
      hoist_bound_q  <= 1'b0;
      hoist_drop_q   <= 1'b0;
      hoist_stale_q  <= 1'b0;
      hoist_count_q  <= '0;
      hoist_resp_q   <= '0;
      hoist_replay_q <= '0;
      hoist_seen_q   <= '0;
    end else begin
      if (hoist_keep) begin
        hoist_busy_q   <= 1'b1;
        hoist_sent_q   <= 1'b0;
        hoist_landed_q <= 1'b0;
        hoist_bound_q  <= 1'b0;
        hoist_drop_q   <= 1'b0;
        hoist_stale_q  <= 1'b0;
        hoist_count_q  <= '0;
        hoist_resp_q   <= EW_RESP_OKAY;
        hoist_replay_q <= '0;
      end else if (hoist_free) begin
        hoist_busy_q <= 1'b0;
      end
      if (hoist_ar_valid && hoist_ar_ready) begin
        hoist_sent_q <= 1'b1;
      end
      if (hoist_beat) begin
        hoist_count_q <= hoist_count_q + 2'd1;
        if (hoist_beat_resp > hoist_resp_q) begin
          hoist_resp_q <= hoist_beat_resp;
        end
        if (hoist_last) begin
          hoist_landed_q <= 1'b1;
        end
      end
      if (hoist_bind) begin
        hoist_bound_q <= 1'b1;
      end
      if (hoist_unbind) begin
        hoist_drop_q <= 1'b1;
      end
      // Only a held burst takes an abort. The bound flag and command of a
      // freed burst stay behind, and the kill of a failed replay arrives in
      // the cycle after its last beat, which is when a waiting request is
      // kept, so without the busy term that kill would mark the new burst.
      if (hoist_busy_q && (hoist_bound_q || hoist_bind) && abort_o[hoist_cmd_q]) begin
        hoist_stale_q <= 1'b1;
      end
      if (replay_valid && replay_ready) begin
        hoist_replay_q <= hoist_replay_q + 2'd1;
      end
      for (int c = 0; c < EW_SLOTS; c++) begin
        if (hoist_take && (hoist_i.cmd == EW_CMD_W'(c))) begin
          hoist_seen_q[c] <= 1'b0;
        end else if (hoist_late && (first_cmd == EW_CMD_W'(c))) begin
          hoist_seen_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hoist_keep) begin
      hoist_cmd_q  <= hoist_i.cmd;
      hoist_addr_q <= hoist_i.addr;
    end
    if (hoist_bind) begin
      hoist_unit_q <= first_unit;
    end
    if (hoist_beat) begin
      hoist_buf_q[hoist_count_q] <= hoist_data;
    end
  end

  // ===========================================================================
  // Client arbitration
  // ===========================================================================

  logic    [1:0]              port_cl_valid;
  rd_req_t [1:0]              port_cl_req;
  logic    [1:0][EW_CL_W-1:0] port_cl_client;
  logic    [1:0]              port_cl_ready;

  ew_rd_arb #(
      .rd_req_t(rd_req_t)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (cl_req_valid_i),
      .req_ready_o  (cl_req_ready_o),
      .req_i        (cl_req_i),
      .port_ready_i (port_cl_ready),
      .port_valid_o (port_cl_valid),
      .port_req_o   (port_cl_req),
      .port_client_o(port_cl_client)
  );

  // ===========================================================================
  // Read managers
  // ===========================================================================

  logic [1:0][EW_CLIENTS-1:0] rsp_valid;
  logic [1:0]                 trk_stall;
  logic [1:0]                 port_hoist_ready;
  logic [1:0]                 port_hoist_beat;
  logic [1:0]                 port_hoist_last;
  logic [1:0][           1:0] port_hoist_resp;
  logic [1:0][ EW_DATA_W-1:0] port_hoist_data;
  logic [1:0]                 port_replay_ready;

  // The read-ahead burst and its replay use port 0, the port of a key
  // block's first unit
  assign hoist_ar_ready  = port_hoist_ready[0];
  assign hoist_beat      = port_hoist_beat[0];
  assign hoist_last      = port_hoist_last[0];
  assign hoist_beat_resp = port_hoist_resp[0];
  assign hoist_data      = port_hoist_data[0];
  assign replay_ready    = port_replay_ready[0];

  logic unused_port1;
  assign unused_port1 = ^{port_hoist_last[1], port_hoist_resp[1], port_hoist_data[1],
                          port_replay_ready[1]};

  for (genvar p = 0; p < 2; p++) begin : g_port
    ew_rd_mgr #(
        .CFG         (CFG),
        .PORT        (p),
        .rd_req_t    (rd_req_t),
        .rd_rsp_t    (rd_rsp_t),
        .stage_wr_t  (stage_wr_t),
        .stage_done_t(stage_done_t)
    ) u_mgr (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .blk_valid_i       (blk_push),
        .blk_i             (blk),
        .blk_ready_o       (blk_ready[p]),
        .blk_empty_o       (blk_empty[p]),
        .cl_valid_i        (port_cl_valid[p]),
        .cl_req_i          (port_cl_req[p]),
        .cl_client_i       (port_cl_client[p]),
        .cl_ready_o        (port_cl_ready[p]),
        .abort_i           (abort_o),
        .abort_port_i      (abort_port1),
        .kill_pos_i        (kill_pos),
        .abort_code_i      (abort_code),
        .cut_i             (cut_i),
        .hoist_ar_valid_i  ((p == 0) && hoist_ar_valid),
        .hoist_ar_ready_o  (port_hoist_ready[p]),
        .hoist_ar_addr_i   (hoist_addr_q),
        .hoist_ar_cmd_i    (hoist_cmd_q),
        .hoist_beat_o      (port_hoist_beat[p]),
        .hoist_last_o      (port_hoist_last[p]),
        .hoist_resp_o      (port_hoist_resp[p]),
        .hoist_data_o      (port_hoist_data[p]),
        .replay_valid_i    ((p == 0) && replay_valid),
        .replay_ready_o    (port_replay_ready[p]),
        .replay_unit_i     (hoist_unit_q),
        .replay_beat_i     (hoist_replay_q),
        .replay_data_i     (hoist_buf_q[hoist_replay_q]),
        .replay_resp_i     (hoist_resp_q),
        .replay_stale_i    (replay_stale),
        .replay_cmd_i      (hoist_cmd_q),
        .arid_o            (arid_o[p]),
        .araddr_o          (araddr_o[p]),
        .arlen_o           (arlen_o[p]),
        .arsize_o          (arsize_o[p]),
        .arburst_o         (arburst_o[p]),
        .arvalid_o         (arvalid_o[p]),
        .arready_i         (arready_i[p]),
        .rid_i             (rid_i[p]),
        .rdata_i           (rdata_i[p]),
        .rresp_i           (rresp_i[p]),
        .rlast_i           (rlast_i[p]),
        .rvalid_i          (rvalid_i[p]),
        .rready_o          (rready_o[p]),
        .stage_wr_valid_o  (stage_wr_valid_o[p]),
        .stage_wr_o        (stage_wr_o[p]),
        .stage_done_valid_o(stage_done_valid_o[p]),
        .stage_done_o      (stage_done_o[p]),
        .cl_rsp_valid_o    (rsp_valid[p]),
        .cl_rsp_o          (cl_rsp_o[p]),
        .kill_o            (kill[p]),
        .kill_resp_o       (kill_resp[p]),
        .kill_pos_o        (kill_pos[p]),
        .stat_ar_page_o    (stat_ar_page_o[p]),
        .stat_ar_key_o     (stat_ar_key_o[p]),
        .stat_ar_cmd_o     (stat_ar_cmd_o[p]),
        .stat_trk_stall_o  (trk_stall[p])
    );
  end

  assign stat_trk_stall_o = |trk_stall;

  always_comb begin
    for (int c = 0; c < EW_CLIENTS; c++) begin
      for (int p = 0; p < 2; p++) begin
        cl_rsp_valid_o[c][p] = rsp_valid[p][c];
      end
    end
  end

  // ===========================================================================
  // Staging stall
  // ===========================================================================

  // Free units per staging side, kept as the planner keeps them: a key block
  // takes its units on both sides when it goes to the managers.
  localparam int unsigned STAGE_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam int unsigned STAGE_FREE_W = $clog2(STAGE_UNITS + 1);

  logic [1:0][STAGE_FREE_W-1:0] stage_free_q;
  logic                         key_alloc;
  logic [5:0]                   job_units;
  logic                         job_needs;

  assign key_alloc = blk_push && !blk.side;
  assign job_units = job_i.fp8 ? (6'd4 << job_i.dcode) : (6'd8 << job_i.dcode);
  assign job_needs = (job_i.err == EW_ST_OK) && job_i.ppage_ok;

  for (genvar s = 0; s < 2; s++) begin : g_stage_free
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_free_q[s] <= STAGE_FREE_W'(STAGE_UNITS);
      end else begin
        stage_free_q[s] <= stage_free_q[s] - (key_alloc ? STAGE_FREE_W'(blk.unit_count) : '0)
                           + (stage_free_valid_i[s] ? STAGE_FREE_W'(stage_free_units_i[s]) : '0);
      end
    end
  end

  assign stat_stage_stall_o = job_valid_i && !job_ready_o && job_needs
                              && ((stage_free_q[0] < STAGE_FREE_W'(job_units))
                              || (stage_free_q[1] < STAGE_FREE_W'(job_units)));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_stage_free_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_free_q[0] <= STAGE_FREE_W'(STAGE_UNITS)) && (stage_free_q[1] <= STAGE_FREE_W'(STAGE_UNITS)));
  a_stage_free_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(stage_free_q[0]) == 32'(u_plan.kfree_q)) && (32'(stage_free_q[1]) == 32'(u_plan.vfree_q)));
  a_hoist_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hoist_free |-> hoist_busy_q && (hoist_bound_q != hoist_drop_q));
  a_replay_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_end |=> !hoist_busy_q);
  a_hoist_landed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hoist_beat |-> hoist_busy_q && hoist_sent_q && !hoist_landed_q);
  a_hoist_bind_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hoist_bind || hoist_unbind) |->
    !hoist_bound_q && !hoist_drop_q);
  a_hoist_stale_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hoist_stale_q |-> hoist_bound_q);
  a_hoist_unused_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !port_hoist_beat[1] && !port_hoist_ready[1]);
  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (abort_o != '0) |=> (abort_o & $past(
      abort_o
  )) == '0);
`endif

endmodule
