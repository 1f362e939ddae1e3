// =============================================================================
// ew_kv_fetch_fv.sv
// Formal wrapper and AXI read port properties for ew_kv_fetch
// =============================================================================

module ew_kv_fetch_fv
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t CFG   = EW_CFG_SMALL,
    parameter bit      HOIST = 1'b0,
    parameter bit      CUT   = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    job_valid_i,
    input ew_job_t job_i,

    input logic      hoist_valid_i,
    input ew_hoist_t hoist_i,

    input ew_cut_t cut_i,

    input logic [EW_SLOTS-1:0]                accept_i,
    input logic [EW_SLOTS-1:0]                drop_i,
    input logic [EW_SLOTS-1:0][EW_PASS_W-1:0] drop_pass_i,
    input logic [EW_SLOTS-1:0][          1:0] drop_resp_i,

    input logic       [EW_CLIENTS-1:0] cl_req_valid_i,
    input ew_rd_req_t [EW_CLIENTS-1:0] cl_req_i,

    input logic            stage_page_ready_i,
    input logic [1:0]      stage_free_valid_i,
    input logic [1:0][5:0] stage_free_units_i,

    input logic [1:0]                arready_i,
    input logic [1:0][  EW_ID_W-1:0] rid_i,
    input logic [1:0][EW_DATA_W-1:0] rdata_i,
    input logic [1:0][          1:0] rresp_i,
    input logic [1:0]                rlast_i,
    input logic [1:0]                rvalid_i
);

  localparam int unsigned ENTRIES = CFG.trk_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned RING_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam int unsigned OWED_W = $clog2(RING_UNITS + 1) + 1;

  // ===========================================================================
  // Fetch engine under test
  // ===========================================================================

  logic                                    job_ready;
  logic           [EW_CLIENTS-1:0]         cl_req_ready;
  logic           [EW_CLIENTS-1:0][   1:0] cl_rsp_valid;
  ew_rd_rsp_t     [           1:0]         cl_rsp;
  logic           [           1:0][EW_ID_W-1:0] arid;
  logic           [           1:0][EW_ADDR_W-1:0] araddr;
  logic           [           1:0][   7:0] arlen;
  logic           [           1:0][   2:0] arsize;
  logic           [           1:0][   1:0] arburst;
  logic           [           1:0]         arvalid;
  logic           [           1:0]         rready;
  logic           [           1:0]         stage_wr_valid;
  ew_stage_wr_t   [           1:0]         stage_wr;
  logic           [           1:0]         stage_done_valid;
  ew_stage_done_t [           1:0]         stage_done;
  logic                                    stage_page_valid;
  ew_stage_page_t                          stage_page;
  logic           [    EW_SLOTS-1:0]       abort;

  logic [1:0]               stat_ar_page;
  logic [1:0]               stat_ar_key;
  logic [1:0][EW_CMD_W-1:0] stat_ar_cmd;
  logic                     stat_trk_stall;
  logic                     stat_stage_stall;
  logic                     hoist_ready;
  logic                     hoist_valid;

  ew_cut_t                  cut;
  logic    [EW_SLOTS-1:0]   accept;
  logic    [EW_SLOTS-1:0]   drop;

  // The first key request is driven only in the read-ahead and cut proofs,
  // and the suspend cut, acceptances and other units' aborts only in the cut
  // proof
  assign hoist_valid = (HOIST || CUT) && hoist_valid_i;
  assign cut         = CUT ? cut_i : '0;
  assign accept      = CUT ? accept_i : '0;
  assign drop        = CUT ? drop_i : '0;

  ew_kv_fetch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready),
      .job_i             (job_i),
      .cut_i             (cut),
      .accept_i          (accept),
      .hoist_valid_i     (hoist_valid),
      .hoist_ready_o     (hoist_ready),
      .hoist_i           (hoist_i),
      .cl_req_valid_i    (cl_req_valid_i),
      .cl_req_ready_o    (cl_req_ready),
      .cl_req_i          (cl_req_i),
      .cl_rsp_valid_o    (cl_rsp_valid),
      .cl_rsp_o          (cl_rsp),
      .arid_o            (arid),
      .araddr_o          (araddr),
      .arlen_o           (arlen),
      .arsize_o          (arsize),
      .arburst_o         (arburst),
      .arvalid_o         (arvalid),
      .arready_i         (arready_i),
      .rid_i             (rid_i),
      .rdata_i           (rdata_i),
      .rresp_i           (rresp_i),
      .rlast_i           (rlast_i),
      .rvalid_i          (rvalid_i),
      .rready_o          (rready),
      .stage_wr_valid_o  (stage_wr_valid),
      .stage_wr_o        (stage_wr),
      .stage_done_valid_o(stage_done_valid),
      .stage_done_o      (stage_done),
      .stage_page_valid_o(stage_page_valid),
      .stage_page_ready_i(stage_page_ready_i),
      .stage_page_o      (stage_page),
      .stage_free_valid_i(stage_free_valid_i),
      .stage_free_units_i(stage_free_units_i),
      .abort_o           (abort),
      .drop_i            (drop),
      .drop_pass_i       (drop_pass_i),
      .drop_resp_i       (drop_resp_i),
      .stat_ar_page_o    (stat_ar_page),
      .stat_ar_key_o     (stat_ar_key),
      .stat_ar_cmd_o     (stat_ar_cmd),
      .stat_trk_stall_o  (stat_trk_stall),
      .stat_stage_stall_o(stat_stage_stall)
  );

  // ===========================================================================
  // Reset and history
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);

  // No job is a suspend marker
  always_comb assume (!job_valid_i || !job_i.susp);
`endif

  logic                                 live_q;
  logic                                 job_wait_q;
  ew_job_t                              job_q;
  logic       [EW_CLIENTS-1:0]          cl_wait_q;
  ew_rd_req_t [EW_CLIENTS-1:0]          cl_req_q;
  logic       [           1:0]          ar_wait_q;
  logic       [           1:0][EW_ID_W-1:0] arid_q;
  logic       [           1:0][EW_ADDR_W-1:0] araddr_q;
  logic       [           1:0][   7:0] arlen_q;
  logic       [           1:0]          beat;
  logic       [           1:0]          beat_q;

  assign beat = rvalid_i & rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      job_wait_q <= 1'b0;
      cl_wait_q  <= '0;
      ar_wait_q  <= '0;
      beat_q     <= '0;
    end else begin
      live_q     <= 1'b1;
      job_wait_q <= job_valid_i && !job_ready;
      cl_wait_q  <= cl_req_valid_i & ~cl_req_ready;
      ar_wait_q  <= arvalid & ~arready_i;
      beat_q     <= beat;
    end
  end

  always_ff @(posedge clk_i) begin
    job_q    <= job_i;
    cl_req_q <= cl_req_i;
    arid_q   <= arid;
    araddr_q <= araddr;
    arlen_q  <= arlen;
  end

  // ===========================================================================
  // Outstanding bursts per port
  // ===========================================================================

  logic [1:0][ENTRIES-1:0]      out_q;
  logic [1:0][ENTRIES-1:0][1:0] len_q;
  logic [1:0][ENTRIES-1:0][1:0] beats_q;
  logic [1:0][  IDX_W-1:0]      rid_slot;
  logic [1:0][  IDX_W-1:0]      arid_slot;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rid_slot[p]  = rid_i[p][IDX_W-1:0];
      arid_slot[p] = arid[p][IDX_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        for (int e = 0; e < int'(ENTRIES); e++) begin
          if (arvalid[p] && arready_i[p] && (arid_slot[p] == IDX_W'(e))) begin
            out_q[p][e] <= 1'b1;
          end else if (beat[p] && rlast_i[p] && (rid_slot[p] == IDX_W'(e))) begin
            out_q[p][e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        if (arvalid[p] && arready_i[p] && (arid_slot[p] == IDX_W'(e))) begin
          len_q[p][e]   <= arlen[p][1:0];
          beats_q[p][e] <= '0;
        end else if (beat[p] && (rid_slot[p] == IDX_W'(e))) begin
          beats_q[p][e] <= beats_q[p][e] + 2'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Reserved staging units
  // ===========================================================================

  logic [OWED_W-1:0] key_owed_q;
  logic [OWED_W-1:0] value_owed_q;
  logic [       5:0] reserved;

  assign reserved = u_dut.u_plan.k_push ? u_dut.u_plan.alloc_units_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_owed_q   <= '0;
      value_owed_q <= '0;
    end else begin
      key_owed_q <= key_owed_q + OWED_W'(reserved)
                    - (stage_free_valid_i[0] ? OWED_W'(stage_free_units_i[0]) : '0);
      value_owed_q <= value_owed_q + OWED_W'(reserved)
                      - (stage_free_valid_i[1] ? OWED_W'(stage_free_units_i[1]) : '0);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic      job_legal;
  logic      cl_legal;
  logic      free_legal;
  logic      r_legal;
  logic      hoist_legal;
  logic      hoist_wait_q;
  ew_hoist_t hoist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hoist_wait_q <= 1'b0;
    end else begin
      hoist_wait_q <= hoist_valid && !hoist_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    hoist_q <= hoist_i;
  end

  // A request is held until taken and names a key block's first burst. The
  // read-ahead proof keeps port 0's ARREADY high.
  assign hoist_legal = !(HOIST || CUT) ||
                       ((!(live_q && hoist_wait_q) || (hoist_valid_i && (hoist_i == hoist_q))) &&
                        (hoist_i.addr[8:0] == '0) && (arready_i[0] || !HOIST));

  assign job_legal = (!(live_q && job_wait_q) || (job_valid_i && (job_i == job_q))) &&
                     (!job_valid_i || ((job_i.dcode != 2'd3) && (job_i.page_shift >= 6'd9) &&
                                       (job_i.page_shift <= 6'd16) &&
                                       (job_i.k_base[8:0] == '0) && (job_i.v_base[8:0] == '0)));

  always_comb begin
    cl_legal = 1'b1;
    for (int c = 0; c < EW_CLIENTS; c++) begin
      if (live_q && cl_wait_q[c] && !(cl_req_valid_i[c] && (cl_req_i[c] == cl_req_q[c]))) begin
        cl_legal = 1'b0;
      end
    end
  end

  assign free_legal = (!stage_free_valid_i[0] ||
                       (OWED_W'(stage_free_units_i[0]) <= key_owed_q)) &&
                      (!stage_free_valid_i[1] ||
                       (OWED_W'(stage_free_units_i[1]) <= value_owed_q));

  always_comb begin
    r_legal = 1'b1;
    for (int p = 0; p < 2; p++) begin
      if (rvalid_i[p] && !((32'(rid_i[p]) < ENTRIES) && out_q[p][rid_slot[p]] &&
          (rlast_i[p] == (beats_q[p][rid_slot[p]] == len_q[p][rid_slot[p]])))) begin
        r_legal = 1'b0;
      end
    end
  end

  // A cut is held unchanged until it is cleared
  logic    cut_legal;
  logic    cut_valid_q;
  ew_cut_t cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
    end else begin
      cut_valid_q <= cut.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    cut_q <= cut;
  end

  assign cut_legal = !(cut_valid_q && cut.valid) || (cut == cut_q);

`ifdef FORMAL
  always_comb begin
    m_job_legal  : assume (job_legal);
    m_cl_legal   : assume (cl_legal);
    m_free_legal : assume (free_legal);
    m_r_legal    : assume (r_legal);
    m_hoist_legal: assume (hoist_legal);
    m_cut_legal  : assume (cut_legal);
  end
`else
  m_job_legal  : assume property (@(posedge clk_i) job_legal);
  m_cl_legal   : assume property (@(posedge clk_i) cl_legal);
  m_free_legal : assume property (@(posedge clk_i) free_legal);
  m_r_legal    : assume property (@(posedge clk_i) r_legal);
  m_hoist_legal: assume property (@(posedge clk_i) hoist_legal);
  m_cut_legal  : assume property (@(posedge clk_i) cut_legal);
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_page_land  : cover (stage_wr_valid == 2'b11);
      c_stale_done : cover ((stage_done_valid != '0) && (abort != '0));
      c_client_rsp : cover ((cl_rsp_valid[EW_CL_QUERY] != '0) && (stage_wr_valid != '0));
    end
  end
`else
  c_page_land :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_wr_valid == 2'b11);
  c_stale_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (stage_done_valid != '0) && (abort != '0));
  c_client_rsp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (cl_rsp_valid[EW_CL_QUERY] != '0) && (stage_wr_valid != '0));
`endif

  // ===========================================================================
  // Beat accounting
  // ===========================================================================

  // Kind of every outstanding burst, taken at its AR handshake. A command is
  // touched once it has been aborted or named by a cut, and its page beats
  // may then be discarded. Page beats of an untouched command must land.
  logic [1:0][ENTRIES-1:0]               rec_page_q;
  logic [1:0][ENTRIES-1:0]               rec_hoist_q;
  logic [1:0][ENTRIES-1:0][EW_CMD_W-1:0] rec_cmd_q;
  logic [EW_SLOTS-1:0]                   touched_q;
  logic [EW_SLOTS-1:0]                   touched;
  logic                                  hoist_ar_q;
  logic [1:0]                            land_page_q;
  logic [1:0]                            land_done_q;
  logic [1:0]                            land_client_q;
  logic [1:0]                            land_hoist_q;
  logic [1:0]                            land_any_q;
  logic [1:0]                            land_drop_q;
  logic [1:0][ENTRIES-1:0]               rec_drop_q;
  logic [1:0][ENTRIES-1:0]               drop_now;
  ew_trk_entry_t [1:0]                   ar_entry;

  // The page of a burst is read from its tracker entry at the AR handshake.
  // A burst is dropped once the cut names its page while it is outstanding.
  assign ar_entry[0] = u_dut.g_port[0].u_mgr.u_tracker.entry_q[arid_slot[0]];
  assign ar_entry[1] = u_dut.g_port[1].u_mgr.u_tracker.entry_q[arid_slot[1]];

  logic [1:0][ENTRIES-1:0][EW_PASS_W-1:0]  rec_pass_q;
  logic [1:0][ENTRIES-1:0][EW_LPAGE_W-1:0] rec_lpage_q;
  logic [1:0][ENTRIES-1:0]                 rec_high_q;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        drop_now[p][e] = rec_drop_q[p][e] ||
                         (rec_page_q[p][e] && !rec_hoist_q[p][e] &&
                          cut_drop(cut, rec_high_q[p][e], rec_cmd_q[p][e], rec_pass_q[p][e],
                                   rec_lpage_q[p][e]));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < EW_SLOTS; c++) begin
      touched[c] = touched_q[c] || abort[c] || drop[c] ||
                   (cut.valid && (cut.cmd == EW_CMD_W'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q     <= '0;
      hoist_ar_q    <= 1'b0;
      land_page_q   <= '0;
      land_done_q   <= '0;
      land_client_q <= '0;
      land_hoist_q  <= '0;
      land_any_q    <= '0;
      land_drop_q   <= '0;
    end else begin
      touched_q <= touched;
      if (u_dut.hoist_ar_valid && u_dut.hoist_ar_ready) begin
        hoist_ar_q <= 1'b1;
      end else if (arvalid[0] && arready_i[0]) begin
        hoist_ar_q <= 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        land_page_q[p]   <= beat[p] && rec_page_q[p][rid_slot[p]] && !rec_hoist_q[p][rid_slot[p]] &&
                            !touched[rec_cmd_q[p][rid_slot[p]]];
        land_done_q[p]   <= beat[p] && rlast_i[p] && rec_page_q[p][rid_slot[p]] &&
                            !rec_hoist_q[p][rid_slot[p]] && !touched[rec_cmd_q[p][rid_slot[p]]];
        land_client_q[p] <= beat[p] && !rec_page_q[p][rid_slot[p]];
        land_hoist_q[p]  <= beat[p] && rec_hoist_q[p][rid_slot[p]];
        land_any_q[p]    <= beat[p] && !(rec_page_q[p][rid_slot[p]] &&
                                         !rec_hoist_q[p][rid_slot[p]]);
        land_drop_q[p]   <= beat[p] && drop_now[p][rid_slot[p]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        if (arvalid[p] && arready_i[p] && (arid_slot[p] == IDX_W'(e))) begin
          rec_page_q[p][e]  <= stat_ar_page[p];
          rec_hoist_q[p][e] <= (p == 0) && hoist_ar_q;
          rec_cmd_q[p][e]   <= stat_ar_cmd[p];
          rec_pass_q[p][e]  <= ar_entry[p].pass;
          rec_lpage_q[p][e] <= ar_entry[p].lpage;
          rec_high_q[p][e]  <= ar_entry[p].high;
          rec_drop_q[p][e]  <= stat_ar_page[p] && !((p == 0) && hoist_ar_q) &&
                               cut_drop(cut, ar_entry[p].high, stat_ar_cmd[p], ar_entry[p].pass,
                                        ar_entry[p].lpage);
        end else begin
          rec_drop_q[p][e] <= drop_now[p][e];
        end
      end
    end
  end

  logic [1:0] beat_lands;
  logic [1:0] beat_cause;
  logic [1:0] client_rsp;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      client_rsp[p] = 1'b0;
      for (int c = 0; c < EW_CLIENTS; c++) begin
        client_rsp[p] = client_rsp[p] || cl_rsp_valid[c][p];
      end
      beat_lands[p] = (!land_page_q[p] || stage_wr_valid[p]) &&
                      (!land_done_q[p] || (stage_done_valid[p] && !stage_done[p].stale)) &&
                      (client_rsp[p] == land_client_q[p]) &&
                      (u_dut.port_hoist_beat[p] == land_hoist_q[p]);
      beat_cause[p] = !(land_any_q[p] || land_drop_q[p]) ||
                      (!stage_wr_valid[p] && !stage_done_valid[p]);
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [1:0][EW_ID_W:0] trk_normal;
  logic [1:0][EW_ID_W:0] trk_high;
  logic [1:0][EW_ID_W:0] trk_hoist;
  logic [1:0]            trk_ok;
  logic                  stage_ok;

  assign trk_normal[0] = u_dut.g_port[0].u_mgr.u_tracker.held_normal_q;
  assign trk_normal[1] = u_dut.g_port[1].u_mgr.u_tracker.held_normal_q;
  assign trk_high[0]   = u_dut.g_port[0].u_mgr.u_tracker.held_high_q;
  assign trk_high[1]   = u_dut.g_port[1].u_mgr.u_tracker.held_high_q;
  assign trk_hoist[0]  = u_dut.g_port[0].u_mgr.u_tracker.held_hoist_q;
  assign trk_hoist[1]  = u_dut.g_port[1].u_mgr.u_tracker.held_hoist_q;

  // Every entry is held from its AR to its last beat, normal and high-class
  // entries leave one for the first-key burst, and only port 0 takes it
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      trk_ok[p] = (32'(trk_normal[p]) <= CFG.trk_normal) &&
                  (32'(trk_normal[p]) + 32'(trk_high[p]) <= ENTRIES - 1) &&
                  (trk_hoist[p] <= ((p == 0) ? (EW_ID_W + 1)'(1) : '0)) &&
                  (32'(trk_normal[p]) + 32'(trk_high[p]) + 32'(trk_hoist[p]) ==
                   32'($countones(out_q[p])) + 32'(arvalid[p]));
    end
  end

  assign stage_ok = (32'(u_dut.stage_free_q[0]) + 32'(key_owed_q) == RING_UNITS) &&
                    (32'(u_dut.stage_free_q[1]) + 32'(value_owed_q) == RING_UNITS);

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================

  // Tracker entries and their records, the generators and block queues, and
  // the planner's abort and value block state. Every stale or dropped mark
  // names a touched command.
  logic [ 1:0] inv_ok;
  logic        plan_ok;
  logic [12:0] plan_bad;

  function automatic logic job_ok(input ew_job_t job);
    return (job.dcode != 2'd3) && (job.page_shift >= 6'd9) && (job.page_shift <= 6'd16) &&
           (job.k_base[8:0] == '0) && (job.v_base[8:0] == '0) && !job.susp;
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_inv
    logic [ENTRIES-1:0] held;
    logic [ENTRIES-1:0] ar_hot;
    logic [ENTRIES-1:0] is_normal;
    logic [ENTRIES-1:0] is_high;
    logic [ENTRIES-1:0] is_hoist;
    logic [        9:0] bad;

    always_comb begin
      bad = '0;
      for (int e = 0; e < int'(ENTRIES); e++) begin
        held[e] = !u_dut.g_port[p].u_mgr.u_tracker.free_q[e];
        ar_hot[e] = arvalid[p] && (arid_slot[p] == IDX_W'(e));
        is_normal[e] = held[e] && !u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].high;
        is_high[e]   = held[e] && u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].high &&
                       !u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].hoist;
        is_hoist[e] = held[e] && u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].hoist;
        if (held[e] && u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].hoist &&
            ((p != 0) || !u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].high ||
             u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].page)) begin
          bad[0] = 1'b1;
        end
        if (held[e] && !u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].page &&
            !u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].hoist &&
            (32'(trk_client(u_dut.g_port[p].u_mgr.u_tracker.entry_q[e])) >= EW_CLIENTS)) begin
          bad[1] = 1'b1;
        end
        if (held[e] && u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].page &&
            (u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].stale ||
             u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].drop) &&
            !touched_q[u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].cmd]) begin
          bad[2] = 1'b1;
        end
        if (out_q[p][e] &&
            ((rec_page_q[p][e] != (u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].page ||
                                   u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].hoist)) ||
             (rec_hoist_q[p][e] != u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].hoist) ||
             (rec_cmd_q[p][e] != u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].cmd) ||
             (rec_pass_q[p][e] != u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].pass) ||
             (rec_lpage_q[p][e] != u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].lpage) ||
             (rec_high_q[p][e] != u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].high) ||
             (rec_drop_q[p][e] && !u_dut.g_port[p].u_mgr.u_tracker.entry_q[e].drop))) begin
          bad[3] = 1'b1;
        end
      end
      if ((held != (out_q[p] | ar_hot)) || ((out_q[p] & ar_hot) != '0) ||
          (arvalid[p] && (32'(arid[p]) >= ENTRIES)) ||
          (live_q && (u_dut.g_port[p].u_mgr.u_tracker.free_ok_q !=
                      (u_dut.g_port[p].u_mgr.u_tracker.free_q != '0))) ||
          (u_dut.g_port[p].u_mgr.u_tracker.free_ok_q &&
           ((32'(u_dut.g_port[p].u_mgr.u_tracker.free_idx_q) >= ENTRIES) ||
            !u_dut.g_port[p].u_mgr.u_tracker.free_q[
                u_dut.g_port[p].u_mgr.u_tracker.free_idx_q[IDX_W-1:0]])) ||
          (32'(trk_normal[p]) != 32'($countones(
              is_normal
          ))) || (32'(trk_high[p]) != 32'($countones(
              is_high
          ))) || (32'(trk_hoist[p]) != 32'($countones(
              is_hoist
          ))) || (live_q != u_dut.g_port[p].u_mgr.run_q)) begin
        bad[4] = 1'b1;
      end

      // The AR register and the statistics that the records take
      if (arvalid[p] &&
          ((u_dut.g_port[p].u_mgr.ar_page_q !=
            (u_dut.g_port[p].u_mgr.u_tracker.entry_q[arid_slot[p]].page ||
             u_dut.g_port[p].u_mgr.u_tracker.entry_q[arid_slot[p]].hoist)) ||
           (u_dut.g_port[p].u_mgr.ar_cmd_q !=
            u_dut.g_port[p].u_mgr.u_tracker.entry_q[arid_slot[p]].cmd) ||
           ((p == 0) && (hoist_ar_q != u_dut.g_port[p].u_mgr.u_tracker.entry_q[arid_slot[p]].hoist)) ||
           (araddr[p][8] != p[0]))) begin
        bad[5] = 1'b1;
      end
      if ((p == 0) && hoist_ar_q && !arvalid[p]) begin
        bad[6] = 1'b1;
      end

      // Generator and block queue
      if (u_dut.g_port[p].u_mgr.gen_valid_q &&
          ((u_dut.g_port[p].u_mgr.gen_rel_q[0] != p[0]) ||
           (u_dut.g_port[p].u_mgr.gen_base_q[8:0] != '0) ||
           (u_dut.g_port[p].u_mgr.gen_addr_q != u_dut.g_port[p].u_mgr.gen_base_q +
            (EW_ADDR_W'(u_dut.g_port[p].u_mgr.gen_rel_q) << 8)) ||
           (u_dut.g_port[p].u_mgr.gen_stale_q &&
            !touched_q[u_dut.g_port[p].u_mgr.gen_cmd_q]))) begin
        bad[7] = 1'b1;
      end
      for (int i = 0; i < 2; i++) begin
        if (((u_dut.g_port[p].u_mgr.queue_count_q == 2'd2) ||
             ((u_dut.g_port[p].u_mgr.queue_count_q == 2'd1) &&
              (u_dut.g_port[p].u_mgr.queue_rd_q == i[0]))) &&
            ((u_dut.g_port[p].u_mgr.queue_q[i].addr[8:0] != '0) ||
             (u_dut.g_port[p].u_mgr.queue_q[i].stale &&
              !touched_q[u_dut.g_port[p].u_mgr.queue_q[i].cmd]))) begin
          bad[8] = 1'b1;
        end
      end
      if ((u_dut.g_port[p].u_mgr.queue_count_q > 2'd2) ||
          ((u_dut.g_port[p].u_mgr.queue_count_q == 2'd1) !=
           (u_dut.g_port[p].u_mgr.queue_rd_q != u_dut.g_port[p].u_mgr.queue_wr_q))) begin
        bad[9] = 1'b1;
      end
    end

    assign inv_ok[p] = (bad == '0);
  end

  always_comb begin
    // Run flags
    plan_bad[0] = (live_q != u_dut.run_q);
    plan_bad[1] = (live_q != u_dut.u_plan.run_q);

    // First-key burst held, or its last beat on its way, while the buffer waits
    plan_bad[2]  = (32'(trk_hoist[0]) +
                    32'(u_dut.g_port[0].u_mgr.hoist_q && u_dut.g_port[0].u_mgr.last_q)) !=
                   32'(u_dut.hoist_busy_q && u_dut.hoist_sent_q && !u_dut.hoist_landed_q);
    plan_bad[3]  = u_dut.g_port[0].u_mgr.hoist_q &&
                   !(u_dut.hoist_busy_q && u_dut.hoist_sent_q && !u_dut.hoist_landed_q);
    plan_bad[4]  = u_dut.hoist_busy_q && ((u_dut.hoist_landed_q && !u_dut.hoist_sent_q) ||
                                          (u_dut.hoist_bound_q && u_dut.hoist_drop_q) ||
                                          (u_dut.hoist_addr_q[8:0] != '0));

    // Staging counters and the planner's own
    plan_bad[5] = 32'(u_dut.stage_free_q[0]) != 32'(u_dut.u_plan.kfree_q);
    plan_bad[6] = 32'(u_dut.stage_free_q[1]) != 32'(u_dut.u_plan.vfree_q);

    // Intake, allocation and waiting value blocks
    plan_bad[7] = u_dut.u_plan.u_in_skid.main_valid_q && !job_ok(u_dut.u_plan.u_in_skid.main_q);
    plan_bad[8]  = u_dut.u_plan.u_in_skid.skid_valid_q &&
                   !(u_dut.u_plan.u_in_skid.main_valid_q && job_ok(u_dut.u_plan.u_in_skid.skid_q));
    plan_bad[9]  = u_dut.u_plan.alloc_valid_q && ((u_dut.u_plan.alloc_kaddr_q[8:0] != '0) ||
                                                  (u_dut.u_plan.alloc_vaddr_q[8:0] != '0));
    plan_bad[10] = u_dut.u_plan.vpend_valid_q && ((u_dut.u_plan.vpend_q.addr[8:0] != '0) ||
                   (u_dut.u_plan.vpend_q.stale && !touched_q[u_dut.u_plan.vpend_q.cmd]));
    plan_bad[11] = u_dut.u_plan.vdue_valid_q && ((u_dut.u_plan.vdue_q.addr[8:0] != '0) ||
                   (u_dut.u_plan.vdue_q.stale && !touched_q[u_dut.u_plan.vdue_q.cmd]));

    // Kept aborts
    plan_bad[12] = 1'b0;
    for (int c = 0; c < EW_SLOTS; c++) begin
      if (u_dut.u_plan.aborted_q[c] && !touched_q[c]) begin
        plan_bad[12] = 1'b1;
      end
    end
  end

  assign plan_ok = (plan_bad == '0);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic       reset_quiet;
  logic [1:0] ar_fresh;
  logic [1:0] ar_hold;
  logic [1:0] land_one;
  logic       grant_legal;

  // With ARREADY high, the AR of a kept request is taken HOIST_BOUND cycles
  // after the request's handshake at the latest
  localparam logic [3:0] HOIST_BOUND = 4'd2;

  logic                 replay_q;
  logic                 hoist_pend_q;
  logic [          3:0] hoist_age_q;
  logic [EW_ADDR_W-1:0] hoist_addr_q;
  logic                 hoist_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q     <= 1'b0;
      hoist_pend_q <= 1'b0;
      hoist_age_q  <= '0;
    end else begin
      replay_q <= u_dut.replay_valid && u_dut.replay_ready;
      if (u_dut.hoist_keep) begin
        hoist_pend_q <= 1'b1;
        hoist_age_q  <= 4'd1;
      end else if (arvalid[0] && arready_i[0] && (araddr[0] == hoist_addr_q)) begin
        hoist_pend_q <= 1'b0;
      end else if (hoist_pend_q && (hoist_age_q != '1)) begin
        hoist_age_q <= hoist_age_q + 4'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_dut.hoist_keep) begin
      hoist_addr_q <= hoist_i.addr;
    end
  end

  // The bound needs ARREADY high, so the cut proof leaves it out
  assign hoist_bound = !HOIST || !hoist_pend_q || (hoist_age_q < HOIST_BOUND) ||
                       ((hoist_age_q == HOIST_BOUND) && arvalid[0] &&
                        (araddr[0] == hoist_addr_q));

`ifdef FORMAL
  always_comb begin
    if (rst_ni && HOIST) begin
      c_hoist_ar   : cover (hoist_pend_q && arvalid[0] && (araddr[0] == hoist_addr_q));
      c_replay_end : cover (u_dut.replay_end);
    end
    if (rst_ni && CUT) begin
      c_cut_drop   : cover (beat_q[0] && !stage_wr_valid[0] && !client_rsp[0] &&
                            !u_dut.port_hoist_beat[0] && cut.valid);
      c_cut_replay : cover (u_dut.replay_end && cut.valid);
      c_cut_land   : cover ((stage_wr_valid == 2'b11) && cut.valid);
      c_drop_beat  : cover (land_drop_q != '0);
    end
  end
`endif

  assign reset_quiet = (arvalid == '0) && (rready == '0) && !job_ready &&
                       (cl_req_ready == '0) && (stage_wr_valid == '0) &&
                       (stage_done_valid == '0) && !stage_page_valid && (cl_rsp_valid == '0);

  always_comb begin
    grant_legal = ((cl_req_ready & ~cl_req_valid_i) == '0);
    for (int p = 0; p < 2; p++) begin
      ar_fresh[p] = !arvalid[p] ||
                    ((32'(arid[p]) < ENTRIES) && !out_q[p][arid_slot[p]] &&
                     (araddr[p][8] == p[0]) && (arsize[p] == 3'd6) && (arburst[p] == 2'b01));
      ar_hold[p]  = !(live_q && ar_wait_q[p]) ||
                    (arvalid[p] && (arid[p] == arid_q[p]) && (araddr[p] == araddr_q[p]) &&
                     (arlen[p] == arlen_q[p]));
      land_one[p] = 1'b1;
      if (stage_wr_valid[p] || stage_done_valid[p]) begin
        land_one[p] = beat_q[p] || ((p == 0) && replay_q);
      end
      for (int c = 0; c < EW_CLIENTS; c++) begin
        if (cl_rsp_valid[c][p] && (!beat_q[p] || stage_wr_valid[p])) begin
          land_one[p] = 1'b0;
        end
      end
      if ($countones({cl_rsp_valid[0][p], cl_rsp_valid[1][p], cl_rsp_valid[2][p],
                      cl_rsp_valid[3][p], cl_rsp_valid[4][p]}) > 1) begin
        land_one[p] = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_ar_fresh    : assert (ar_fresh == 2'b11);
      f_ar_hold     : assert (ar_hold == 2'b11);
      f_rready      : assert (!live_q || (rready == {1'b1, !u_dut.replay_valid}));
      f_grant_legal : assert (grant_legal);
      f_land_one    : assert (land_one == 2'b11);
      f_hoist_bound : assert (hoist_bound);
      if (CUT) begin
        f_beat_lands  : assert (beat_lands == 2'b11);
        f_beat_cause  : assert (beat_cause == 2'b11);
        f_trk_counts  : assert (trk_ok == 2'b11);
        f_stage_count : assert (stage_ok);
        f_inv_ok : assert (inv_ok == 2'b11);
        f_plan_ok : assert (plan_ok);
      end
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_ar_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fresh == 2'b11);
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (arvalid[0] && !arready_i[0]) |=> arvalid[0] && $stable(arid[0]) && $stable(araddr[0]) &&
                                      $stable(arlen[0]));
  a_ar_hold_port1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (arvalid[1] && !arready_i[1]) |=> arvalid[1] && $stable(arid[1]) && $stable(araddr[1]) &&
                                      $stable(arlen[1]));
  a_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> rready == {1'b1, !u_dut.replay_valid});
  a_grant_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_legal);
  a_land_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_one == 2'b11);
  a_hoist_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hoist_bound);
  a_beat_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_lands == 2'b11);
  a_beat_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_cause == 2'b11);
  a_trk_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_ok == 2'b11);
  a_stage_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_ok);
  a_inv_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ok == 2'b11);
  a_plan_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_ok);
`endif

endmodule
