// =============================================================================
// ew_softmax_write.sv
// Page score buffer, running maximum and bank maximum
// =============================================================================

module ew_softmax_write
  import ew_pkg::*;
  import ew_softmax_pkg::*;
#(
    parameter type score_t    = ew_score_t,
    parameter type rowstate_t = ew_rowstate_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Suspend point
    input  ew_cut_t cut_i,
    output logic    cut_rise_o,
    output logic    rd_stale_o,

    input  logic          score_valid_i,
    output logic          score_ready_o,
    input  score_t        score_i,
    input  logic   [31:0] score_vscale_i,
    output logic          page_in_end_o,
    output logic          marker_in_o,
    output logic          wsel_o,

    // Read position and the halves the read side holds
    input logic                rsel_i,
    input logic [EW_TOK_W-1:0] rtok_i,
    input logic [         1:0] full_i,
    input logic [         1:0] meta_ok_i,

    // Token and page state at the read position
    output ew_score_row_t                rd_score_o,
    output logic           [EW_ROWS-1:0] rd_vis_o,
    output ew_page_meta_t                rd_meta_o,
    output ew_merge_code_t               rd_code_o,

    // Page state written to a half
    output logic end2_live_o,
    output logic end2_half_o,

    // Row state held by the suspend store, loaded before a resume job
    input  logic                                restore_valid_i,
    // Only the maximum, its valid bits and the pass state are restored here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rowstate_t                           restore_rowst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [EW_ROWS-1:0][EW_M_W-1:0] restore_bank_m_i,
    input  logic      [EW_ROWS-1:0]             restore_bank_seen_i,
    output logic                                restore_due_o
);

  localparam int ROWS = EW_ROWS;
  localparam int TOKENS = EW_TOKENS;
  localparam int TOK_W = EW_TOK_W;
  localparam int INT_W = EW_SCORE_W - EW_SCORE_FRAC;
  localparam int CEIL_W = INT_W + 1;
  localparam int SHIFT_W = EW_SHIFT_W;
  localparam logic [TOK_W-1:0] LAST_TOK = TOK_W'(TOKENS - 1);
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = '1;
  localparam int MERGE_W = EW_MERGE_W;
  localparam int M_DIFF_W = EW_M_W + 1;
  localparam logic [MERGE_W-1:0] MERGE_CLEAR = MERGE_W'(1 << (EW_WACC_EXP_W));

  typedef logic signed [EW_M_W-1:0] m_word_t;

  // ===========================================================================
  // Page buffer and page maximum
  // ===========================================================================

  logic                                                 wsel_q;
  logic          [     TOK_W-1:0]                       wtok_q;
  ew_score_row_t [           1:0][TOKENS-1:0]           buf_score_q;
  logic          [           1:0][TOKENS-1:0][ROWS-1:0] buf_vis_q;
  logic signed   [EW_SCORE_W-1:0]                       page_max_q    [ROWS];
  logic          [      ROWS-1:0]                       page_seen_q;
  logic          [      ROWS-1:0]                       pass_nan_q;
  ew_status_e                                           pass_err_q;
  logic          [          31:0]                       pass_detail_q;
  ew_job_t                                              wjob_q;
  logic          [          31:0]                       wvscale_q;
  logic                                                 score_fire;
  logic                                                 page_in_end;
  logic                                                 end_half_q;

  // A half still being read takes the next page's scores into slots already
  // issued, so pages stream back to back
  logic                                                 slot_free;

  // Inputs are refused through reset and accepted from the first cycle after it
  logic                                                 live_q;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_seen_q <= 1'b0;
    end else begin
      cut_seen_q <= cut_i.valid;
    end
  end

  assign cut_rise = cut_i.valid && !cut_seen_q;
  assign score_stale = job_stale(cut_i, score_i.job);
  assign dirty = cut_rise && (wstate_job_q.cmd == cut_i.cmd) && !wstate_job_q.high;
  assign slot_free = (rsel_i == wsel_q) && meta_ok_i[wsel_q] && (rtok_i > wtok_q);
  assign score_ready_o = live_q && (score_stale || ((!full_i[wsel_q] || slot_free) && !restore_need));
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
  // pass state is restarted there and the new score merged on top. A pass's
  // first page restarts it too, because a page of another command can follow
  // a cut page with no pass end between them.
  logic                     pass_first;
  logic                     pass_restart;
  logic        [  ROWS-1:0] nan_base;
  ew_status_e               err_base;
  logic        [      31:0] detail_base;

  assign pass_first = score_fire && (score_i.tok == '0) && score_i.job.part_first
                      && (score_i.job.part == '0);
  assign pass_restart = (end1_q && wjob_q.pass_last) || pass_first || dirty;
  assign nan_base = pass_restart ? '0 : pass_nan_q;
  assign err_base = pass_restart ? EW_ST_OK : pass_err_q;
  assign detail_base = pass_restart ? '0 : pass_detail_q;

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
      // A stale page being written restarts its half
      if (cut_rise && (wtok_q != '0) && job_stale(cut_i, wjob_q)) begin
        wtok_q <= '0;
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
  m_word_t                  m_q          [ROWS];
  logic          [ROWS-1:0] m_valid_q;
  ew_page_meta_t            meta_q       [   2];
  ew_page_meta_t            meta_new;
  m_word_t                  m_next       [ROWS];
  logic          [ROWS-1:0] m_valid_next;
  logic          [ROWS-1:0] m_valid_base;

  // A partition's first page starts from no maximum, whatever page came before
  assign m_valid_base = end2_job_q.part_first ? '0 : m_valid_q;

  always_comb begin
    meta_new        = '0;
    meta_new.job    = end2_job_q;
    meta_new.nan    = end2_nan_q;
    meta_new.vscale = end2_vscale_q;
    for (int r = 0; r < ROWS; r++) begin
      m_word_t rise;
      rise            = EW_M_W'(end2_ceil_q[r]) - m_q[r];
      m_next[r]       = m_q[r];
      m_valid_next[r] = m_valid_base[r] || end2_seen_q[r];
      if (end2_seen_q[r] && !m_valid_base[r]) begin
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

  logic                      end3_q;
  logic                      end3_live;
  ew_job_t                   end3_job_q;
  logic                      end3_half_q;
  logic                      end3_part_last_q;
  logic                      end3_pass_last_q;
  m_word_t                   end3_m_q         [ROWS];
  logic           [ROWS-1:0] end3_seen_q;
  m_word_t                   bank_m_q         [ROWS];
  logic           [ROWS-1:0] bank_seen_q;
  logic           [ROWS-1:0] bank_seen_base;
  ew_merge_code_t            code_new;
  ew_merge_code_t            code_q           [   2];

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
  // maximum and added. A pass's first partition starts from an empty bank.
  assign bank_seen_base = (end3_job_q.part == '0) ? '0 : bank_seen_q;

  always_comb begin
    code_new = '0;
    for (int r = 0; r < ROWS; r++) begin
      logic signed [M_DIFF_W-1:0] up;
      logic signed [M_DIFF_W-1:0] down;
      up                     = M_DIFF_W'(end3_m_q[r]) - M_DIFF_W'(bank_m_q[r]);
      down                   = M_DIFF_W'(bank_m_q[r]) - M_DIFF_W'(end3_m_q[r]);
      code_new.part_seen[r]  = end3_part_last_q && end3_seen_q[r];
      code_new.bank_seen[r]  = bank_seen_base[r];
      code_new.bank_m[r]     = bank_m_q[r];
      code_new.bank_valid[r] = bank_seen_base[r] || code_new.part_seen[r];
      if (code_new.part_seen[r] && !bank_seen_base[r]) begin
        code_new.bank_m[r] = end3_m_q[r];
      end else if (code_new.part_seen[r] && (up > 0)) begin
        code_new.bank_m[r]     = end3_m_q[r];
        code_new.bank_shift[r] = merge_shift(up);
      end else if (code_new.part_seen[r]) begin
        code_new.part_shift[r] = merge_shift(down);
      end
    end
    code_new.merge_any = ((code_new.part_seen & bank_seen_base) != '0);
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
      // Not gated by susp_bank as the row sum is. A resume job without a bank
      // image continues partition 0, which reads no bank (a_restore_no_bank).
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
  // Restore of the row state before a resume job
  // ===========================================================================

  // The resume job's first score waits until the end steps of the page
  // before it are done, since they write the same registers. Until the resume
  // page is in, the last written job is the resume job, and only a cut that
  // makes it stale drops the restore, so a cut of another command never feeds
  // a second restore page into the sum.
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
      if ((page_in_end && score_i.job.resume) || (cut_rise && job_stale(cut_i, wstate_job_q))) begin
        restored_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cut_rise_o    = cut_rise;
  assign rd_stale_o    = job_stale(cut_i, half_job_q[rsel_i]);
  assign page_in_end_o = page_in_end;
  assign marker_in_o   = marker_in;
  assign wsel_o        = wsel_q;
  assign rd_score_o    = buf_score_q[rsel_i][rtok_i];
  assign rd_vis_o      = buf_vis_q[rsel_i][rtok_i];
  assign rd_meta_o     = meta_q[rsel_i];
  assign rd_code_o     = code_q[rsel_i];
  assign end2_live_o   = end2_live;
  assign end2_half_o   = end2_half_q;
  assign restore_due_o = restore_due;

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
  a_restore_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_due |-> restore_valid_i);
  a_page_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_in_end |-> !end1_q && !end2_q);

  // A partition's first page starts from no maximum and a pass's first
  // partition from an empty bank
  a_first_m :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (end2_q && end2_job_q.part_first) |-> (m_valid_next == end2_seen_q) && (meta_new.shift == '0));
  a_first_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (end3_q && (end3_job_q.part == '0)) |-> (code_new.bank_seen == '0) && !code_new.merge_any);

  // A resume job without a bank image continues the pass's first partition,
  // and its row state was saved with no bank row seen
  a_restore_no_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (restore_due && !score_i.job.susp_bank) |-> (score_i.job.part == '0)
                                                && (restore_bank_seen_i == '0));

  // A pass's flags start from its first score
  a_first_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_first |=> (pass_nan_q == $past(
      score_i.vis & score_i.nonfinite
  )) && (pass_err_q == $past(
      score_i.job.err
  )));
`endif

endmodule
