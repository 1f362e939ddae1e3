// =============================================================================
// ew_softmax.sv
// Online softmax with running maximum, exp2 and running sum
// =============================================================================

module ew_softmax
  import ew_pkg::*;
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
  localparam int TOKENS = EW_TOKENS;
  localparam int TOK_W = $clog2(TOKENS);
  localparam int INT_W = EW_SCORE_W - EW_SCORE_FRAC;
  localparam int CEIL_W = INT_W + 1;
  localparam int SHIFT_W = 8;
  localparam int RS_DEPTH = 2;
  localparam int RS_CNT_W = $clog2(RS_DEPTH + 1);
  localparam int STAGES = 6;
  localparam int OUT = STAGES - 1;
  localparam int VSTAGES = 3;
  localparam logic [TOK_W-1:0] LAST_TOK = TOK_W'(TOKENS - 1);
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = '1;
  localparam int MERGE_W = EW_WACC_EXP_W + 1;
  localparam int M_DIFF_W = EW_M_W + 1;
  localparam logic [MERGE_W-1:0] MERGE_CLEAR = MERGE_W'(1 << (EW_WACC_EXP_W));
  localparam int SIDE_W = 2 * ROWS + 2 * ROWS * MERGE_W;

  typedef logic signed [EW_M_W-1:0] m_word_t;

  // Page state handed from the write side to the read side
  typedef struct packed {
    ew_job_t                      job;
    logic [ROWS-1:0][EW_M_W-1:0]  m;
    logic [ROWS-1:0]              m_valid;
    logic [ROWS-1:0][SHIFT_W-1:0] shift;
    logic [ROWS-1:0]              nan;
    logic [31:0]                  vscale;
  } page_meta_t;

  typedef logic [ROWS-1:0][EW_SCORE_W-1:0] score_row_t;

  // Merge of a finished partition into the bank, with the bank state after it
  typedef struct packed {
    logic [ROWS-1:0]              part_seen;
    logic [ROWS-1:0]              bank_seen;
    logic [ROWS-1:0][MERGE_W-1:0] bank_shift;
    logic [ROWS-1:0][MERGE_W-1:0] part_shift;
    logic                         merge_any;
    logic [ROWS-1:0][EW_M_W-1:0]  bank_m;
    logic [ROWS-1:0]              bank_valid;
  } merge_code_t;

  if (CFG.rows != ROWS) begin : g_rows_check
    $error("ew_softmax: rows must match the stream types");
  end

  // ===========================================================================
  // Write side: page buffer and page maximum
  // ===========================================================================

  logic                                               rsel_q;
  logic        [     TOK_W-1:0]                       rtok_q;
  logic        [           1:0]                       meta_ok_q;

  logic                                               wsel_q;
  logic        [           1:0]                       full_q;
  logic        [     TOK_W-1:0]                       wtok_q;
  score_row_t  [           1:0][TOKENS-1:0]           buf_score_q;
  logic        [           1:0][TOKENS-1:0][ROWS-1:0] buf_vis_q;
  logic signed [EW_SCORE_W-1:0]                       page_max_q    [ROWS];
  logic        [      ROWS-1:0]                       page_seen_q;
  logic        [      ROWS-1:0]                       pass_nan_q;
  ew_status_e                                         pass_err_q;
  logic        [          31:0]                       pass_detail_q;
  ew_job_t                                            wjob_q;
  logic        [          31:0]                       wvscale_q;
  logic                                               score_fire;
  logic                                               page_in_end;
  logic                                               end_half_q;

  // A half still being read takes the next page's scores into slots already
  // issued, so pages stream back to back
  logic                                               slot_free;

  // Inputs are refused through reset and accepted from the first cycle after it
  logic                                               live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Suspend point and stale scores
  // ===========================================================================

  // Scores of stale jobs are taken and dropped. The marker leaves as one
  // token once the pages ahead of it have been issued.
  logic          cut_seen_q;
  logic          cut_rise;
  logic          score_stale;
  logic          score_drop;
  logic          marker_in;
  logic          restore_need;
  logic          restore_due;
  logic          restored_q;
  // Only the command fields of the last written score are read
  /* verilator lint_off UNUSEDSIGNAL */
  ew_job_t       wstate_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ew_job_t [1:0] half_job_q;
  logic          dirty;
  logic [   1:0] full_now;
  logic          keep_read;
  logic          keep_next;

  assign cut_rise = cut_i.valid && !cut_seen_q;
  assign score_stale = job_stale(cut_i, score_i.job);
  assign dirty = cut_rise && (wstate_job_q.cmd == cut_i.cmd) && !wstate_job_q.high;
  // A page whose last score is taken in the cycle of the cut is live, since a
  // stale score is never taken into the buffer, so its half counts as full
  // here. Without it a high page ending in that cycle would be dropped.
  assign full_now = full_q | (page_in_end ? (2'b01 << wsel_q) : 2'b00);
  assign keep_read = full_now[rsel_q] && (!job_stale(cut_i, half_job_q[rsel_q]) || (rtok_q != '0));
  assign keep_next = keep_read && full_now[!rsel_q] && !job_stale(cut_i, half_job_q[!rsel_q]);

  assign slot_free = (rsel_q == wsel_q) && meta_ok_q[wsel_q] && (rtok_q > wtok_q);
  assign score_ready_o = live_q && (score_stale || ((!full_q[wsel_q] || slot_free) && !restore_need));
  assign score_fire = score_valid_i && score_ready_o && !score_stale;
  assign score_drop = score_valid_i && score_ready_o && score_stale;
  assign marker_in = score_drop && score_i.job.susp;
  assign page_in_end = score_fire && (score_i.tok == LAST_TOK);

  // Page end runs in two steps: sample (end1) and update (end2)
  logic                     end1_q;
  logic                     end2_q;
  logic                     end2_half_q;
  logic signed [CEIL_W-1:0] end2_ceil_q   [ROWS];
  logic        [  ROWS-1:0] end2_seen_q;
  logic        [  ROWS-1:0] end2_nan_q;
  ew_job_t                  end2_job_q;
  logic        [      31:0] end2_vscale_q;

  // The next page's first score can arrive in the sample cycle, so the sticky
  // pass state is restarted there and the new score merged on top.
  logic                     pass_restart;
  logic        [  ROWS-1:0] nan_base;
  ew_status_e               err_base;
  logic        [      31:0] detail_base;

  assign pass_restart = end1_q && wjob_q.pass_last;
  assign nan_base     = pass_restart ? '0 : pass_nan_q;
  assign err_base     = pass_restart ? EW_ST_OK : pass_err_q;
  assign detail_base  = pass_restart ? '0 : pass_detail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wsel_q        <= 1'b0;
      wtok_q        <= '0;
      pass_nan_q    <= '0;
      pass_err_q    <= EW_ST_OK;
      pass_detail_q <= '0;
      end1_q        <= 1'b0;
      end2_q        <= 1'b0;
    end else begin
      end1_q        <= page_in_end;
      end2_q        <= end1_q;
      pass_nan_q    <= nan_base;
      pass_err_q    <= err_base;
      pass_detail_q <= detail_base;
      if (score_fire) begin
        wtok_q     <= wtok_q + 1'b1;
        pass_nan_q <= nan_base | (score_i.vis & score_i.nonfinite);
        if ((err_base == EW_ST_OK) && (score_i.job.err != EW_ST_OK)) begin
          pass_err_q    <= score_i.job.err;
          pass_detail_q <= score_i.job.err_detail;
        end
        if (page_in_end) begin
          wsel_q <= !wsel_q;
        end
      end
      // Stale pages leave the buffer, and a stale page in the middle of its
      // issue runs out so that its tokens stay in order
      if (cut_rise) begin
        if ((wtok_q != '0) && job_stale(cut_i, wjob_q)) begin
          wtok_q <= '0;
        end
        if (!keep_read) begin
          wsel_q <= rsel_q;
        end else if (!keep_next) begin
          wsel_q <= !rsel_q;
        end
      end
      if (dirty) begin
        pass_nan_q    <= '0;
        pass_err_q    <= EW_ST_OK;
        pass_detail_q <= '0;
      end
      if (restore_due) begin
        pass_nan_q    <= restore_rowst_i.nan;
        pass_err_q    <= restore_rowst_i.job.err;
        pass_detail_q <= restore_rowst_i.job.err_detail;
      end
    end
  end

  // Buffer and running page maximum
  always_ff @(posedge clk_i) begin
    if (score_fire) begin
      buf_score_q[wsel_q][score_i.tok] <= score_i.score;
      buf_vis_q[wsel_q][score_i.tok]   <= score_i.vis;
      if (score_i.tok == '0) begin
        wjob_q             <= score_i.job;
        wvscale_q          <= score_vscale_i;
        half_job_q[wsel_q] <= score_i.job;
      end
      wstate_job_q <= score_i.job;
      for (int r = 0; r < ROWS; r++) begin
        if (score_i.vis[r] && ((score_i.tok == '0) || !page_seen_q[r] || ($signed(
                score_i.score[r]
            ) > page_max_q[r]))) begin
          page_max_q[r] <= $signed(score_i.score[r]);
        end
      end
      page_seen_q <= ((score_i.tok == '0) ? '0 : page_seen_q) | score_i.vis;
    end
    // A restore loads its command's running state as that command's scores do,
    // so a cut of the command clears it even when no score of it was taken
    if (restore_due) begin
      wstate_job_q <= score_i.job;
    end
    if (page_in_end) begin
      end_half_q <= wsel_q;
    end
  end

  // Sample step: ceiling of each row's page maximum
  ew_job_t end1_job;

  always_comb begin
    end1_job            = wjob_q;
    end1_job.err        = pass_err_q;
    end1_job.err_detail = pass_detail_q;
  end

  always_ff @(posedge clk_i) begin
    if (end1_q) begin
      end2_half_q <= end_half_q;
      end2_seen_q <= page_seen_q;
      end2_nan_q <= pass_nan_q;
      end2_job_q <= end1_job;
      end2_vscale_q <= wvscale_q;
      for (int r = 0; r < ROWS; r++) begin
        end2_ceil_q[r] <= CEIL_W'($signed(page_max_q[r][EW_SCORE_W-1:EW_SCORE_FRAC])) +
            CEIL_W'(page_max_q[r][EW_SCORE_FRAC-1:0] != '0);
      end
    end
  end

  // Update step: new running maximum and the page's shift
  m_word_t               m_q          [ROWS];
  logic       [ROWS-1:0] m_valid_q;
  page_meta_t            meta_q       [   2];
  page_meta_t            meta_new;
  m_word_t               m_next       [ROWS];
  logic       [ROWS-1:0] m_valid_next;

  always_comb begin
    meta_new        = '0;
    meta_new.job    = end2_job_q;
    meta_new.nan    = end2_nan_q;
    meta_new.vscale = end2_vscale_q;
    for (int r = 0; r < ROWS; r++) begin
      m_word_t rise;
      rise            = EW_M_W'(end2_ceil_q[r]) - m_q[r];
      m_next[r]       = m_q[r];
      m_valid_next[r] = m_valid_q[r] || end2_seen_q[r];
      if (end2_seen_q[r] && !m_valid_q[r]) begin
        m_next[r] = EW_M_W'(end2_ceil_q[r]);
      end else if (end2_seen_q[r] && (rise > 0)) begin
        m_next[r]         = EW_M_W'(end2_ceil_q[r]);
        meta_new.shift[r] = (rise > EW_M_W'(SHIFT_MAX)) ? SHIFT_MAX : rise[SHIFT_W-1:0];
      end
      meta_new.m[r]       = m_valid_next[r] ? m_next[r] : '0;
      meta_new.m_valid[r] = m_valid_next[r];
    end
  end

  // A page that went stale at the end steps changes nothing
  logic end2_live;

  assign end2_live = end2_q && !job_stale(cut_i, end2_job_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= '0;
    end else begin
      if (end2_live) begin
        m_valid_q <= end2_job_q.part_last ? '0 : m_valid_next;
      end
      if (dirty) begin
        m_valid_q <= '0;
      end
      if (restore_due) begin
        m_valid_q <= restore_rowst_i.m_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end2_live) begin
      meta_q[end2_half_q] <= meta_new;
      for (int r = 0; r < ROWS; r++) begin
        m_q[r] <= m_next[r];
      end
    end
    if (restore_due) begin
      for (int r = 0; r < ROWS; r++) begin
        m_q[r] <= restore_rowst_i.m[r];
      end
    end
  end

  // ===========================================================================
  // Partition merge terms and the bank's running maximum
  // ===========================================================================

  logic                   end3_q;
  logic                   end3_live;
  ew_job_t                end3_job_q;
  logic                   end3_half_q;
  logic                   end3_part_last_q;
  logic                   end3_pass_last_q;
  m_word_t                end3_m_q         [ROWS];
  logic        [ROWS-1:0] end3_seen_q;
  m_word_t                bank_m_q         [ROWS];
  logic        [ROWS-1:0] bank_seen_q;
  merge_code_t            code_new;
  merge_code_t            code_q           [   2];

  function automatic logic [MERGE_W-1:0] merge_shift(input logic signed [M_DIFF_W-1:0] rise);
    return (rise >= $signed(M_DIFF_W'(MERGE_CLEAR))) ? MERGE_CLEAR : rise[MERGE_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end3_q <= 1'b0;
    end else begin
      end3_q <= end2_q;
    end
  end

  assign end3_live = end3_q && !job_stale(cut_i, end3_job_q);

  always_ff @(posedge clk_i) begin
    if (end2_q) begin
      end3_job_q       <= end2_job_q;
      end3_half_q      <= end2_half_q;
      end3_part_last_q <= end2_job_q.part_last;
      end3_pass_last_q <= end2_job_q.pass_last;
      end3_seen_q      <= m_valid_next;
      for (int r = 0; r < ROWS; r++) begin
        end3_m_q[r] <= m_next[r];
      end
    end
  end

  // A row that saw no token in the partition keeps the bank. The first
  // partition that saw one is copied. Later ones are scaled to the larger
  // maximum and added.
  always_comb begin
    code_new = '0;
    for (int r = 0; r < ROWS; r++) begin
      logic signed [M_DIFF_W-1:0] up;
      logic signed [M_DIFF_W-1:0] down;
      up                     = M_DIFF_W'(end3_m_q[r]) - M_DIFF_W'(bank_m_q[r]);
      down                   = M_DIFF_W'(bank_m_q[r]) - M_DIFF_W'(end3_m_q[r]);
      code_new.part_seen[r]  = end3_part_last_q && end3_seen_q[r];
      code_new.bank_seen[r]  = bank_seen_q[r];
      code_new.bank_m[r]     = bank_m_q[r];
      code_new.bank_valid[r] = bank_seen_q[r] || code_new.part_seen[r];
      if (code_new.part_seen[r] && !bank_seen_q[r]) begin
        code_new.bank_m[r] = end3_m_q[r];
      end else if (code_new.part_seen[r] && (up > 0)) begin
        code_new.bank_m[r]     = end3_m_q[r];
        code_new.bank_shift[r] = merge_shift(up);
      end else if (code_new.part_seen[r]) begin
        code_new.part_shift[r] = merge_shift(down);
      end
    end
    code_new.merge_any = ((code_new.part_seen & bank_seen_q) != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_seen_q <= '0;
    end else begin
      if (end3_live && end3_part_last_q) begin
        bank_seen_q <= end3_pass_last_q ? '0 : code_new.bank_valid;
      end
      if (dirty) begin
        bank_seen_q <= '0;
      end
      if (restore_due) begin
        bank_seen_q <= restore_bank_seen_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end3_live) begin
      code_q[end3_half_q] <= code_new;
      if (end3_part_last_q) begin
        for (int r = 0; r < ROWS; r++) begin
          bank_m_q[r] <= code_new.bank_m[r];
        end
      end
    end
    if (restore_due) begin
      for (int r = 0; r < ROWS; r++) begin
        bank_m_q[r] <= restore_bank_m_i[r];
      end
    end
  end

  // ===========================================================================
  // Read side: issue, exp2 pipeline and output
  // ===========================================================================

  logic        [RS_CNT_W-1:0]            rs_count_q;
  logic                                  rs_room;
  logic                                  can_issue;
  logic                                  advance;
  logic                                  issue;
  logic                                  issue_any;
  logic                                  issue_marker;
  logic                                  issue_last;
  logic                                  issue_first;
  logic                                  page_hold;
  logic        [  STAGES-1:0]            stage_valid_q;
  logic        [  STAGES-1:0]            stage_marker_q;
  logic        [  STAGES-1:0][TOK_W-1:0] stage_tok_q;
  logic        [  STAGES-1:0]            stage_half_q;
  logic        [  STAGES-1:0][ ROWS-1:0] stage_vis_q;
  logic        [  STAGES-1:0]            stage_fp8_q;
  page_meta_t                            issued_q       [2];
  merge_code_t                           issued_code_q  [2];
  logic                                  rowst_push;
  logic                                  save_push;
  logic                                  rowst_pop;
  logic                                  fp8_busy;
  logic                                  out_valid;
  logic                                  marker_pend_q;
  logic        [         1:0]            marker_ahead_q;
  ew_job_t                               marker_job_q;
  logic                                  marker_go;
  logic                                  flush_pend_q;
  logic                                  fill_req_q;
  logic        [         1:0]            fill_ahead_q;
  logic                                  fill_go;
  logic                                  fill_active_q;
  logic                                  stale_out_end;

  // A pass's last page may start only when its row state has a place to go
  assign rs_room = (rs_count_q != RS_CNT_W'(RS_DEPTH));

  // The marker and the sum fills go between pages, and a stale page never
  // starts, which covers the cycle in which the cut arrives
  assign marker_go = marker_pend_q && (marker_ahead_q == '0);
  assign fill_go = fill_req_q && (fill_ahead_q == '0);
  assign page_hold = (rtok_q == '0) && (marker_go || flush_pend_q || fill_go || fill_active_q);

  // A BF16 token waits while FP8 tokens are in the longer output pipeline
  assign can_issue   = full_q[rsel_q] && meta_ok_q[rsel_q] && !page_hold
                       && ((rtok_q != '0) || !job_stale(
      cut_i, meta_q[rsel_q].job
  )) && ((rtok_q != '0) || !meta_q[rsel_q].job.pass_last || rs_room) &&
      (meta_q[rsel_q].job.fp8 || !fp8_busy);
  assign advance = !out_valid || prob_ready_i;
  assign issue = can_issue && advance;
  assign issue_marker = marker_go && (rtok_q == '0) && !fp8_busy && advance;
  assign issue_any = issue || issue_marker;
  assign issue_first = issue && (rtok_q == '0);
  assign issue_last = issue && (rtok_q == LAST_TOK);
  assign rowst_pop = rowst_valid_o && rowst_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsel_q         <= 1'b0;
      rtok_q         <= '0;
      full_q         <= '0;
      meta_ok_q      <= '0;
      stage_valid_q  <= '0;
      stage_marker_q <= '0;
      rs_count_q     <= '0;
      marker_pend_q  <= 1'b0;
      marker_ahead_q <= '0;
      fill_ahead_q   <= '0;
      cut_seen_q     <= 1'b0;
    end else begin
      cut_seen_q <= cut_i.valid;
      if (page_in_end) begin
        full_q[wsel_q] <= 1'b1;
      end
      if (end2_live) begin
        meta_ok_q[end2_half_q] <= 1'b1;
      end
      if (issue) begin
        rtok_q <= rtok_q + 1'b1;
      end
      if (issue_last) begin
        full_q[rsel_q]    <= 1'b0;
        meta_ok_q[rsel_q] <= 1'b0;
        rsel_q            <= !rsel_q;
      end
      if (cut_rise) begin
        if (!keep_read) begin
          full_q[rsel_q]    <= 1'b0;
          meta_ok_q[rsel_q] <= 1'b0;
        end
        if (!keep_next) begin
          full_q[!rsel_q]    <= 1'b0;
          meta_ok_q[!rsel_q] <= 1'b0;
        end
      end
      if (advance) begin
        stage_valid_q  <= {stage_valid_q[STAGES-2:0], issue_any};
        stage_marker_q <= {stage_marker_q[STAGES-2:0], issue_marker};
      end
      rs_count_q <= rs_count_q
                    + RS_CNT_W'(issue_first && meta_q[rsel_q].job.pass_last)
                    + RS_CNT_W'(save_push)
                    - RS_CNT_W'(rowst_pop)
                    - RS_CNT_W'(stale_out_end);
      if (marker_in) begin
        marker_pend_q  <= 1'b1;
        marker_ahead_q <= 2'(full_q[0]) + 2'(full_q[1]) - 2'(issue_last);
      end else if (issue_last && (marker_ahead_q != '0)) begin
        marker_ahead_q <= marker_ahead_q - 1'b1;
      end
      if (issue_marker) begin
        marker_pend_q <= 1'b0;
      end
      // The restore pages go in just ahead of the resume page
      if (restore_due) begin
        fill_ahead_q <= 2'(full_q[0]) + 2'(full_q[1]) - 2'(issue_last);
      end else if (issue_last && (fill_ahead_q != '0)) begin
        fill_ahead_q <= fill_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      stage_tok_q <= {stage_tok_q[STAGES-2:0], issue_marker ? LAST_TOK : rtok_q};
      stage_half_q <= {stage_half_q[STAGES-2:0], rsel_q};
      stage_vis_q <= {stage_vis_q[STAGES-2:0], issue_marker ? '0 : buf_vis_q[rsel_q][rtok_q]};
      stage_fp8_q <= {
        stage_fp8_q[STAGES-2:0], !issue_marker && CFG.fp8_en && meta_q[rsel_q].job.fp8
      };
    end
    if (issue_first) begin
      issued_q[rsel_q] <= meta_q[rsel_q];
    end
    // The merge terms come a cycle after the page state and are first used
    // by the last token, so they are taken at its issue
    if (issue_last) begin
      issued_code_q[rsel_q] <= code_q[rsel_q];
    end
    if (marker_in) begin
      marker_job_q <= score_i.job;
    end
  end

  // Eight exponentials per cycle
  logic [ROWS-1:0][EW_X40_W-1:0] p;
  logic [ROWS-1:0][        31:0] p24;

  for (genvar r = 0; r < ROWS; r++) begin : g_exp2
    ew_softmax_exp2 u_exp2 (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .advance_i(advance),
        .valid_i  (issue_any),
        .score_i  (buf_score_q[rsel_q][rtok_q][r]),
        .m_i      (meta_q[rsel_q].m[r]),
        .vis_i    (!issue_marker && buf_vis_q[rsel_q][rtok_q][r]),
        .p_o      (p[r]),
        .p24_o    (p24[r])
    );
  end

  // Output fields loaded with the last exp2 stage. The marker leaves with
  // p = 0, no visible row and no rescale.
  ew_job_t                           out_job_q;
  logic    [  ROWS-1:0][SHIFT_W-1:0] out_shift_q;
  logic    [      31:0]              out_vscale_q;
  logic    [  ROWS-1:0]              out_part_seen_q;
  logic    [  ROWS-1:0]              out_bank_seen_q;
  logic    [  ROWS-1:0][MERGE_W-1:0] out_bank_shift_q;
  logic    [  ROWS-1:0][MERGE_W-1:0] out_part_shift_q;
  prob_t                             bf16_prob;
  logic    [SIDE_W-1:0]              bf16_side;
  logic    [SIDE_W-1:0]              out_side;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      out_job_q        <= issued_q[stage_half_q[OUT-1]].job;
      out_shift_q      <= issued_q[stage_half_q[OUT-1]].shift;
      out_vscale_q     <= issued_q[stage_half_q[OUT-1]].vscale;
      out_part_seen_q  <= issued_code_q[stage_half_q[OUT-1]].part_seen;
      out_bank_seen_q  <= issued_code_q[stage_half_q[OUT-1]].bank_seen;
      out_bank_shift_q <= issued_code_q[stage_half_q[OUT-1]].bank_shift;
      out_part_shift_q <= issued_code_q[stage_half_q[OUT-1]].part_shift;
      if (stage_marker_q[OUT-1]) begin
        out_job_q        <= marker_job_q;
        out_shift_q      <= '0;
        out_part_seen_q  <= '0;
        out_bank_seen_q  <= '0;
        out_bank_shift_q <= '0;
        out_part_shift_q <= '0;
      end
    end
  end

  always_comb begin
    bf16_prob         = '0;
    bf16_prob.job     = out_job_q;
    bf16_prob.tok     = stage_tok_q[OUT];
    bf16_prob.p       = p;
    bf16_prob.vis     = stage_vis_q[OUT];
    bf16_prob.rescale = out_shift_q;
  end

  // The merge terms travel with their token through the V scale stages
  assign bf16_side = {out_part_seen_q, out_bank_seen_q, out_bank_shift_q, out_part_shift_q};

  // ===========================================================================
  // FP8 V scale stages
  // ===========================================================================

  if (CFG.fp8_en) begin : g_vscale
    logic  [VSTAGES-1:0]               v_valid_q;
    prob_t [VSTAGES-1:0]               v_prob_q;
    logic  [   ROWS-1:0][EW_X40_W-1:0] pv;
    prob_t                             fp8_prob;
    logic  [VSTAGES-1:0][  SIDE_W-1:0] v_side_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        v_valid_q <= '0;
      end else if (advance) begin
        v_valid_q <= {v_valid_q[VSTAGES-2:0], stage_valid_q[OUT] && stage_fp8_q[OUT]};
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        v_prob_q <= {v_prob_q[VSTAGES-2:0], bf16_prob};
        v_side_q <= {v_side_q[VSTAGES-2:0], bf16_side};
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      ew_fp8_vscale u_vscale (
          .clk_i    (clk_i),
          .advance_i(advance),
          .p_i      (p[r]),
          .vis_i    (stage_vis_q[OUT][r]),
          .vscale_i (out_vscale_q),
          .pv_o     (pv[r])
      );
    end

    always_comb begin
      fp8_prob   = v_prob_q[VSTAGES-1];
      fp8_prob.p = pv;
    end

    assign out_valid = (stage_valid_q[OUT] && !stage_fp8_q[OUT]) || v_valid_q[VSTAGES-1];
    assign prob_o    = v_valid_q[VSTAGES-1] ? fp8_prob : bf16_prob;
    assign out_side  = v_valid_q[VSTAGES-1] ? v_side_q[VSTAGES-1] : bf16_side;
    assign fp8_busy  = ((stage_valid_q & stage_fp8_q) != '0) || (v_valid_q != '0);

`ifndef SYNTHESIS
    a_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stage_valid_q[OUT] && !stage_fp8_q[OUT] && v_valid_q[VSTAGES-1]));
`endif
  end else begin : g_no_vscale
    logic unused_vscale;
    assign unused_vscale = ^{out_vscale_q, stage_fp8_q};
    assign out_valid     = stage_valid_q[OUT];
    assign prob_o        = bf16_prob;
    assign out_side      = bf16_side;
    assign fp8_busy      = 1'b0;
  end

  assign prob_valid_o = out_valid;
  assign part_seen_o  = out_side[SIDE_W-1-:ROWS];
  assign bank_seen_o  = out_side[SIDE_W-1-ROWS-:ROWS];
  assign bank_shift_o = out_side[2*ROWS*MERGE_W-1-:ROWS*MERGE_W];
  assign part_shift_o = out_side[ROWS*MERGE_W-1:0];

  // ===========================================================================
  // Running sum and row state
  // ===========================================================================

  logic                         sum_event_q;
  logic                         page_out_end;
  logic                         out_stale;
  logic                         out_real;
  // The row state takes m from the bank, not from the page
  /* verilator lint_off UNUSEDSIGNAL */
  page_meta_t                   sum_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  merge_code_t                  sum_code_q;
  logic        [ROWS-1:0]       l_valid;
  logic        [ROWS-1:0][31:0] l;

  // Each token is summed once, in the cycle after it enters the output stage.
  // Stale tokens and the marker are not summed.
  assign out_stale = job_stale(cut_i, issued_q[stage_half_q[OUT-1]].job);
  assign out_real = advance && stage_valid_q[OUT-1] && !stage_marker_q[OUT-1] && !out_stale;
  assign page_out_end = out_real && (stage_tok_q[OUT-1] == LAST_TOK);
  assign stale_out_end = advance && stage_valid_q[OUT-1] && !stage_marker_q[OUT-1] && out_stale
                         && (stage_tok_q[OUT-1] == LAST_TOK)
                         && issued_q[stage_half_q[OUT-1]].job.pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_event_q <= 1'b0;
    end else begin
      sum_event_q <= out_real;
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_out_end) begin
      sum_meta_q <= issued_q[stage_half_q[OUT-1]];
      sum_code_q <= issued_code_q[stage_half_q[OUT-1]];
    end
  end

  // The sum's rescale clears from 255 on
  function automatic logic [SHIFT_W-1:0] sum_shift(input logic [MERGE_W-1:0] shift);
    return (shift > MERGE_W'(SHIFT_MAX)) ? SHIFT_MAX : shift[SHIFT_W-1:0];
  endfunction

  // ===========================================================================
  // Sum fills
  // ===========================================================================

  // The sum has no load port, so its state is set by pages of its own. A
  // flush page completes a page cut short by a suspend with zeros and clears
  // the sum. A restore page carries the saved value as its first token after
  // a cleared sum, which the tree adds to exact zeros: the bank page sets the
  // bank's sum and clears, the running page sets the running sum.
  typedef enum logic [1:0] {
    FILL_FLUSH = 2'd0,
    FILL_BANK  = 2'd1,
    FILL_RUN   = 2'd2
  } fill_e;

  fill_e                   fill_kind_q;
  logic  [TOK_W-1:0]       fill_tok_q;
  logic                    fill_run_q;
  logic  [ ROWS-1:0]       fill_bank_seen_q;
  logic  [ ROWS-1:0][31:0] fill_bank_l_q;
  logic  [ ROWS-1:0][31:0] fill_l_q;
  logic  [TOK_W-1:0]       sum_tok_q;
  logic                    sum_empty_q;
  logic                    pipe_empty;
  logic                    flush_start;
  logic                    fill_start;
  logic                    fill_end;
  fill_e                   ctl_kind_q;
  logic                    ctl_fake_q;
  logic                    sum_valid;
  logic  [TOK_W-1:0]       sum_tok;
  logic  [ ROWS-1:0][31:0] sum_p;

  assign pipe_empty = (stage_valid_q == '0) && !sum_event_q;
  assign flush_start = flush_pend_q && !fill_active_q && pipe_empty;
  assign fill_start  = fill_go && !flush_pend_q && !fill_active_q && pipe_empty
                       && (rtok_q == '0) && (sum_tok_q == '0);
  assign fill_end = fill_active_q && (fill_tok_q == LAST_TOK);

  // Only the command fields of the resume job are read
  /* verilator lint_off UNUSEDSIGNAL */
  ew_job_t fill_job_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q  <= 1'b0;
      fill_req_q    <= 1'b0;
      fill_active_q <= 1'b0;
      fill_tok_q    <= '0;
      fill_kind_q   <= FILL_FLUSH;
      sum_tok_q     <= '0;
      sum_empty_q   <= 1'b1;
      ctl_fake_q    <= 1'b0;
      ctl_kind_q    <= FILL_FLUSH;
    end else begin
      if (issue_marker) begin
        flush_pend_q <= 1'b1;
      end
      if (flush_start) begin
        flush_pend_q <= 1'b0;
        if ((sum_tok_q != '0) || !sum_empty_q) begin
          fill_active_q <= 1'b1;
          fill_kind_q   <= FILL_FLUSH;
          fill_tok_q    <= sum_tok_q;
        end
      end
      if (restore_due) begin
        fill_req_q <= 1'b1;
      end
      // A cut that makes the resume page stale drops a restore page that has
      // not started, because the sum would otherwise carry the saved value
      // into the pages of the command that preempted it.
      if (cut_rise && fill_req_q && job_stale(cut_i, fill_job_q)) begin
        fill_req_q <= 1'b0;
      end
      if (fill_start) begin
        fill_req_q    <= 1'b0;
        fill_active_q <= 1'b1;
        fill_kind_q   <= (fill_bank_seen_q != '0) ? FILL_BANK : FILL_RUN;
        fill_tok_q    <= '0;
      end
      if (fill_active_q) begin
        fill_tok_q <= fill_tok_q + 1'b1;
      end
      if (fill_end) begin
        ctl_fake_q <= 1'b1;
        ctl_kind_q <= fill_kind_q;
        if ((fill_kind_q == FILL_BANK) && fill_run_q) begin
          fill_kind_q <= FILL_RUN;
        end else begin
          fill_active_q <= 1'b0;
        end
      end
      if (page_out_end) begin
        ctl_fake_q <= 1'b0;
      end
      if (sum_valid) begin
        sum_tok_q <= sum_tok + 1'b1;
        if (sum_tok == LAST_TOK) begin
          sum_empty_q <= fill_active_q ? (fill_kind_q != FILL_RUN) : sum_meta_q.job.part_last;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_due) begin
      fill_job_q       <= score_i.job;
      fill_run_q       <= !score_i.job.part_first;
      fill_bank_seen_q <= score_i.job.susp_bank ? restore_bank_seen_i : '0;
      fill_bank_l_q    <= restore_bank_l_i;
      for (int r = 0; r < ROWS; r++) begin
        fill_l_q[r] <= restore_rowst_i.m_valid[r] ? restore_rowst_i.l[r] : '0;
      end
    end
  end

  always_comb begin
    sum_valid = fill_active_q || sum_event_q;
    sum_tok   = fill_active_q ? fill_tok_q : stage_tok_q[OUT];
    for (int r = 0; r < ROWS; r++) begin
      sum_p[r] = p24[r];
      if (fill_active_q) begin
        sum_p[r] = '0;
        if ((fill_tok_q == '0) && (fill_kind_q == FILL_BANK)) sum_p[r] = fill_bank_l_q[r];
        if ((fill_tok_q == '0) && (fill_kind_q == FILL_RUN)) sum_p[r] = fill_l_q[r];
      end
    end
  end

  // ===========================================================================
  // Running sums of every row
  // ===========================================================================

  // Between partition ends the sum reports its running value on l_o at each
  // page end, which the row state to save is taken from
  logic [ROWS-1:0][SHIFT_W-1:0] ctl_shift;
  logic                         ctl_clear;
  logic [ROWS-1:0]              ctl_part_seen;
  logic [ROWS-1:0]              ctl_bank_seen;
  logic [ROWS-1:0][SHIFT_W-1:0] ctl_bank_shift;
  logic [ROWS-1:0][SHIFT_W-1:0] ctl_part_shift;
  logic                         ctl_merge_any;

  always_comb begin
    ctl_clear     = sum_meta_q.job.part_last;
    ctl_merge_any = ctl_clear && sum_code_q.merge_any;
    for (int r = 0; r < ROWS; r++) begin
      ctl_shift[r]      = sum_meta_q.shift[r];
      ctl_part_seen[r]  = ctl_clear ? sum_code_q.part_seen[r] : 1'b1;
      ctl_bank_seen[r]  = ctl_clear && sum_code_q.bank_seen[r];
      ctl_bank_shift[r] = sum_shift(sum_code_q.bank_shift[r]);
      ctl_part_shift[r] = sum_shift(sum_code_q.part_shift[r]);
    end
    if (ctl_fake_q) begin
      ctl_clear      = (ctl_kind_q != FILL_RUN);
      ctl_merge_any  = 1'b0;
      ctl_shift      = '0;
      ctl_part_seen  = (ctl_kind_q == FILL_BANK) ? fill_bank_seen_q : '0;
      ctl_bank_seen  = '0;
      ctl_bank_shift = '0;
      ctl_part_shift = '0;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_sum
    ew_softmax_sum u_sum (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .p_valid_i   (sum_valid),
        .tok_i       (sum_tok),
        .p_i         (sum_p[r]),
        .shift_i     (ctl_shift[r]),
        .clear_i     (ctl_clear),
        .part_seen_i (ctl_part_seen[r]),
        .bank_seen_i (ctl_bank_seen[r]),
        .bank_shift_i(ctl_bank_shift[r]),
        .part_shift_i(ctl_part_shift[r]),
        .merge_any_i (ctl_merge_any),
        .l_valid_o   (l_valid[r]),
        .l_o         (l[r])
    );
  end

  // ===========================================================================
  // Row state at each page end, kept for a suspend
  // ===========================================================================

  localparam int DONE_STEPS = 7;

  logic        [DONE_STEPS-1:0]       done_pipe_q;
  logic        [      ROWS-1:0][31:0] l_page_q;
  logic        [      ROWS-1:0][31:0] bank_l_q;
  logic                               done_valid_q;
  // Only the row state fields of the page records are read
  /* verilator lint_off UNUSEDSIGNAL */
  page_meta_t                         done_meta_q;
  merge_code_t                        done_code_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      ROWS-1:0][31:0] done_l_q;
  logic        [      ROWS-1:0][31:0] done_bank_l_q;
  logic                               save_pend_q;
  logic                               save_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pipe_q  <= '0;
      done_valid_q <= 1'b0;
      save_pend_q  <= 1'b0;
    end else begin
      done_pipe_q <= {
        done_pipe_q[DONE_STEPS-2:0], sum_valid && !fill_active_q && (sum_tok == LAST_TOK)
      };
      if (done_pipe_q[DONE_STEPS-1]) begin
        done_valid_q <= 1'b1;
      end
      if (cut_rise) begin
        save_pend_q <= !(cut_i.none || cut_i.kept || cut_i.pass_last || cut_i.cmd_last);
      end
      if (save_push) begin
        save_pend_q <= 1'b0;
      end
    end
  end

  // The sum's page end falls four cycles after its last token, and the bank
  // merge two cycles later
  always_ff @(posedge clk_i) begin
    if (done_pipe_q[3]) begin
      l_page_q <= l;
    end
    // The bank page of a restore sets the bank sum too, because a cut before
    // the next partition end saves it from here.
    if (l_valid[0] && (!ctl_fake_q || (ctl_kind_q == FILL_BANK))) begin
      bank_l_q <= l;
    end
    if (done_pipe_q[DONE_STEPS-1]) begin
      done_meta_q   <= sum_meta_q;
      done_code_q   <= sum_code_q;
      done_l_q      <= l_page_q;
      done_bank_l_q <= bank_l_q;
    end
  end

  assign save_match = done_valid_q && (done_meta_q.job.cmd == cut_i.cmd)
                      && (done_meta_q.job.pass == cut_i.pass) && (done_meta_q.job.lpage == cut_i.lpage)
                      && !done_meta_q.job.high;
  assign save_push = save_pend_q && save_match && rs_room && !rowst_push;

  // ===========================================================================
  // Row state out
  // ===========================================================================

  typedef struct packed {
    rowstate_t                   rowst;
    logic [ROWS-1:0][EW_M_W-1:0] bank_m;
    logic [ROWS-1:0][31:0]       bank_l;
    logic [ROWS-1:0]             bank_seen;
  } rowst_entry_t;

  rowst_entry_t                          entry_new;
  rowst_entry_t                          entry_out;
  logic                                  rowst_in_ready;
  logic         [$clog2(RS_DEPTH+1)-1:0] rowst_count;

  always_comb begin
    entry_new = '0;
    if (save_push) begin
      entry_new.rowst.job      = done_meta_q.job;
      entry_new.rowst.job.susp = 1'b1;
      entry_new.rowst.nan      = done_meta_q.nan;
      for (int r = 0; r < ROWS; r++) begin
        if (!done_meta_q.job.part_last && done_meta_q.m_valid[r]) begin
          entry_new.rowst.m_valid[r] = 1'b1;
          entry_new.rowst.m[r]       = done_meta_q.m[r];
          entry_new.rowst.l[r]       = done_l_q[r];
        end
        entry_new.bank_seen[r] = done_code_q.bank_valid[r];
        entry_new.bank_m[r]    = done_code_q.bank_m[r];
        entry_new.bank_l[r]    = done_code_q.bank_valid[r] ? done_bank_l_q[r] : '0;
      end
    end else begin
      entry_new.rowst.job     = sum_meta_q.job;
      entry_new.rowst.m_valid = sum_code_q.bank_valid;
      for (int r = 0; r < ROWS; r++) begin
        entry_new.rowst.m[r] = sum_code_q.bank_valid[r] ? sum_code_q.bank_m[r] : '0;
        entry_new.rowst.l[r] = sum_code_q.bank_valid[r] ? l[r] : '0;
      end
      entry_new.rowst.nan = sum_meta_q.nan;
    end
  end

  assign rowst_push = l_valid[0] && !ctl_fake_q && sum_meta_q.job.pass_last;

  ew_fifo #(
      .T    (rowst_entry_t),
      .DEPTH(RS_DEPTH)
  ) u_rowst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rowst_push || save_push),
      .in_ready_o (rowst_in_ready),
      .in_i       (entry_new),
      .out_valid_o(rowst_valid_o),
      .out_ready_i(rowst_ready_i),
      .out_o      (entry_out),
      .count_o    (rowst_count)
  );

  assign rowst_o = entry_out.rowst;
  assign rowst_bank_m_o = entry_out.bank_m;
  assign rowst_bank_l_o = entry_out.bank_l;
  assign rowst_bank_seen_o = entry_out.bank_seen;

  // ===========================================================================
  // Restore of the row state before a resume job
  // ===========================================================================

  // The resume job's first score waits until the end steps of the page
  // before it are done, since they write the same registers
  assign restore_need = live_q && score_valid_i && !score_stale && score_i.job.resume
                        && (!score_i.job.part_first || score_i.job.susp_bank) && !restored_q;
  assign restore_due = restore_need && !end1_q && !end2_q && !end3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restored_q <= 1'b0;
    end else begin
      if (restore_due) begin
        restored_q <= 1'b1;
      end
      if ((page_in_end && score_i.job.resume) || cut_rise) begin
        restored_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_score_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (score_valid_i && !score_stale) |-> (score_i.tok == wtok_q));
  a_score_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (score_valid_i && !score_ready_o) |=> (score_valid_i && $stable(
      score_i
  )));
  a_prob_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (prob_valid_o && !prob_ready_i) |=> (prob_valid_o && $stable(
      prob_o
  )));
  a_rowst_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rowst_valid_o && !rowst_ready_i) |=> (rowst_valid_o && $stable(
      rowst_o
  )));
  a_meta_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end2_live |-> !meta_ok_q[end2_half_q] && full_q[end2_half_q]);
  a_rowst_room_save :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_push |-> rowst_in_ready);
  a_fill_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_active_q && sum_event_q));
  a_restore_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_due |-> restore_valid_i);
  a_one_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_in |-> !marker_pend_q && cut_i.valid);
  a_no_live_after_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue && cut_i.valid) |-> !job_stale(
      cut_i, meta_q[rsel_q].job
  ) || (rtok_q != '0));
  a_marker_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue && issue_marker));
  a_rowst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rowst_push |-> rowst_in_ready);
  a_rs_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rs_count_q <= RS_CNT_W'(RS_DEPTH)) && (rowst_count <= rs_count_q));
  a_page_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_in_end |-> !end1_q && !end2_q);
  a_sum_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (l_valid == '0) || (l_valid == '1));
  for (genvar r = 0; r < ROWS; r++) begin : g_row_asserts
    a_masked_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prob_valid_o && !prob_o.vis[r]) |-> (prob_o.p[r] == '0));
    a_sum_input :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_valid_q[OUT] && !stage_vis_q[OUT][r]) |-> (p24[r] == '0));

    // A visible score never lies above the row's running maximum
    a_below_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue && buf_vis_q[rsel_q][rtok_q][r])
      |-> (EW_M_W'($signed(
        buf_score_q[rsel_q][rtok_q][r][EW_SCORE_W-1:EW_SCORE_FRAC]
    )) < $signed(
        meta_q[rsel_q].m[r]
    )) || ((EW_M_W'($signed(
        buf_score_q[rsel_q][rtok_q][r][EW_SCORE_W-1:EW_SCORE_FRAC]
    )) == $signed(
        meta_q[rsel_q].m[r]
    )) && (buf_score_q[rsel_q][rtok_q][r][EW_SCORE_FRAC-1:0] == '0)));
  end
`endif

endmodule
