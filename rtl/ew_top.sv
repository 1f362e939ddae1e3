// =============================================================================
// ew_top.sv
// Englewood-PAE paged-KV decode attention engine
// =============================================================================

// Build selection, set by the file lists of the shipped builds
`ifndef EW_TOP_CFG
`define EW_TOP_CFG EW_CFG_DEFAULT
`endif

module ew_top
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = `EW_TOP_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR port
    input  logic [11:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [11:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    // Read port 0
    output logic [  EW_ID_W-1:0] m_axi_rd0_arid_o,
    output logic [EW_ADDR_W-1:0] m_axi_rd0_araddr_o,
    output logic [          7:0] m_axi_rd0_arlen_o,
    output logic [          2:0] m_axi_rd0_arsize_o,
    output logic [          1:0] m_axi_rd0_arburst_o,
    output logic                 m_axi_rd0_arvalid_o,
    input  logic                 m_axi_rd0_arready_i,
    input  logic [  EW_ID_W-1:0] m_axi_rd0_rid_i,
    input  logic [EW_DATA_W-1:0] m_axi_rd0_rdata_i,
    input  logic [          1:0] m_axi_rd0_rresp_i,
    input  logic                 m_axi_rd0_rlast_i,
    input  logic                 m_axi_rd0_rvalid_i,
    output logic                 m_axi_rd0_rready_o,

    // Read port 1
    output logic [  EW_ID_W-1:0] m_axi_rd1_arid_o,
    output logic [EW_ADDR_W-1:0] m_axi_rd1_araddr_o,
    output logic [          7:0] m_axi_rd1_arlen_o,
    output logic [          2:0] m_axi_rd1_arsize_o,
    output logic [          1:0] m_axi_rd1_arburst_o,
    output logic                 m_axi_rd1_arvalid_o,
    input  logic                 m_axi_rd1_arready_i,
    input  logic [  EW_ID_W-1:0] m_axi_rd1_rid_i,
    input  logic [EW_DATA_W-1:0] m_axi_rd1_rdata_i,
    input  logic [          1:0] m_axi_rd1_rresp_i,
    input  logic                 m_axi_rd1_rlast_i,
    input  logic                 m_axi_rd1_rvalid_i,
    output logic                 m_axi_rd1_rready_o,

    // Write port
    output logic [  EW_ID_W-1:0] m_axi_wr_awid_o,
    output logic [EW_ADDR_W-1:0] m_axi_wr_awaddr_o,
    output logic [          7:0] m_axi_wr_awlen_o,
    output logic [          2:0] m_axi_wr_awsize_o,
    output logic [          1:0] m_axi_wr_awburst_o,
    output logic                 m_axi_wr_awvalid_o,
    input  logic                 m_axi_wr_awready_i,
    output logic [EW_DATA_W-1:0] m_axi_wr_wdata_o,
    output logic [EW_STRB_W-1:0] m_axi_wr_wstrb_o,
    output logic                 m_axi_wr_wlast_o,
    output logic                 m_axi_wr_wvalid_o,
    input  logic                 m_axi_wr_wready_i,
    input  logic [  EW_ID_W-1:0] m_axi_wr_bid_i,
    input  logic [          1:0] m_axi_wr_bresp_i,
    input  logic                 m_axi_wr_bvalid_i,
    output logic                 m_axi_wr_bready_o,

    output logic irq_o
);

  localparam int SLOTS = 1 << EW_CMD_W;

  logic rst_n;

  ew_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================

  // Read clients
  logic           [EW_CLIENTS-1:0]                                cl_req_valid;
  logic           [EW_CLIENTS-1:0]                                cl_req_ready;
  ew_rd_req_t     [EW_CLIENTS-1:0]                                cl_req;
  logic           [EW_CLIENTS-1:0][            1:0]               cl_rsp_valid;
  ew_rd_rsp_t     [           1:0]                                cl_rsp;

  // Commands and passes
  logic                                                           cmd_valid;
  logic                                                           cmd_ready;
  ew_cmd_t                                                        cmd;
  logic                                                           pass_valid;
  logic                                                           pass_ready;
  ew_pass_t                                                       pass;
  logic           [          15:0]                                part_default;
  logic           [     SLOTS-1:0]                                abort_walk;
  logic           [     SLOTS-1:0]                                abort_fetch;
  logic           [     SLOTS-1:0]                                abort_scale;
  logic           [     SLOTS-1:0]                                abort_app;
  logic           [     SLOTS-1:0]                                abort_query;
  logic           [     SLOTS-1:0][  EW_PASS_W-1:0]               abort_query_pass;
  logic           [     SLOTS-1:0][            1:0]               abort_query_resp;
  logic           [     SLOTS-1:0]                                abort_write;
  logic           [     SLOTS-1:0]                                drop;
  logic           [     SLOTS-1:0][  EW_PASS_W-1:0]               drop_pass;
  logic           [     SLOTS-1:0][            1:0]               drop_resp;
  logic           [     SLOTS-1:0]                                walk_abort;
  logic           [     SLOTS-1:0][  EW_PASS_W-1:0]               walk_abort_pass;
  logic           [     SLOTS-1:0][            1:0]               walk_abort_resp;
  logic           [          31:0]                                starve_limit;
  logic           [          15:0]                                starve_pages;

  // Preemption
  logic                                                           sched_cmd_valid;
  logic                                                           sched_cmd_ready;
  logic                                                           susp_req;
  logic           [  EW_CMD_W-1:0]                                susp_cmd;
  ew_cut_t                                                        cut;
  logic                                                           cut_clear;
  logic                                                           marker_done;
  logic                                                           marker_fail;
  logic                                                           page_done;
  ew_job_t                                                        page_done_job;
  logic                                                           save_done;
  logic           [           1:0]                                save_slot;
  logic                                                           save_bank;
  logic           [           1:0]                                save_bank_slot;
  logic                                                           hoist_valid;
  logic                                                           hoist_ready;
  ew_hoist_t                                                      hoist;
  logic                                                           stat_preempt;
  logic                                                           stat_resume;

  // Suspend images
  logic                                                           susp_save_valid;
  logic                                                           susp_save_ready;
  ew_drain_t                                                      susp_save;
  logic                                                           susp_rowst_valid;
  logic                                                           susp_rowst_ready;
  ew_rowstate_t                                                   susp_rowst;
  logic           [   EW_ROWS-1:0][     EW_M_W-1:0]               susp_bank_m;
  logic           [   EW_ROWS-1:0][           31:0]               susp_bank_l;
  logic           [   EW_ROWS-1:0]                                susp_bank_seen;
  logic           [   EW_ROWS-1:0][     EW_M_W-1:0]               rowst_bank_m;
  logic           [   EW_ROWS-1:0][           31:0]               rowst_bank_l;
  logic           [   EW_ROWS-1:0]                                rowst_bank_seen;
  logic                                                           restore_req_valid;
  logic                                                           restore_req_ready;
  ew_job_t                                                        restore_req;
  logic                                                           restore_valid;
  logic                                                           restore_ready;
  logic                                                           restore_bank;
  logic                                                           restore_last;
  logic           [           2:0]                                restore_row;
  logic           [           1:0]                                restore_acc;
  ew_wacc_t       [  EW_LANES-1:0]                                restore_data;
  ew_status_e                                                     restore_err;
  logic           [          31:0]                                restore_detail;
  logic                                                           restore_rowst_valid;
  ew_rowstate_t                                                   restore_rowst;
  logic           [   EW_ROWS-1:0][     EW_M_W-1:0]               restore_bank_m;
  logic           [   EW_ROWS-1:0][           31:0]               restore_bank_l;
  logic           [   EW_ROWS-1:0]                                restore_bank_seen;

  // Page jobs
  logic                                                           sched_job_valid;
  logic                                                           sched_job_ready;
  ew_job_t                                                        sched_job;
  logic                                                           walk_job_valid;
  logic                                                           walk_job_ready;
  ew_job_t                                                        walk_job;

  // Staging
  logic           [           1:0]                                stage_wr_valid;
  ew_stage_wr_t   [           1:0]                                stage_wr;
  logic           [           1:0]                                stage_done_valid;
  ew_stage_done_t [           1:0]                                stage_done;
  logic                                                           stage_page_valid;
  logic                                                           stage_page_ready;
  ew_stage_page_t                                                 stage_page;
  logic           [           1:0]                                stage_free_valid;
  logic           [           1:0][            5:0]               stage_free_units;

  // Compute streams
  logic                                                           key_valid;
  logic                                                           key_ready;
  ew_kchunk_t                                                     key;
  logic           [          31:0]                                key_kscale;
  logic           [          31:0]                                key_vscale;
  logic                                                           val_valid;
  logic                                                           val_ready;
  ew_vchunk_t                                                     val;
  logic                                                           score_valid;
  logic                                                           score_ready;
  ew_score_t                                                      score;
  logic           [          31:0]                                score_vscale;
  logic                                                           prob_valid;
  logic                                                           prob_ready;
  ew_prob_t                                                       prob;
  logic                                                           rowst_valid;
  logic                                                           rowst_ready;
  ew_rowstate_t                                                   rowst;
  logic                                                           drain_valid;
  logic                                                           drain_ready;
  ew_drain_t                                                      drain;

  // Partition merge terms beside the probabilities
  logic           [   EW_ROWS-1:0]                                part_seen;
  logic           [   EW_ROWS-1:0]                                bank_seen;
  logic           [   EW_ROWS-1:0][EW_WACC_EXP_W:0]               bank_shift;
  logic           [   EW_ROWS-1:0][EW_WACC_EXP_W:0]               part_shift;

  // Query store
  logic                                                           q_valid;
  ew_qinfo_t                                                      q_info;
  logic           [           1:0]                                q_chunk_sel;
  logic           [   EW_ROWS-1:0][   EW_LANES-1:0][        15:0] q_chunk;
  logic           [   EW_ROWS-1:0][            7:0]               q_exp;
  logic           [   EW_ROWS-1:0]                                q_nonfinite;
  logic           [EW_LPAGE_W-1:0]                                mask_lpage;
  logic           [   EW_ROWS-1:0][  EW_TOKENS-1:0]               mask;
  logic                                                           q_release;

  // Writes and completions
  logic                                                           wr_valid;
  logic                                                           wr_ready;
  ew_wr_req_t                                                     wr;
  logic                                                           done_valid;
  logic                                                           done_ready;
  ew_done_t                                                       done;
  logic                                                           rec_valid;
  logic                                                           rec_ready;
  ew_rec_t                                                        rec;
  logic                                                           rec_done;
  logic           [           1:0]                                rec_resp;

  // Append writer
  logic                                                           app_start_valid;
  logic           [  EW_CMD_W-1:0]                                app_start_cmd;
  logic                                                           app_claim_valid;
  logic                                                           app_claim_high;
  logic                                                           app_wr_valid;
  ew_app_wr_t                                                     app_wr;
  logic                                                           app_ready_valid;
  ew_app_ready_t                                                  app_ready;
  logic                                                           app_req_valid;
  logic                                                           app_req_ready;
  ew_wr_req_t                                                     app_req;

  // Statistics
  logic                                                           stat_busy;
  logic                                                           stat_accept_high;
  logic           [  EW_CMD_W-1:0]                                stat_accept_slot;
  logic                                                           stat_retire;
  logic                                                           stat_retire_high;
  logic           [           7:0]                                stat_retire_status;
  logic           [          31:0]                                stat_retire_sat;
  logic                                                           stat_slot_free;
  logic           [  EW_CMD_W-1:0]                                stat_free_slot;
  logic                                                           stat_snapshot;
  logic                                                           stat_clear;
  logic           [          11:2]                                stat_addr;
  logic           [          31:0]                                stat_data;
  logic           [           1:0]                                stat_ar_page;
  logic           [           1:0]                                stat_ar_key;
  logic           [           1:0][   EW_CMD_W-1:0]               stat_ar_cmd;
  logic                                                           stat_trk_stall;
  logic                                                           stat_stage_stall;

  assign sched_cmd_valid = cmd_valid;
  assign cmd_ready       = sched_cmd_ready;

  // Commands accepted by the scheduler, for the walker and the fetch engine
  logic [SLOTS-1:0] sched_accept;

  always_comb begin
    sched_accept = '0;
    if (sched_cmd_valid && sched_cmd_ready) begin
      sched_accept[cmd.slot] = 1'b1;
    end
  end

  // ===========================================================================
  // Command processor
  // ===========================================================================

  ew_cmd_proc #(
      .CFG     (CFG),
      .rd_req_t(ew_rd_req_t),
      .rd_rsp_t(ew_rd_rsp_t),
      .cmd_t   (ew_cmd_t),
      .done_t  (ew_done_t),
      .rec_t   (ew_rec_t)
  ) u_cmd_proc (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .rd_req_valid_o      (cl_req_valid[EW_CL_DESC]),
      .rd_req_ready_i      (cl_req_ready[EW_CL_DESC]),
      .rd_req_o            (cl_req[EW_CL_DESC]),
      .rd_rsp_valid_i      (cl_rsp_valid[EW_CL_DESC]),
      .rd_rsp_i            (cl_rsp),
      .cmd_valid_o         (cmd_valid),
      .cmd_ready_i         (cmd_ready),
      .cmd_o               (cmd),
      .part_default_o      (part_default),
      .starve_limit_o      (starve_limit),
      .starve_pages_o      (starve_pages),
      .done_valid_i        (done_valid),
      .done_ready_o        (done_ready),
      .done_i              (done),
      .rec_valid_o         (rec_valid),
      .rec_ready_i         (rec_ready),
      .rec_o               (rec),
      .rec_done_i          (rec_done),
      .rec_resp_i          (rec_resp),
      .irq_o               (irq_o),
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
      .stat_data_i         (stat_data)
  );

  // ===========================================================================
  // Job scheduler
  // ===========================================================================

  ew_sched #(
      .CFG   (CFG),
      .cmd_t (ew_cmd_t),
      .pass_t(ew_pass_t),
      .job_t (ew_job_t)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_valid_i     (sched_cmd_valid),
      .cmd_ready_o     (sched_cmd_ready),
      .cmd_i           (cmd),
      .part_default_i  (part_default),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready),
      .pass_o          (pass),
      .job_valid_o     (sched_job_valid),
      .job_ready_i     (sched_job_ready),
      .job_o           (sched_job),
      .abort_i         (abort_walk | abort_fetch | abort_scale | abort_query),
      .app_abort_i     (abort_app),
      .starve_limit_i  (starve_limit),
      .starve_pages_i  (starve_pages),
      .susp_req_o      (susp_req),
      .susp_cmd_o      (susp_cmd),
      .cut_i           (cut),
      .cut_clear_o     (cut_clear),
      .marker_done_i   (marker_done),
      .marker_fail_i   (marker_fail),
      .page_done_i     (page_done),
      .page_done_job_i (page_done_job),
      .save_done_i     (save_done),
      .save_slot_i     (save_slot),
      .save_bank_i     (save_bank),
      .save_bank_slot_i(save_bank_slot),
      .hoist_valid_o   (hoist_valid),
      .hoist_ready_i   (hoist_ready),
      .hoist_o         (hoist),
      .stat_preempt_o  (stat_preempt),
      .stat_resume_o   (stat_resume)
  );

  // ===========================================================================
  // Block-table walker
  // ===========================================================================

  ew_bt_walker #(
      .CFG     (CFG),
      .job_t   (ew_job_t),
      .rd_req_t(ew_rd_req_t),
      .rd_rsp_t(ew_rd_rsp_t)
  ) u_bt_walker (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_valid_i   (sched_job_valid),
      .job_ready_o   (sched_job_ready),
      .job_i         (sched_job),
      .job_valid_o   (walk_job_valid),
      .job_ready_i   (walk_job_ready),
      .job_o         (walk_job),
      .rd_req_valid_o(cl_req_valid[EW_CL_BT]),
      .rd_req_ready_i(cl_req_ready[EW_CL_BT]),
      .rd_req_o      (cl_req[EW_CL_BT]),
      .rd_rsp_valid_i(cl_rsp_valid[EW_CL_BT]),
      .rd_rsp_i      (cl_rsp),
      .abort_i       (walk_abort),
      .abort_pass_i  (walk_abort_pass),
      .abort_resp_i  (walk_abort_resp),
      .abort_o       (abort_walk),
      .accept_i      (sched_accept),
      .cut_i         (cut)
  );

  // ===========================================================================
  // KV fetch engine
  // ===========================================================================

  ew_kv_fetch #(
      .CFG         (CFG),
      .job_t       (ew_job_t),
      .rd_req_t    (ew_rd_req_t),
      .rd_rsp_t    (ew_rd_rsp_t),
      .stage_wr_t  (ew_stage_wr_t),
      .stage_done_t(ew_stage_done_t),
      .stage_page_t(ew_stage_page_t)
  ) u_kv_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cut_i             (cut),
      .accept_i          (sched_accept),
      .hoist_valid_i     (hoist_valid),
      .hoist_ready_o     (hoist_ready),
      .hoist_i           (hoist),
      .job_valid_i       (walk_job_valid),
      .job_ready_o       (walk_job_ready),
      .job_i             (walk_job),
      .cl_req_valid_i    (cl_req_valid),
      .cl_req_ready_o    (cl_req_ready),
      .cl_req_i          (cl_req),
      .cl_rsp_valid_o    (cl_rsp_valid),
      .cl_rsp_o          (cl_rsp),
      .arid_o            ({m_axi_rd1_arid_o, m_axi_rd0_arid_o}),
      .araddr_o          ({m_axi_rd1_araddr_o, m_axi_rd0_araddr_o}),
      .arlen_o           ({m_axi_rd1_arlen_o, m_axi_rd0_arlen_o}),
      .arsize_o          ({m_axi_rd1_arsize_o, m_axi_rd0_arsize_o}),
      .arburst_o         ({m_axi_rd1_arburst_o, m_axi_rd0_arburst_o}),
      .arvalid_o         ({m_axi_rd1_arvalid_o, m_axi_rd0_arvalid_o}),
      .arready_i         ({m_axi_rd1_arready_i, m_axi_rd0_arready_i}),
      .rid_i             ({m_axi_rd1_rid_i, m_axi_rd0_rid_i}),
      .rdata_i           ({m_axi_rd1_rdata_i, m_axi_rd0_rdata_i}),
      .rresp_i           ({m_axi_rd1_rresp_i, m_axi_rd0_rresp_i}),
      .rlast_i           ({m_axi_rd1_rlast_i, m_axi_rd0_rlast_i}),
      .rvalid_i          ({m_axi_rd1_rvalid_i, m_axi_rd0_rvalid_i}),
      .rready_o          ({m_axi_rd1_rready_o, m_axi_rd0_rready_o}),
      .stage_wr_valid_o  (stage_wr_valid),
      .stage_wr_o        (stage_wr),
      .stage_done_valid_o(stage_done_valid),
      .stage_done_o      (stage_done),
      .stage_page_valid_o(stage_page_valid),
      .stage_page_ready_i(stage_page_ready),
      .stage_page_o      (stage_page),
      .stage_free_valid_i(stage_free_valid),
      .stage_free_units_i(stage_free_units),
      .abort_o           (abort_fetch),
      .drop_i            (drop),
      .drop_pass_i       (drop_pass),
      .drop_resp_i       (drop_resp),
      .stat_ar_page_o    (stat_ar_page),
      .stat_ar_key_o     (stat_ar_key),
      .stat_ar_cmd_o     (stat_ar_cmd),
      .stat_trk_stall_o  (stat_trk_stall),
      .stat_stage_stall_o(stat_stage_stall)
  );

  // ===========================================================================
  // KV staging buffer
  // ===========================================================================

  ew_kv_stage #(
      .CFG         (CFG),
      .stage_wr_t  (ew_stage_wr_t),
      .stage_done_t(ew_stage_done_t),
      .stage_page_t(ew_stage_page_t),
      .kchunk_t    (ew_kchunk_t),
      .vchunk_t    (ew_vchunk_t),
      .rd_req_t    (ew_rd_req_t),
      .rd_rsp_t    (ew_rd_rsp_t),
      .app_wr_t    (ew_app_wr_t),
      .app_ready_t (ew_app_ready_t)
  ) u_kv_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cut_i             (cut),
      .stage_wr_valid_i  (stage_wr_valid),
      .stage_wr_i        (stage_wr),
      .stage_done_valid_i(stage_done_valid),
      .stage_done_i      (stage_done),
      .stage_page_valid_i(stage_page_valid),
      .stage_page_ready_o(stage_page_ready),
      .stage_page_i      (stage_page),
      .stage_free_valid_o(stage_free_valid),
      .stage_free_units_o(stage_free_units),
      .scale_req_valid_o (cl_req_valid[EW_CL_SCALE]),
      .scale_req_ready_i (cl_req_ready[EW_CL_SCALE]),
      .scale_req_o       (cl_req[EW_CL_SCALE]),
      .scale_rsp_valid_i (cl_rsp_valid[EW_CL_SCALE]),
      .scale_rsp_i       (cl_rsp),
      .scale_abort_o     (abort_scale),
      .key_valid_o       (key_valid),
      .key_ready_i       (key_ready),
      .key_o             (key),
      .key_kscale_o      (key_kscale),
      .key_vscale_o      (key_vscale),
      .val_valid_o       (val_valid),
      .val_ready_i       (val_ready),
      .val_o             (val),
      .app_wr_valid_i    (app_wr_valid),
      .app_wr_i          (app_wr),
      .app_ready_valid_i (app_ready_valid),
      .app_ready_i       (app_ready),
      .app_claim_valid_i (app_claim_valid),
      .app_claim_high_i  (app_claim_high)
  );

  // ===========================================================================
  // Query loader
  // ===========================================================================

  ew_query_load #(
      .CFG     (CFG),
      .pass_t  (ew_pass_t),
      .qinfo_t (ew_qinfo_t),
      .rd_req_t(ew_rd_req_t),
      .rd_rsp_t(ew_rd_rsp_t)
  ) u_query_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .pass_valid_i  (pass_valid),
      .pass_ready_o  (pass_ready),
      .pass_i        (pass),
      .rd_req_valid_o(cl_req_valid[EW_CL_QUERY]),
      .rd_req_ready_i(cl_req_ready[EW_CL_QUERY]),
      .rd_req_o      (cl_req[EW_CL_QUERY]),
      .rd_rsp_valid_i(cl_rsp_valid[EW_CL_QUERY]),
      .rd_rsp_i      (cl_rsp),
      .q_valid_o     (q_valid),
      .q_info_o      (q_info),
      .q_chunk_sel_i (q_chunk_sel),
      .q_chunk_o     (q_chunk),
      .q_exp_o       (q_exp),
      .q_nonfinite_o (q_nonfinite),
      .mask_lpage_i  (mask_lpage),
      .mask_o        (mask),
      .q_release_i   (q_release),
      .cut_i         (cut),
      .abort_o       (abort_query),
      .abort_pass_o  (abort_query_pass),
      .abort_resp_o  (abort_query_resp)
  );

  // ===========================================================================
  // Score array
  // ===========================================================================

  ew_score_array #(
      .CFG     (CFG),
      .qinfo_t (ew_qinfo_t),
      .kchunk_t(ew_kchunk_t),
      .score_t (ew_score_t)
  ) u_score_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cut_i         (cut),
      .key_valid_i   (key_valid),
      .key_ready_o   (key_ready),
      .key_i         (key),
      .key_kscale_i  (key_kscale),
      .key_vscale_i  (key_vscale),
      .q_valid_i     (q_valid),
      .q_info_i      (q_info),
      .q_chunk_sel_o (q_chunk_sel),
      .q_chunk_i     (q_chunk),
      .q_exp_i       (q_exp),
      .q_nonfinite_i (q_nonfinite),
      .mask_lpage_o  (mask_lpage),
      .mask_i        (mask),
      .q_release_o   (q_release),
      .score_valid_o (score_valid),
      .score_ready_i (score_ready),
      .score_o       (score),
      .score_vscale_o(score_vscale)
  );

  // ===========================================================================
  // Online softmax
  // ===========================================================================

  ew_softmax #(
      .CFG       (CFG),
      .score_t   (ew_score_t),
      .prob_t    (ew_prob_t),
      .rowstate_t(ew_rowstate_t)
  ) u_softmax (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .score_valid_i      (score_valid),
      .score_ready_o      (score_ready),
      .score_i            (score),
      .score_vscale_i     (score_vscale),
      .prob_valid_o       (prob_valid),
      .prob_ready_i       (prob_ready),
      .prob_o             (prob),
      .rowst_valid_o      (rowst_valid),
      .rowst_ready_i      (rowst_ready),
      .rowst_o            (rowst),
      .part_seen_o        (part_seen),
      .bank_seen_o        (bank_seen),
      .bank_shift_o       (bank_shift),
      .part_shift_o       (part_shift),
      .cut_i              (cut),
      .rowst_bank_m_o     (rowst_bank_m),
      .rowst_bank_l_o     (rowst_bank_l),
      .rowst_bank_seen_o  (rowst_bank_seen),
      .restore_valid_i    (restore_rowst_valid),
      .restore_rowst_i    (restore_rowst),
      .restore_bank_m_i   (restore_bank_m),
      .restore_bank_l_i   (restore_bank_l),
      .restore_bank_seen_i(restore_bank_seen)
  );

  // ===========================================================================
  // Output array
  // ===========================================================================

  ew_out_array #(
      .CFG     (CFG),
      .prob_t  (ew_prob_t),
      .vchunk_t(ew_vchunk_t),
      .drain_t (ew_drain_t)
  ) u_out_array (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .prob_valid_i       (prob_valid),
      .prob_ready_o       (prob_ready),
      .prob_i             (prob),
      .val_valid_i        (val_valid),
      .val_ready_o        (val_ready),
      .val_i              (val),
      .drain_valid_o      (drain_valid),
      .drain_ready_i      (drain_ready),
      .drain_o            (drain),
      .part_seen_i        (part_seen),
      .bank_seen_i        (bank_seen),
      .bank_shift_i       (bank_shift),
      .part_shift_i       (part_shift),
      .restore_req_valid_o(restore_req_valid),
      .restore_req_ready_i(restore_req_ready),
      .restore_req_o      (restore_req),
      .restore_valid_i    (restore_valid),
      .restore_ready_o    (restore_ready),
      .restore_bank_i     (restore_bank),
      .restore_last_i     (restore_last),
      .restore_row_i      (restore_row),
      .restore_acc_i      (restore_acc),
      .restore_data_i     (restore_data),
      .restore_err_i      (restore_err),
      .restore_detail_i   (restore_detail),
      .susp_req_i         (susp_req),
      .susp_cmd_i         (susp_cmd),
      .cut_clear_i        (cut_clear),
      .cut_o              (cut),
      .marker_done_o      (marker_done),
      .marker_fail_o      (marker_fail),
      .page_done_o        (page_done),
      .page_done_job_o    (page_done_job)
  );

  // ===========================================================================
  // Merge and finalize
  // ===========================================================================

  ew_merge_fin #(
      .CFG       (CFG),
      .drain_t   (ew_drain_t),
      .rowstate_t(ew_rowstate_t),
      .wr_req_t  (ew_wr_req_t)
  ) u_merge_fin (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cut_i             (cut),
      .drain_valid_i     (drain_valid),
      .drain_ready_o     (drain_ready),
      .drain_i           (drain),
      .rowst_valid_i     (rowst_valid),
      .rowst_ready_o     (rowst_ready),
      .rowst_i           (rowst),
      .rowst_bank_m_i    (rowst_bank_m),
      .rowst_bank_l_i    (rowst_bank_l),
      .rowst_bank_seen_i (rowst_bank_seen),
      .susp_valid_o      (susp_save_valid),
      .susp_ready_i      (susp_save_ready),
      .susp_o            (susp_save),
      .susp_rowst_valid_o(susp_rowst_valid),
      .susp_rowst_ready_i(susp_rowst_ready),
      .susp_rowst_o      (susp_rowst),
      .susp_bank_m_o     (susp_bank_m),
      .susp_bank_l_o     (susp_bank_l),
      .susp_bank_seen_o  (susp_bank_seen),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_o              (wr)
  );

  // ===========================================================================
  // Suspend store
  // ===========================================================================

  ew_susp_store #(
      .CFG       (CFG),
      .drain_t   (ew_drain_t),
      .rowstate_t(ew_rowstate_t)
  ) u_susp_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cut_i              (cut),
      .save_valid_i       (susp_save_valid),
      .save_ready_o       (susp_save_ready),
      .save_i             (susp_save),
      .rowst_valid_i      (susp_rowst_valid),
      .rowst_ready_o      (susp_rowst_ready),
      .rowst_i            (susp_rowst),
      .bank_m_i           (susp_bank_m),
      .bank_l_i           (susp_bank_l),
      .bank_seen_i        (susp_bank_seen),
      .save_done_o        (save_done),
      .save_slot_o        (save_slot),
      .save_bank_o        (save_bank),
      .save_bank_slot_o   (save_bank_slot),
      .page_done_i        (page_done),
      .page_done_job_i    (page_done_job),
      .restore_req_valid_i(restore_req_valid),
      .restore_req_ready_o(restore_req_ready),
      .restore_req_i      (restore_req),
      .restore_valid_o    (restore_valid),
      .restore_ready_i    (restore_ready),
      .restore_bank_o     (restore_bank),
      .restore_last_o     (restore_last),
      .restore_row_o      (restore_row),
      .restore_acc_o      (restore_acc),
      .restore_data_o     (restore_data),
      .restore_err_o      (restore_err),
      .restore_detail_o   (restore_detail),
      .rowst_valid_o      (restore_rowst_valid),
      .rowst_o            (restore_rowst),
      .bank_m_o           (restore_bank_m),
      .bank_l_o           (restore_bank_l),
      .bank_seen_o        (restore_bank_seen)
  );

  // ===========================================================================
  // Write path
  // ===========================================================================

  ew_write_path #(
      .CFG     (CFG),
      .wr_req_t(ew_wr_req_t),
      .done_t  (ew_done_t),
      .rec_t   (ew_rec_t)
  ) u_write_path (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .wr_valid_i       (wr_valid),
      .wr_ready_o       (wr_ready),
      .wr_i             (wr),
      .app_start_valid_i(app_start_valid),
      .app_start_cmd_i  (app_start_cmd),
      .app_valid_i      (app_req_valid),
      .app_ready_o      (app_req_ready),
      .app_i            (app_req),
      .rec_valid_i      (rec_valid),
      .rec_ready_o      (rec_ready),
      .rec_i            (rec),
      .rec_done_o       (rec_done),
      .rec_resp_o       (rec_resp),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .awid_o           (m_axi_wr_awid_o),
      .awaddr_o         (m_axi_wr_awaddr_o),
      .awlen_o          (m_axi_wr_awlen_o),
      .awsize_o         (m_axi_wr_awsize_o),
      .awburst_o        (m_axi_wr_awburst_o),
      .awvalid_o        (m_axi_wr_awvalid_o),
      .awready_i        (m_axi_wr_awready_i),
      .wdata_o          (m_axi_wr_wdata_o),
      .wstrb_o          (m_axi_wr_wstrb_o),
      .wlast_o          (m_axi_wr_wlast_o),
      .wvalid_o         (m_axi_wr_wvalid_o),
      .wready_i         (m_axi_wr_wready_i),
      .bid_i            (m_axi_wr_bid_i),
      .bresp_i          (m_axi_wr_bresp_i),
      .bvalid_i         (m_axi_wr_bvalid_i),
      .bready_o         (m_axi_wr_bready_o)
  );

  // ===========================================================================
  // Append writer
  // ===========================================================================

  ew_append #(
      .CFG        (CFG),
      .cmd_t      (ew_cmd_t),
      .done_t     (ew_done_t),
      .rd_req_t   (ew_rd_req_t),
      .rd_rsp_t   (ew_rd_rsp_t),
      .wr_req_t   (ew_wr_req_t),
      .app_wr_t   (ew_app_wr_t),
      .app_ready_t(ew_app_ready_t)
  ) u_append (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cmd_valid_i      (sched_cmd_valid),
      .cmd_ready_i      (sched_cmd_ready),
      .cmd_i            (cmd),
      .done_valid_i     (done_valid),
      .done_ready_i     (done_ready),
      .done_i           (done),
      .rd_req_valid_o   (cl_req_valid[EW_CL_APPEND]),
      .rd_req_ready_i   (cl_req_ready[EW_CL_APPEND]),
      .rd_req_o         (cl_req[EW_CL_APPEND]),
      .rd_rsp_valid_i   (cl_rsp_valid[EW_CL_APPEND]),
      .rd_rsp_i         (cl_rsp),
      .app_start_valid_o(app_start_valid),
      .app_start_cmd_o  (app_start_cmd),
      .app_claim_valid_o(app_claim_valid),
      .app_claim_high_o (app_claim_high),
      .app_wr_valid_o   (app_wr_valid),
      .app_wr_o         (app_wr),
      .app_ready_valid_o(app_ready_valid),
      .app_ready_o      (app_ready),
      .abort_o          (abort_write),
      .wr_valid_o       (app_req_valid),
      .wr_ready_i       (app_req_ready),
      .wr_o             (app_req)
  );

  // A failed append stops its command at the failure, and again at the store's
  // ready in case the command was still queued in the scheduler then
  always_comb begin
    abort_app = abort_write;
    if (app_ready_valid && app_ready.fail) begin
      abort_app[app_ready.cmd] = 1'b1;
    end
  end

  // ===========================================================================
  // Command aborts to the walker and the fetch engine
  // ===========================================================================

  // A scale read error and a failed append stop every job of the command not
  // yet read. A failed query stops the jobs of its pass and later passes with
  // the query's response code, because jobs of the pass before may still be
  // in the walker. The walker also takes the fetch engine's own aborts.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      drop[s]            = abort_scale[s] || abort_app[s] || abort_query[s];
      drop_pass[s]       = (abort_scale[s] || abort_app[s]) ? '0 : abort_query_pass[s];
      drop_resp[s]       = (abort_scale[s] || abort_app[s]) ? EW_RESP_OKAY : abort_query_resp[s];
      walk_abort[s]      = drop[s] || abort_fetch[s];
      walk_abort_pass[s] = abort_fetch[s] ? '0 : drop_pass[s];
      walk_abort_resp[s] = abort_fetch[s] ? EW_RESP_OKAY : drop_resp[s];
    end
  end

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic [1:0] ar_handshake;
  logic [1:0] r_handshake;
  logic       w_handshake;

  assign ar_handshake = {
    m_axi_rd1_arvalid_o && m_axi_rd1_arready_i, m_axi_rd0_arvalid_o && m_axi_rd0_arready_i
  };
  assign r_handshake = {
    m_axi_rd1_rvalid_i && m_axi_rd1_rready_o, m_axi_rd0_rvalid_i && m_axi_rd0_rready_o
  };
  assign w_handshake = m_axi_wr_wvalid_o && m_axi_wr_wready_i;

  ew_stats u_stats (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .retire_i        (stat_retire),
      .retire_high_i   (stat_retire_high),
      .retire_status_i (stat_retire_status),
      .retire_sat_i    (stat_retire_sat),
      .preempt_i       (stat_preempt),
      .resume_i        (stat_resume),
      .rd_kv_burst_i   (ar_handshake & stat_ar_page),
      .rd_beat_i       (r_handshake),
      .wr_beat_i       (w_handshake),
      .busy_i          (stat_busy),
      .stall_tracker_i (stat_trk_stall),
      .stall_staging_i (stat_stage_stall),
      .stall_output_i  (val_valid && !val_ready),
      .accept_high_i   (stat_accept_high),
      .accept_slot_i   (stat_accept_slot),
      .key_issue_i     (ar_handshake & stat_ar_key),
      .key_issue_slot_i(stat_ar_cmd),
      .slot_free_i     (stat_slot_free),
      .free_slot_i     (stat_free_slot),
      .snapshot_i      (stat_snapshot),
      .clear_i         (stat_clear),
      .rd_addr_i       (stat_addr),
      .rd_data_o       (stat_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Nothing is offered or taken while the engine is in reset. The check starts
  // one edge into reset, because a reset already low at time 0 is only seen by
  // the flops at the first edge in simulation.
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_n |=> rst_n || (
    !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o && !s_axil_bvalid_o
    && !s_axil_rvalid_o && !m_axi_rd0_arvalid_o && !m_axi_rd0_rready_o && !m_axi_rd1_arvalid_o
    && !m_axi_rd1_rready_o && !m_axi_wr_awvalid_o && !m_axi_wr_wvalid_o && !m_axi_wr_bready_o
    && !irq_o));

  // VALID is held until READY with a stable payload
  a_rd0_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (m_axi_rd0_arvalid_o && !m_axi_rd0_arready_i) |=> m_axi_rd0_arvalid_o
    && $stable(
      {m_axi_rd0_arid_o, m_axi_rd0_araddr_o, m_axi_rd0_arlen_o, m_axi_rd0_arsize_o,
                m_axi_rd0_arburst_o}
  ));
  a_rd1_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (m_axi_rd1_arvalid_o && !m_axi_rd1_arready_i) |=> m_axi_rd1_arvalid_o
    && $stable(
      {m_axi_rd1_arid_o, m_axi_rd1_araddr_o, m_axi_rd1_arlen_o, m_axi_rd1_arsize_o,
                m_axi_rd1_arburst_o}
  ));
  a_wr_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (m_axi_wr_awvalid_o && !m_axi_wr_awready_i) |=> m_axi_wr_awvalid_o
    && $stable(
      {m_axi_wr_awid_o, m_axi_wr_awaddr_o, m_axi_wr_awlen_o, m_axi_wr_awsize_o, m_axi_wr_awburst_o}
  ));
  a_wr_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (m_axi_wr_wvalid_o && !m_axi_wr_wready_i) |=> m_axi_wr_wvalid_o
    && $stable(
      {m_axi_wr_wdata_o, m_axi_wr_wstrb_o, m_axi_wr_wlast_o}
  ));
  a_csr_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (s_axil_bvalid_o && !s_axil_bready_i) |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ));
  a_csr_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (s_axil_rvalid_o && !s_axil_rready_i) |=> s_axil_rvalid_o
    && $stable(
      {s_axil_rdata_o, s_axil_rresp_o}
  ));

  // Burst shapes and port selection
  a_rd0_shape :
  assert property (@(posedge clk_i) disable iff (!rst_n) m_axi_rd0_arvalid_o |->
    (m_axi_rd0_arlen_o <= 8'd3) && (m_axi_rd0_arsize_o == 3'd6) && (m_axi_rd0_arburst_o == 2'b01)
    && !m_axi_rd0_araddr_o[8] && (m_axi_rd0_araddr_o[5:0] == '0));
  a_rd1_shape :
  assert property (@(posedge clk_i) disable iff (!rst_n) m_axi_rd1_arvalid_o |->
    (m_axi_rd1_arlen_o <= 8'd3) && (m_axi_rd1_arsize_o == 3'd6) && (m_axi_rd1_arburst_o == 2'b01)
    && m_axi_rd1_araddr_o[8] && (m_axi_rd1_araddr_o[5:0] == '0));
  a_wr_shape :
  assert property (@(posedge clk_i) disable iff (!rst_n) m_axi_wr_awvalid_o |->
    (m_axi_wr_awlen_o <= 8'd3) && (m_axi_wr_awsize_o == 3'd6) && (m_axi_wr_awburst_o == 2'b01)
    && (m_axi_wr_awid_o == '0) && (m_axi_wr_awaddr_o[5:0] == '0)
    && ({2'b00, m_axi_wr_awaddr_o[7:6]} + {2'b00, m_axi_wr_awlen_o[1:0]} <= 4'd3));

  // R and B are always taken once out of reset, except on read port 0 in
  // the four cycles of a first-key replay
  a_ready_live :
  assert property (@(posedge clk_i) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_axi_rd1_rready_o && m_axi_wr_bready_o);
  a_rd0_ready_replay :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    ($past(rst_n) && !m_axi_rd0_rready_o) |-> u_kv_fetch.replay_valid);
`endif

endmodule
