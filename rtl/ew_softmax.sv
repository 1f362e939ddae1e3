// =============================================================================
// ew_softmax.sv
// Online softmax with running maximum, exp2 and running sum
// =============================================================================

module ew_softmax
  import ew_pkg::*;
  import ew_softmax_pkg::*;
#(
    parameter ew_cfg_t CFG        = EW_CFG_DEFAULT,
    parameter type     score_t    = ew_score_t,
    parameter type     prob_t     = ew_prob_t,
    parameter type     rowstate_t = ew_rowstate_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Suspend point
    input ew_cut_t cut_i,

    input  logic          score_valid_i,
    output logic          score_ready_o,
    input  score_t        score_i,
    input  logic   [31:0] score_vscale_i,

    output logic  prob_valid_o,
    input  logic  prob_ready_i,
    output prob_t prob_o,

    output logic      rowst_valid_o,
    input  logic      rowst_ready_i,
    output rowstate_t rowst_o,

    // Partition merge terms, held with the last token of a partition
    output logic [EW_ROWS-1:0]                  part_seen_o,
    output logic [EW_ROWS-1:0]                  bank_seen_o,
    output logic [EW_ROWS-1:0][EW_WACC_EXP_W:0] bank_shift_o,
    output logic [EW_ROWS-1:0][EW_WACC_EXP_W:0] part_shift_o,

    // Split-K bank terms, held with a row state marked susp
    output logic [EW_ROWS-1:0][EW_M_W-1:0] rowst_bank_m_o,
    output logic [EW_ROWS-1:0][      31:0] rowst_bank_l_o,
    output logic [EW_ROWS-1:0]             rowst_bank_seen_o,

    // Row state held by the suspend store, loaded before a resume job
    input logic                                restore_valid_i,
    input rowstate_t                           restore_rowst_i,
    input logic      [EW_ROWS-1:0][EW_M_W-1:0] restore_bank_m_i,
    input logic      [EW_ROWS-1:0][      31:0] restore_bank_l_i,
    input logic      [EW_ROWS-1:0]             restore_bank_seen_i
);

  localparam int ROWS = EW_ROWS;
  localparam int TOK_W = EW_TOK_W;

  if (CFG.rows != ROWS) begin : g_rows_check
    $error("ew_softmax: rows must match the stream types");
  end

  logic                             cut_rise;
  logic                             rd_stale;
  logic                             runout;
  logic                             page_in_end;
  logic                             marker_in;
  logic                             wsel;
  logic                             rsel;
  logic           [TOK_W-1:0]       rtok;
  logic           [      1:0]       full;
  logic           [      1:0]       meta_ok;
  ew_score_row_t                    rd_score;
  logic           [ ROWS-1:0]       rd_vis;
  ew_page_meta_t                    rd_meta;
  ew_merge_code_t                   rd_code;
  logic                             end2_live;
  logic                             end2_half;
  logic                             restore_due;
  logic                             flush_pend;
  logic                             fill_req;
  logic                             fill_active;
  logic                             fill_go;
  logic                             rs_room;
  logic                             rs_claim;
  logic                             issue_marker;
  logic                             stage_idle;
  logic                             out_real;
  logic                             page_out_end;
  logic                             stale_out_end;
  ew_page_meta_t                    out_meta;
  ew_merge_code_t                   out_code;
  logic           [TOK_W-1:0]       out_tok;
  logic           [ ROWS-1:0][31:0] p24;

  // ===========================================================================
  // Write side: page buffer, page maximum and bank maximum
  // ===========================================================================

  ew_softmax_write #(
      .score_t   (score_t),
      .rowstate_t(rowstate_t)
  ) u_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cut_i              (cut_i),
      .cut_rise_o         (cut_rise),
      .rd_stale_o         (rd_stale),
      .score_valid_i      (score_valid_i),
      .score_ready_o      (score_ready_o),
      .score_i            (score_i),
      .score_vscale_i     (score_vscale_i),
      .page_in_end_o      (page_in_end),
      .marker_in_o        (marker_in),
      .wsel_o             (wsel),
      .rsel_i             (rsel),
      .rtok_i             (rtok),
      .full_i             (full),
      .meta_ok_i          (meta_ok),
      .rd_score_o         (rd_score),
      .rd_vis_o           (rd_vis),
      .rd_meta_o          (rd_meta),
      .rd_code_o          (rd_code),
      .end2_live_o        (end2_live),
      .end2_half_o        (end2_half),
      .restore_valid_i    (restore_valid_i),
      .restore_rowst_i    (restore_rowst_i),
      .restore_bank_m_i   (restore_bank_m_i),
      .restore_bank_seen_i(restore_bank_seen_i),
      .restore_due_o      (restore_due)
  );

  // ===========================================================================
  // Read side: issue, exp2 pipeline and output
  // ===========================================================================

  ew_softmax_read #(
      .CFG   (CFG),
      .prob_t(prob_t)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cut_i          (cut_i),
      .cut_rise_i     (cut_rise),
      .rd_stale_i     (rd_stale),
      .runout_o       (runout),
      .page_in_end_i  (page_in_end),
      .wsel_i         (wsel),
      .end2_live_i    (end2_live),
      .end2_half_i    (end2_half),
      .marker_in_i    (marker_in),
      .marker_job_i   (score_i.job),
      .restore_due_i  (restore_due),
      .rsel_o         (rsel),
      .rtok_o         (rtok),
      .full_o         (full),
      .meta_ok_o      (meta_ok),
      .rd_score_i     (rd_score),
      .rd_vis_i       (rd_vis),
      .rd_meta_i      (rd_meta),
      .rd_code_i      (rd_code),
      .flush_pend_i   (flush_pend),
      .fill_req_i     (fill_req),
      .fill_active_i  (fill_active),
      .rs_room_i      (rs_room),
      .fill_go_o      (fill_go),
      .rs_claim_o     (rs_claim),
      .issue_marker_o (issue_marker),
      .stage_idle_o   (stage_idle),
      .out_real_o     (out_real),
      .page_out_end_o (page_out_end),
      .stale_out_end_o(stale_out_end),
      .out_meta_o     (out_meta),
      .out_code_o     (out_code),
      .out_tok_o      (out_tok),
      .p24_o          (p24),
      .prob_valid_o   (prob_valid_o),
      .prob_ready_i   (prob_ready_i),
      .prob_o         (prob_o),
      .part_seen_o    (part_seen_o),
      .bank_seen_o    (bank_seen_o),
      .bank_shift_o   (bank_shift_o),
      .part_shift_o   (part_shift_o)
  );

  // ===========================================================================
  // Running sums and row state
  // ===========================================================================

  ew_softmax_row #(
      .rowstate_t(rowstate_t)
  ) u_row (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cut_i              (cut_i),
      .cut_rise_i         (cut_rise),
      .restore_due_i      (restore_due),
      .restore_job_i      (score_i.job),
      .restore_rowst_i    (restore_rowst_i),
      .restore_bank_l_i   (restore_bank_l_i),
      .restore_bank_seen_i(restore_bank_seen_i),
      .rtok_i             (rtok),
      .issue_marker_i     (issue_marker),
      .runout_i           (runout),
      .fill_go_i          (fill_go),
      .rs_claim_i         (rs_claim),
      .stage_idle_i       (stage_idle),
      .out_real_i         (out_real),
      .page_out_end_i     (page_out_end),
      .stale_out_end_i    (stale_out_end),
      .out_meta_i         (out_meta),
      .out_code_i         (out_code),
      .out_tok_i          (out_tok),
      .p24_i              (p24),
      .flush_pend_o       (flush_pend),
      .fill_req_o         (fill_req),
      .fill_active_o      (fill_active),
      .rs_room_o          (rs_room),
      .rowst_valid_o      (rowst_valid_o),
      .rowst_ready_i      (rowst_ready_i),
      .rowst_o            (rowst_o),
      .rowst_bank_m_o     (rowst_bank_m_o),
      .rowst_bank_l_o     (rowst_bank_l_o),
      .rowst_bank_seen_o  (rowst_bank_seen_o)
  );

endmodule
