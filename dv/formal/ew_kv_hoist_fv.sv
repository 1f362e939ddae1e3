// =============================================================================
// ew_kv_hoist_fv.sv
// Formal wrapper for the first key read of ew_kv_fetch
// =============================================================================

module ew_kv_hoist_fv
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t CFG   = EW_CFG_SMALL,
    parameter bit      ORDER = 1'b1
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

  logic                                           job_ready;
  logic           [EW_CLIENTS-1:0]                cl_req_ready;
  logic           [EW_CLIENTS-1:0][          1:0] cl_rsp_valid;
  ew_rd_rsp_t     [           1:0]                cl_rsp;
  logic           [           1:0][  EW_ID_W-1:0] arid;
  logic           [           1:0][EW_ADDR_W-1:0] araddr;
  logic           [           1:0][          7:0] arlen;
  logic           [           1:0][          2:0] arsize;
  logic           [           1:0][          1:0] arburst;
  logic           [           1:0]                arvalid;
  logic           [           1:0]                rready;
  logic           [           1:0]                stage_wr_valid;
  ew_stage_wr_t   [           1:0]                stage_wr;
  logic           [           1:0]                stage_done_valid;
  ew_stage_done_t [           1:0]                stage_done;
  logic                                           stage_page_valid;
  ew_stage_page_t                                 stage_page;
  logic           [  EW_SLOTS-1:0]                abort;
  logic           [           1:0]                stat_ar_page;
  logic           [           1:0]                stat_ar_key;
  logic           [           1:0][ EW_CMD_W-1:0] stat_ar_cmd;
  logic                                           stat_trk_stall;
  logic                                           stat_stage_stall;
  logic                                           hoist_ready;

  ew_kv_fetch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready),
      .job_i             (job_i),
      .cut_i             (cut_i),
      .accept_i          (accept_i),
      .hoist_valid_i     (hoist_valid_i),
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
      .drop_i            (drop_i),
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

  logic                        live_q;
  logic                        job_wait_q;
  ew_job_t                     job_q;
  logic       [EW_CLIENTS-1:0] cl_wait_q;
  ew_rd_req_t [EW_CLIENTS-1:0] cl_req_q;
  logic                        hoist_wait_q;
  ew_hoist_t                   hoist_q;
  logic                        cut_valid_q;
  ew_cut_t                     cut_q;
  logic       [           1:0] beat;

  assign beat = rvalid_i & rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      job_wait_q   <= 1'b0;
      cl_wait_q    <= '0;
      hoist_wait_q <= 1'b0;
      cut_valid_q  <= 1'b0;
    end else begin
      live_q       <= 1'b1;
      job_wait_q   <= job_valid_i && !job_ready;
      cl_wait_q    <= cl_req_valid_i & ~cl_req_ready;
      hoist_wait_q <= hoist_valid_i && !hoist_ready;
      cut_valid_q  <= cut_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    job_q    <= job_i;
    cl_req_q <= cl_req_i;
    hoist_q  <= hoist_i;
    cut_q    <= cut_i;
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
  // Command slots
  // ===========================================================================

  // Per slot, the request of its high command (presented, taken) and its
  // first job (at the job port, taken by the planner). A slot starts its next
  // command once both the request and the first job have been taken, and the
  // next request may come in that cycle.
  logic [EW_SLOTS-1:0] shown_q;
  logic [EW_SLOTS-1:0] taken_q;
  logic [EW_SLOTS-1:0] entered_q;
  logic [EW_SLOTS-1:0] passed_q;
  logic [EW_SLOTS-1:0] restart;
  logic [EW_SLOTS-1:0] passed_now;
  logic                hoist_take;
  logic                first_in;

  assign hoist_take = hoist_valid_i && hoist_ready;
  assign first_in   = job_valid_i && job_ready && job_i.cmd_first && job_i.high;

  always_comb begin
    for (int c = 0; c < EW_SLOTS; c++) begin
      restart[c] = taken_q[c] && passed_q[c];
      passed_now[c] = (passed_q[c] && !restart[c]) ||
                      (u_dut.first_take && u_dut.first_valid && (u_dut.first_cmd == EW_CMD_W'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q   <= '0;
      taken_q   <= '0;
      entered_q <= '0;
      passed_q  <= '0;
    end else begin
      for (int c = 0; c < EW_SLOTS; c++) begin
        shown_q[c]   <= (shown_q[c] && !restart[c]) ||
                        (hoist_valid_i && (hoist_i.cmd == EW_CMD_W'(c)));
        taken_q[c] <= (taken_q[c] && !restart[c]) || (hoist_take && (hoist_i.cmd == EW_CMD_W'(c)));
        entered_q[c] <= (entered_q[c] && !restart[c]) || (first_in && (job_i.cmd == EW_CMD_W'(c)));
        passed_q[c] <= passed_now[c];
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic job_legal;
  logic cl_legal;
  logic free_legal;
  logic r_legal;
  logic hoist_legal;
  logic order_legal;
  logic cut_legal;

  // A request is held until taken and names a key block's first burst, and
  // port 0 accepts every AR, as the bound requires
  assign hoist_legal = (!(live_q && hoist_wait_q) || (hoist_valid_i && (hoist_i == hoist_q))) &&
                       (hoist_i.addr[8:0] == '0) && arready_i[0];

  // One request per high command, and its first job only after the request
  // has been presented. The bound alone is proved without this rule.
  assign order_legal = !ORDER || ((!hoist_valid_i || !taken_q[hoist_i.cmd] ||
                                   passed_q[hoist_i.cmd]) &&
                                  (!(job_valid_i && job_i.cmd_first && job_i.high) ||
                                   (shown_q[job_i.cmd] && !entered_q[job_i.cmd])));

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

  assign cut_legal = !(cut_valid_q && cut_i.valid) || (cut_i == cut_q);

`ifdef FORMAL
  always_comb begin
    m_job_legal : assume (job_legal);
    m_cl_legal : assume (cl_legal);
    m_free_legal : assume (free_legal);
    m_r_legal : assume (r_legal);
    m_hoist_legal : assume (hoist_legal);
    m_order_legal : assume (order_legal);
    m_cut_legal : assume (cut_legal);
  end
`else
  m_job_legal :
  assume property (@(posedge clk_i) job_legal);
  m_cl_legal :
  assume property (@(posedge clk_i) cl_legal);
  m_free_legal :
  assume property (@(posedge clk_i) free_legal);
  m_r_legal :
  assume property (@(posedge clk_i) r_legal);
  m_hoist_legal :
  assume property (@(posedge clk_i) hoist_legal);
  m_order_legal :
  assume property (@(posedge clk_i) order_legal);
  m_cut_legal :
  assume property (@(posedge clk_i) cut_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The AR of a kept request is taken HOIST_BOUND cycles after the request's
  // handshake at the latest
  localparam logic [3:0] HOIST_BOUND = 4'd2;

  logic                 hoist_go;
  logic                 hoist_ar_q;
  logic                 hoist_pend_q;
  logic [          3:0] hoist_age_q;
  logic [EW_ADDR_W-1:0] hoist_addr_q;
  logic                 hoist_free;
  logic                 hoist_kept;
  logic                 hoist_bound;

  assign hoist_go = u_dut.hoist_ar_valid && u_dut.hoist_ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hoist_ar_q   <= 1'b0;
      hoist_pend_q <= 1'b0;
      hoist_age_q  <= '0;
    end else begin
      hoist_ar_q <= hoist_go;
      if (u_dut.hoist_keep) begin
        hoist_pend_q <= 1'b1;
        hoist_age_q  <= 4'd1;
      end else if (arvalid[0] && arready_i[0] && hoist_ar_q) begin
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

  // Command of the kept request and whether it was aborted after the keep
  logic                kept_abort_q;
  logic [EW_CMD_W-1:0] kept_cmd_q;
  logic                stale_cause;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_abort_q <= 1'b0;
    end else if (u_dut.hoist_keep) begin
      kept_abort_q <= 1'b0;
    end else if (abort[kept_cmd_q]) begin
      kept_abort_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_dut.hoist_keep) begin
      kept_cmd_q <= hoist_i.cmd;
    end
  end

  // A held burst is marked stale only by an abort of its own command after
  // its request was kept
  assign stale_cause = !u_dut.hoist_busy_q ||
                       ((u_dut.hoist_cmd_q == kept_cmd_q) &&
                        (!u_dut.hoist_stale_q || kept_abort_q));

  // A free buffer takes a request at once, and a request taken before its
  // command's first job has left the planner is kept
  assign hoist_free = !live_q || u_dut.hoist_busy_q || hoist_ready;
  assign hoist_kept = !hoist_take || passed_now[hoist_i.cmd] || u_dut.hoist_keep;
  assign hoist_bound = !hoist_pend_q || (hoist_age_q < HOIST_BOUND) ||
                       ((hoist_age_q == HOIST_BOUND) && arvalid[0] && hoist_ar_q &&
                        (araddr[0] == hoist_addr_q));

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================

  localparam int unsigned CNT_W = EW_ID_W + 1;

  logic [ENTRIES-1:0] trk_free;
  logic [ENTRIES-1:0] trk_held;
  logic [ENTRIES-1:0] trk_normal;
  logic [ENTRIES-1:0] trk_high;
  logic [ENTRIES-1:0] trk_hoist;
  logic [ENTRIES-1:0] trk_ar;
  logic [ENTRIES-1:0] trk_odd;
  logic               trk_ok;
  logic               buf_ok;
  logic               slot_ok;
  logic               pend_ok;

  assign trk_free = u_dut.g_port[0].u_mgr.u_tracker.free_q;

  always_comb begin
    for (int e = 0; e < int'(ENTRIES); e++) begin
      trk_held[e] = !trk_free[e];
      trk_normal[e] = trk_held[e] && !u_dut.g_port[0].u_mgr.u_tracker.entry_q[e].high;
      trk_high[e]   = trk_held[e] && u_dut.g_port[0].u_mgr.u_tracker.entry_q[e].high &&
                      !u_dut.g_port[0].u_mgr.u_tracker.entry_q[e].hoist;
      trk_hoist[e] = trk_held[e] && u_dut.g_port[0].u_mgr.u_tracker.entry_q[e].hoist;
      trk_odd[e] = trk_hoist[e] && !u_dut.g_port[0].u_mgr.u_tracker.entry_q[e].high;
      trk_ar[e] = arvalid[0] && (arid_slot[0] == IDX_W'(e));
    end
  end

  // Port 0 tracker: entries held from the AR to the last beat, class
  // counters equal to the held entries, one left for the first-key burst
  assign trk_ok = (trk_held == (out_q[0] | trk_ar)) && (trk_odd == '0) && ((out_q[0] & trk_ar) == '0) &&
                  (!arvalid[0] || (32'(arid[0]) < ENTRIES)) &&
                  (!live_q || (u_dut.g_port[0].u_mgr.u_tracker.free_ok_q == (trk_free != '0))) &&
                  (!u_dut.g_port[0].u_mgr.u_tracker.free_ok_q ||
                   ((32'(u_dut.g_port[0].u_mgr.u_tracker.free_idx_q) < ENTRIES) &&
                    trk_free[u_dut.g_port[0].u_mgr.u_tracker.free_idx_q[IDX_W-1:0]])) &&
                  (32'(u_dut.g_port[0].u_mgr.u_tracker.held_normal_q) ==
                   32'($countones(
      trk_normal
  ))) && (32'(u_dut.g_port[0].u_mgr.u_tracker.held_high_q) == 32'($countones(
      trk_high
  ))) && (32'(u_dut.g_port[0].u_mgr.u_tracker.held_hoist_q) == 32'($countones(
      trk_hoist
  ))) && (32'($countones(
      trk_normal
  )) + 32'($countones(
      trk_high
  )) <= ENTRIES - 1) && (hoist_ar_q == (arvalid[0] && trk_hoist[arid_slot[0]]));

  // The first-key burst is held in the tracker, or its last beat is on its
  // way to the buffer, exactly while the buffer waits for it
  assign buf_ok = (32'(u_dut.g_port[0].u_mgr.u_tracker.held_hoist_q) +
                   32'(u_dut.g_port[0].u_mgr.hoist_q && u_dut.g_port[0].u_mgr.last_q) ==
                   32'(u_dut.hoist_busy_q && u_dut.hoist_sent_q && !u_dut.hoist_landed_q)) &&
                  (!u_dut.g_port[0].u_mgr.hoist_q ||
                   (u_dut.hoist_busy_q && u_dut.hoist_sent_q && !u_dut.hoist_landed_q)) &&
                  (live_q == u_dut.run_q);

  // Slot phases against the buffer and the planner's first jobs
  logic [EW_SLOTS-1:0][1:0] plan_first;
  logic [EW_SLOTS-1:0]      holding;

  always_comb begin
    for (int c = 0; c < EW_SLOTS; c++) begin
      plan_first[c] = 2'(u_dut.u_plan.u_in_skid.main_valid_q &&
                         u_dut.u_plan.u_in_skid.main_q.cmd_first &&
                         u_dut.u_plan.u_in_skid.main_q.high &&
                         (u_dut.u_plan.u_in_skid.main_q.cmd == EW_CMD_W'(c))) +
                      2'(u_dut.u_plan.u_in_skid.skid_valid_q &&
                         u_dut.u_plan.u_in_skid.skid_q.cmd_first &&
                         u_dut.u_plan.u_in_skid.skid_q.high &&
                         (u_dut.u_plan.u_in_skid.skid_q.cmd == EW_CMD_W'(c))) +
                      2'(u_dut.first_valid && (u_dut.first_cmd == EW_CMD_W'(c)));
      holding[c]    = u_dut.hoist_busy_q && (u_dut.hoist_cmd_q == EW_CMD_W'(c)) &&
                      !u_dut.hoist_bound_q && !u_dut.hoist_drop_q;
    end
  end

  always_comb begin
    slot_ok = (!u_dut.u_plan.u_in_skid.skid_valid_q || u_dut.u_plan.u_in_skid.main_valid_q);
    for (int c = 0; c < EW_SLOTS; c++) begin
      if ((entered_q[c] && !shown_q[c]) || (passed_q[c] && !entered_q[c]) ||
          (taken_q[c] && !shown_q[c]) ||
          (u_dut.hoist_seen_q[c] != (passed_q[c] && !taken_q[c])) ||
          (holding[c] != (taken_q[c] && !passed_q[c])) ||
          (plan_first[c] != 2'(entered_q[c] && !passed_q[c]))) begin
        slot_ok = 1'b0;
      end
    end
  end

  // A kept request is one or two cycles old until its AR is taken
  assign pend_ok = !hoist_pend_q ||
                   ((hoist_age_q == 4'd1) && u_dut.hoist_busy_q && !u_dut.hoist_sent_q &&
                    (u_dut.hoist_addr_q == hoist_addr_q)) ||
                   ((hoist_age_q == 4'd2) && u_dut.hoist_busy_q && u_dut.hoist_sent_q &&
                    hoist_ar_q && arvalid[0] && (araddr[0] == hoist_addr_q));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_hoist_ar : cover (hoist_pend_q && arvalid[0] && hoist_ar_q && (araddr[0] == hoist_addr_q));
      c_late_drop : cover (hoist_take && !u_dut.hoist_keep);
      c_replay_end : cover (u_dut.replay_end);
    end
  end

  always_comb begin
    if (rst_ni) begin
      f_hoist_free : assert (hoist_free);
      f_hoist_kept : assert (!ORDER || hoist_kept);
      f_hoist_bound : assert (hoist_bound);
      f_trk_ok : assert (trk_ok);
      f_buf_ok : assert (buf_ok);
      f_slot_ok : assert (!ORDER || slot_ok);
      f_pend_ok : assert (pend_ok);
      f_stale_bound : assert (!u_dut.hoist_stale_q || u_dut.hoist_bound_q);
      f_stale_cause : assert (stale_cause);
    end
  end
`else
  a_hoist_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && !u_dut.hoist_busy_q |-> hoist_ready);
  a_hoist_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hoist_take && !passed_now[hoist_i.cmd] |-> u_dut.hoist_keep);
  a_hoist_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.hoist_keep |=> ##1 arvalid[0] && hoist_ar_q && (araddr[0] == $past(
      hoist_i.addr, 2
  )));
  a_trk_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_ok);
  a_buf_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_ok);
  a_slot_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok);
  a_pend_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_ok);
  a_stale_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.hoist_stale_q |-> u_dut.hoist_bound_q);
  a_stale_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_cause);
`endif

endmodule
