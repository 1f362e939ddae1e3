// =============================================================================
// ew_softmax_row.sv
// Running sums, sum fills and row state out
// =============================================================================

module ew_softmax_row
  import ew_pkg::*;
  import ew_softmax_pkg::*;
#(
    parameter type rowstate_t = ew_rowstate_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Suspend point, of which only the page and kind are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ew_cut_t cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    cut_rise_i,

    // Row state held by the suspend store, loaded before a resume job
    input logic                          restore_due_i,
    // Only the partition flags of the resume job and the sums are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ew_job_t                       restore_job_i,
    input rowstate_t                     restore_rowst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [EW_ROWS-1:0][31:0] restore_bank_l_i,
    input logic      [EW_ROWS-1:0]       restore_bank_seen_i,

    // Tokens from the read side
    input logic           [EW_TOK_W-1:0]       rtok_i,
    input logic                                issue_marker_i,
    input logic                                runout_i,
    input logic                                fill_go_i,
    input logic                                rs_claim_i,
    input logic                                stage_idle_i,
    input logic                                out_real_i,
    input logic                                page_out_end_i,
    input logic                                stale_out_end_i,
    input ew_page_meta_t                       out_meta_i,
    input ew_merge_code_t                      out_code_i,
    input logic           [EW_TOK_W-1:0]       out_tok_i,
    input logic           [ EW_ROWS-1:0][31:0] p24_i,

    // Sum fills and row state room
    output logic flush_pend_o,
    output logic fill_req_o,
    output logic fill_active_o,
    output logic rs_room_o,

    output logic      rowst_valid_o,
    input  logic      rowst_ready_i,
    output rowstate_t rowst_o,

    // Split-K bank terms, held with a row state marked susp
    output logic [EW_ROWS-1:0][EW_M_W-1:0] rowst_bank_m_o,
    output logic [EW_ROWS-1:0][      31:0] rowst_bank_l_o,
    output logic [EW_ROWS-1:0]             rowst_bank_seen_o
);

  localparam int ROWS = EW_ROWS;
  localparam int TOKENS = EW_TOKENS;
  localparam int TOK_W = EW_TOK_W;
  localparam int SHIFT_W = EW_SHIFT_W;
  localparam int RS_DEPTH = 2;
  localparam int RS_CNT_W = $clog2(RS_DEPTH + 1);
  localparam logic [TOK_W-1:0] LAST_TOK = TOK_W'(TOKENS - 1);
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = '1;
  localparam int MERGE_W = EW_MERGE_W;

  logic           [RS_CNT_W-1:0]       rs_count_q;
  logic                                rs_room;
  logic                                rowst_push;
  logic                                save_push;
  logic                                rowst_pop;
  logic                                flush_pend_q;
  logic                                fill_req_q;
  logic                                fill_active_q;

  // ===========================================================================
  // Page records at the sum
  // ===========================================================================

  logic                                sum_event_q;
  // The row state takes m from the bank, not from the page
  /* verilator lint_off UNUSEDSIGNAL */
  ew_page_meta_t                       sum_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ew_merge_code_t                      sum_code_q;
  logic           [    ROWS-1:0]       part_end;
  logic           [    ROWS-1:0][31:0] bank_sum;
  logic           [    ROWS-1:0][31:0] run_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_event_q <= 1'b0;
    end else begin
      sum_event_q <= out_real_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_out_end_i) begin
      sum_meta_q <= out_meta_i;
      sum_code_q <= out_code_i;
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
  logic  [EW_CMD_W-1:0]    sum_cmd_q;
  logic                    sum_high_q;
  logic  [EW_CMD_W-1:0]    flush_cmd_q;
  logic                    sum_cut_own;
  logic                    pipe_empty;
  logic                    flush_start;
  logic                    fill_drop;
  logic                    fill_start;
  logic                    fill_end;
  fill_e                   ctl_kind_q;
  logic                    ctl_fake_q;
  logic                    sum_valid;
  logic  [TOK_W-1:0]       sum_tok;
  logic  [ ROWS-1:0][31:0] sum_p;

  // Only the command fields of the resume job are read
  /* verilator lint_off UNUSEDSIGNAL */
  ew_job_t fill_job_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pipe_empty = stage_idle_i && !sum_event_q;
  assign sum_cut_own = !sum_high_q && (sum_cmd_q == flush_cmd_q);
  assign flush_start = flush_pend_q && !fill_active_q && pipe_empty;
  // A cut that makes the resume page stale in the cycle the restore page would
  // start drops it as well, so a stale restore never enters the sum
  assign fill_drop   = cut_rise_i && job_stale(cut_i, fill_job_q);
  assign fill_start  = fill_go_i && !flush_pend_q && !fill_active_q && pipe_empty
                       && (rtok_i == '0) && (sum_tok_q == '0) && !fill_drop;
  assign fill_end = fill_active_q && (fill_tok_q == LAST_TOK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q  <= 1'b0;
      fill_req_q    <= 1'b0;
      fill_active_q <= 1'b0;
      fill_tok_q    <= '0;
      fill_kind_q   <= FILL_FLUSH;
      sum_tok_q     <= '0;
      sum_empty_q   <= 1'b1;
      sum_cmd_q     <= '0;
      sum_high_q    <= 1'b0;
      flush_cmd_q   <= '0;
      ctl_fake_q    <= 1'b0;
      ctl_kind_q    <= FILL_FLUSH;
    end else begin
      // A page that ran out leaves the sum partway through it, and the page
      // after it may be of another command ahead of the cut's marker
      if (issue_marker_i || runout_i) begin
        flush_pend_q <= 1'b1;
        flush_cmd_q  <= cut_i.cmd;
      end
      // A high command's pages emitted ahead of the marker can leave one of
      // its partitions open in the sum. That running sum is kept, and only a
      // page cut short or the cut command's own running sum is flushed.
      if (flush_start) begin
        flush_pend_q <= 1'b0;
        if ((sum_tok_q != '0) || (!sum_empty_q && sum_cut_own)) begin
          fill_active_q <= 1'b1;
          fill_kind_q   <= FILL_FLUSH;
          fill_tok_q    <= sum_tok_q;
        end
      end
      if (restore_due_i) begin
        fill_req_q <= 1'b1;
      end
      // A cut that makes the resume page stale drops a restore page that has
      // not started, because the sum would otherwise carry the saved value
      // into the pages of the command that preempted it.
      if (fill_req_q && fill_drop) begin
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
      if (page_out_end_i) begin
        ctl_fake_q <= 1'b0;
      end
      if (sum_valid) begin
        sum_tok_q <= sum_tok + 1'b1;
        if (sum_tok == LAST_TOK) begin
          sum_empty_q <= fill_active_q ? (fill_kind_q != FILL_RUN) : sum_meta_q.job.part_last;
          sum_cmd_q   <= fill_active_q ? fill_job_q.cmd : sum_meta_q.job.cmd;
          sum_high_q  <= !fill_active_q && sum_meta_q.job.high;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_due_i) begin
      fill_job_q       <= restore_job_i;
      fill_run_q       <= !restore_job_i.part_first;
      fill_bank_seen_q <= restore_job_i.susp_bank ? restore_bank_seen_i : '0;
      fill_bank_l_q    <= restore_bank_l_i;
      for (int r = 0; r < ROWS; r++) begin
        fill_l_q[r] <= restore_rowst_i.m_valid[r] ? restore_rowst_i.l[r] : '0;
      end
    end
  end

  always_comb begin
    sum_valid = fill_active_q || sum_event_q;
    sum_tok   = fill_active_q ? fill_tok_q : out_tok_i;
    for (int r = 0; r < ROWS; r++) begin
      sum_p[r] = p24_i[r];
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

  logic [ROWS-1:0][SHIFT_W-1:0] ctl_shift;
  logic                         ctl_clear;
  logic                         ctl_part_first;
  logic [ROWS-1:0]              ctl_part_seen;
  logic [ROWS-1:0]              ctl_bank_seen;
  logic [ROWS-1:0][SHIFT_W-1:0] ctl_bank_shift;
  logic [ROWS-1:0][SHIFT_W-1:0] ctl_part_shift;
  logic                         ctl_merge_any;

  always_comb begin
    ctl_clear      = sum_meta_q.job.part_last;
    ctl_part_first = sum_meta_q.job.part_first;
    ctl_merge_any  = ctl_clear && sum_code_q.merge_any;
    for (int r = 0; r < ROWS; r++) begin
      ctl_shift[r]      = sum_meta_q.shift[r];
      ctl_part_seen[r]  = ctl_clear ? sum_code_q.part_seen[r] : 1'b1;
      ctl_bank_seen[r]  = ctl_clear && sum_code_q.bank_seen[r];
      ctl_bank_shift[r] = sum_shift(sum_code_q.bank_shift[r]);
      ctl_part_shift[r] = sum_shift(sum_code_q.part_shift[r]);
    end
    if (ctl_fake_q) begin
      ctl_clear      = (ctl_kind_q != FILL_RUN);
      ctl_part_first = 1'b0;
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
        .part_first_i(ctl_part_first),
        .part_seen_i (ctl_part_seen[r]),
        .bank_seen_i (ctl_bank_seen[r]),
        .bank_shift_i(ctl_bank_shift[r]),
        .part_shift_i(ctl_part_shift[r]),
        .merge_any_i (ctl_merge_any),
        .part_end_o  (part_end[r]),
        .bank_sum_o  (bank_sum[r]),
        .run_sum_o   (run_sum[r])
    );
  end

  // ===========================================================================
  // Row state at each page end, kept for a suspend
  // ===========================================================================

  localparam int DONE_STEPS = 8;

  logic           [DONE_STEPS-1:0]       done_pipe_q;
  logic           [  EW_CMD_W-1:0]       done_pipe_cmd_q;
  logic                                  done_valid_q;
  // Only the row state fields of the page records are read
  /* verilator lint_off UNUSEDSIGNAL */
  ew_page_meta_t                         done_meta_q;
  ew_merge_code_t                        done_code_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [      ROWS-1:0][31:0] done_l_q;
  logic           [      ROWS-1:0][31:0] done_bank_l_q;
  logic                                  save_pend_q;
  logic                                  save_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pipe_q     <= '0;
      done_pipe_cmd_q <= '0;
      done_valid_q    <= 1'b0;
      save_pend_q     <= 1'b0;
    end else begin
      done_pipe_q <= {
        done_pipe_q[DONE_STEPS-2:0], sum_valid && !fill_active_q && (sum_tok == LAST_TOK)
      };
      if (sum_valid && !fill_active_q && (sum_tok == LAST_TOK)) begin
        done_pipe_cmd_q <= sum_meta_q.job.cmd;
      end
      if (done_pipe_q[DONE_STEPS-1]) begin
        done_valid_q <= 1'b1;
      end
      if (cut_rise_i) begin
        save_pend_q <= !(cut_i.none || cut_i.kept || cut_i.pass_last || cut_i.cmd_last);
      end
      if (save_push) begin
        save_pend_q <= 1'b0;
      end
    end
  end

  // The sum's running register takes the page end five cycles after the last
  // token, and its bank register the bank merge two cycles later. Both hold
  // until the next page end, at least 16 cycles on.
  always_ff @(posedge clk_i) begin
    if (done_pipe_q[DONE_STEPS-1]) begin
      done_meta_q   <= sum_meta_q;
      done_code_q   <= sum_code_q;
      done_l_q      <= run_sum;
      done_bank_l_q <= bank_sum;
    end
  end

  // A cut at a pass's last page saves nothing, so such a record is never the
  // cut page's. It can be the last page of an earlier command in the slot.
  // The save also waits while a page end of the cut's command slot is on its
  // way to the record, since the record held then is older. A slot is reused
  // only after its command completes, so that record is not another
  // command's page, but the wait keeps the save right even for a slot reused
  // at once. Page ends of other slots do not hold it, because they would
  // overwrite the cut page's record while the save waited.
  assign save_match = done_valid_q && !((done_pipe_q != '0) && (done_pipe_cmd_q == cut_i.cmd))
                      && (done_meta_q.job.cmd == cut_i.cmd)
                      && (done_meta_q.job.pass == cut_i.pass) && (done_meta_q.job.lpage == cut_i.lpage)
                      && !done_meta_q.job.high && !done_meta_q.job.pass_last;
  assign save_push = save_pend_q && save_match && rs_room && !rowst_push;

  // ===========================================================================
  // Row state sums
  // ===========================================================================

  // The FIFO holds every row state field but l. A pass's l is in the bank sum
  // register only from the cycle after the push, so it is written here then,
  // and a row state at the head in that cycle reads it from the sum.
  localparam int RS_PTR_W = $clog2(RS_DEPTH);

  logic [RS_PTR_W-1:0]                 rs_wr_ptr_q;
  logic [RS_PTR_W-1:0]                 rs_rd_ptr_q;
  logic [RS_DEPTH-1:0][ROWS-1:0][31:0] rs_l_q;
  logic                                late_q;
  logic [RS_PTR_W-1:0]                 late_ptr_q;
  logic [    ROWS-1:0]                 late_keep_q;
  logic [    ROWS-1:0][    31:0]       late_l;
  logic [    ROWS-1:0][    31:0]       save_l;
  logic [    ROWS-1:0][    31:0]       head_l;

  function automatic logic [RS_PTR_W-1:0] rs_next(input logic [RS_PTR_W-1:0] ptr);
    return (ptr == RS_PTR_W'(RS_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      late_l[r] = late_keep_q[r] ? bank_sum[r] : '0;
      save_l[r] = (!done_meta_q.job.part_last && done_meta_q.m_valid[r]) ? done_l_q[r] : '0;
    end
    head_l = (late_q && (late_ptr_q == rs_rd_ptr_q)) ? late_l : rs_l_q[rs_rd_ptr_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_wr_ptr_q <= '0;
      rs_rd_ptr_q <= '0;
      late_q      <= 1'b0;
    end else begin
      late_q <= rowst_push;
      if (rowst_push || save_push) begin
        rs_wr_ptr_q <= rs_next(rs_wr_ptr_q);
      end
      if (rowst_pop) begin
        rs_rd_ptr_q <= rs_next(rs_rd_ptr_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rowst_push) begin
      late_ptr_q  <= rs_wr_ptr_q;
      late_keep_q <= sum_code_q.bank_valid;
    end
    if (save_push) begin
      rs_l_q[rs_wr_ptr_q] <= save_l;
    end
    if (late_q) begin
      rs_l_q[late_ptr_q] <= late_l;
    end
  end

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
  logic                                  rowst_head;

  // ===========================================================================
  // Row states withdrawn by a cut
  // ===========================================================================

  // A pass's row state is pushed once its last page has been summed, while
  // the output array can still be short of that page's last tokens. A later
  // cut that makes the page stale drops it there, so its row state is
  // withdrawn here as well, from the sum or from the FIFO. Each FIFO entry
  // keeps its page for the check. Suspend images are never withdrawn.
  typedef struct packed {
    logic                  open;
    logic [EW_CMD_W-1:0]   cmd;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
  } rs_page_t;

  // A cut with no page of its command in the output array can follow the
  // command's last page by a cycle or two, and it withdraws nothing
  function automatic logic page_stale(input ew_cut_t cut, input rs_page_t page);
    ew_job_t job;
    job       = '0;
    job.cmd   = page.cmd;
    job.pass  = page.pass;
    job.lpage = page.lpage;
    return page.open && !cut.none && job_stale(cut, job);
  endfunction

  rs_page_t                sum_page;
  logic                    sum_drop_q;
  logic                    push_drop;
  rs_page_t [RS_DEPTH-1:0] rs_page_q;
  logic     [RS_DEPTH-1:0] rs_drop_q;
  logic                    head_drop;

  always_comb begin
    sum_page       = '0;
    sum_page.open  = !sum_meta_q.job.high;
    sum_page.cmd   = sum_meta_q.job.cmd;
    sum_page.pass  = sum_meta_q.job.pass;
    sum_page.lpage = sum_meta_q.job.lpage;
  end

  assign push_drop = sum_drop_q || page_stale(cut_i, sum_page);
  assign head_drop = rowst_head && rs_drop_q[rs_rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_drop_q <= 1'b0;
      rs_page_q  <= '0;
      rs_drop_q  <= '0;
    end else begin
      if (page_out_end_i) begin
        sum_drop_q <= 1'b0;
      end else if (page_stale(cut_i, sum_page)) begin
        sum_drop_q <= 1'b1;
      end
      for (int s = 0; s < RS_DEPTH; s++) begin
        if (page_stale(cut_i, rs_page_q[s])) begin
          rs_drop_q[s] <= 1'b1;
        end
      end
      if (rowst_push) begin
        rs_page_q[rs_wr_ptr_q] <= sum_page;
        rs_drop_q[rs_wr_ptr_q] <= push_drop;
      end else if (save_push) begin
        rs_page_q[rs_wr_ptr_q] <= '0;
        rs_drop_q[rs_wr_ptr_q] <= 1'b0;
      end
    end
  end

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
      end
      entry_new.rowst.nan = sum_meta_q.nan;
    end
  end

  assign rowst_push = part_end[0] && !ctl_fake_q && sum_meta_q.job.pass_last;

  ew_fifo #(
      .T    (rowst_entry_t),
      .DEPTH(RS_DEPTH)
  ) u_rowst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rowst_push || save_push),
      .in_ready_o (rowst_in_ready),
      .in_i       (entry_new),
      .out_valid_o(rowst_head),
      .out_ready_i(rowst_ready_i || head_drop),
      .out_o      (entry_out),
      .count_o    (rowst_count)
  );

  assign rowst_valid_o = rowst_head && !head_drop;

  always_comb begin
    rowst_o   = entry_out.rowst;
    rowst_o.l = head_l;
  end

  assign rowst_bank_m_o = entry_out.bank_m;
  assign rowst_bank_l_o = entry_out.bank_l;
  assign rowst_bank_seen_o = entry_out.bank_seen;

  // ===========================================================================
  // Room for row states
  // ===========================================================================

  // A pass's last page may start only when its row state has a place to go
  assign rs_room = (rs_count_q != RS_CNT_W'(RS_DEPTH));
  assign rowst_pop = rowst_head && (rowst_ready_i || head_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_count_q <= '0;
    end else begin
      rs_count_q <= rs_count_q
                    + RS_CNT_W'(rs_claim_i)
                    + RS_CNT_W'(save_push)
                    - RS_CNT_W'(rowst_pop)
                    - RS_CNT_W'(stale_out_end_i);
    end
  end

  assign flush_pend_o  = flush_pend_q;
  assign fill_req_o    = fill_req_q;
  assign fill_active_o = fill_active_q;
  assign rs_room_o     = rs_room;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rowst_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rowst_valid_o && !rowst_ready_i) |=> head_drop || (rowst_valid_o && $stable(
      rowst_o
  )));
  a_rowst_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rowst_valid_o |-> !page_stale(
      cut_i, rs_page_q[rs_rd_ptr_q]
  ) || $rose(
      cut_i.valid
  ));
  a_rowst_room_save :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_push |-> rowst_in_ready);
  a_fill_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_active_q && sum_event_q));
  a_flush_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_marker_i || runout_i) |-> cut_i.valid);

  // A restore page adds its saved sum to +0, so it starts on an empty sum
  a_fill_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_start |-> sum_empty_q);

  // A page that continues a partition finds the running sum of its own
  // command, left by the page before it or by a restore page
  a_sum_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (page_out_end_i && !out_meta_i.job.part_first)
    |-> !sum_empty_q && (sum_cmd_q == out_meta_i.job.cmd) && (sum_high_q == out_meta_i.job.high));
  a_rowst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rowst_push |-> rowst_in_ready);
  a_rs_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rs_count_q <= RS_CNT_W'(RS_DEPTH)) && (rowst_count <= rs_count_q));
  a_sum_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (part_end == '0) || (part_end == '1));
  a_rs_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rs_wr_ptr_q == rs_rd_ptr_q) == ((rowst_count == '0) || (rowst_count == RS_CNT_W'(RS_DEPTH))));
  a_late_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q |-> rowst_head);

  // The saved row state is the cut page's own
  a_save_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    save_push |-> (done_meta_q.job.cmd == cut_i.cmd) && (done_meta_q.job.pass == cut_i.pass)
                  && (done_meta_q.job.lpage == cut_i.lpage) && !done_meta_q.job.high
                  && !done_meta_q.job.pass_last && !cut_i.pass_last);

  // Restore pages are fed once for each resume job, until that job reaches
  // the sum or a cut makes it stale
  logic    fed_q;
  ew_job_t fed_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fed_q <= 1'b0;
    end else begin
      if (page_out_end_i && out_meta_i.job.resume) begin
        fed_q <= 1'b0;
      end
      if (cut_rise_i && job_stale(cut_i, fed_job_q)) begin
        fed_q <= 1'b0;
      end
      if (fill_start) begin
        fed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_start) begin
      fed_job_q <= fill_job_q;
    end
  end

  a_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fill_start && fed_q) |-> (fill_job_q.cmd != fed_job_q.cmd) || (fill_job_q.pass != fed_job_q.pass)
                              || (fill_job_q.lpage != fed_job_q.lpage));
`endif

endmodule
