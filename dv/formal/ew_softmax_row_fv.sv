// =============================================================================
// ew_softmax_row_fv.sv
// Formal wrapper and fill and save properties for the softmax row
// =============================================================================

module ew_softmax_row_fv
  import ew_pkg::*;
  import ew_softmax_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Suspend point
    input ew_cut_t cut_i,

    // Restore load of the write side
    input logic                  restore_due_i,
    input logic [  EW_CMD_W-1:0] restore_cmd_i,
    input logic [ EW_PASS_W-1:0] restore_pass_i,
    input logic [EW_LPAGE_W-1:0] restore_lpage_i,
    input logic                  restore_part_first_i,
    input logic                  restore_susp_bank_i,

    // Choices of the abstract read side
    input logic                  page_load_i,
    input logic [  EW_CMD_W-1:0] page_cmd_i,
    input logic [ EW_PASS_W-1:0] page_pass_i,
    input logic [EW_LPAGE_W-1:0] page_lpage_i,
    input logic                  page_part_first_i,
    input logic                  page_part_last_i,
    input logic                  page_pass_last_i,
    input logic                  page_high_i,
    input logic                  page_resume_i,
    input logic                  page_watch_i,
    input logic                  issue_go_i,
    input logic                  advance_i,
    input logic                  marker_go_i,
    input logic                  fill_ahead_i,
    input logic                  merge_any_i,

    // Row state taken by merge and finalize
    input logic rowst_ready_i,

    // The cut falls on the watched page
    input logic cut_watch_i
);

  localparam int TOK_W = EW_TOK_W;
  localparam int STAGES = 3;
  localparam int SLOTS = 1 << EW_CMD_W;
  localparam logic [TOK_W-1:0] LAST_TOK = TOK_W'(EW_TOKENS - 1);

  // Page record of the abstract read side
  typedef struct packed {
    logic [EW_CMD_W-1:0]   cmd;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
    logic                  part_first;
    logic                  part_last;
    logic                  pass_last;
    logic                  high;
    logic                  resume;
    logic                  watch;
  } page_t;

  function automatic ew_job_t page_job(input page_t page);
    ew_job_t job;
    job            = '0;
    job.cmd        = page.cmd;
    job.pass       = page.pass;
    job.lpage      = page.lpage;
    job.part_first = page.part_first;
    job.part_last  = page.part_last;
    job.pass_last  = page.pass_last;
    job.high       = page.high;
    job.resume     = page.resume;
    return job;
  endfunction

  // (pass, lpage) of a strictly later page
  function automatic logic page_after(input logic [EW_PASS_W-1:0] pass,
                                      input logic [EW_LPAGE_W-1:0] lpage,
                                      input logic [EW_PASS_W-1:0] ref_pass,
                                      input logic [EW_LPAGE_W-1:0] ref_lpage);
    return (pass > ref_pass) || ((pass == ref_pass) && (lpage > ref_lpage));
  endfunction

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Cut edge, as the write side forms it
  // ===========================================================================

  logic cut_seen_q;
  logic cut_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_seen_q <= 1'b0;
    end else begin
      cut_seen_q <= cut_i.valid;
    end
  end

  assign cut_rise = cut_i.valid && !cut_seen_q;

  // ===========================================================================
  // Abstract read side: read position, issue and output stages
  // ===========================================================================

  logic                               flush_pend;
  logic                               fill_req;
  logic                               fill_active;
  logic                               rs_room;
  logic                               rowst_valid;
  ew_rowstate_t                       rowst;
  logic                               fill_go;
  logic                               rd_full_q;
  logic         [TOK_W-1:0]           rd_tok_q;
  page_t                              rd_page_q;
  page_t                              page_new;
  logic                               rd_stale;
  logic                               hold;
  logic                               issue;
  logic                               issue_marker;
  logic                               discard;
  logic         [STAGES-1:0]          st_valid_q;
  logic         [STAGES-1:0]          st_marker_q;
  logic         [STAGES-1:0][TOK_W-1:0] st_tok_q;
  page_t        [STAGES-1:0]          st_page_q;
  logic         [TOK_W-1:0]           out_tok_q;
  page_t                              out_page;
  logic                               out_stale;
  logic                               out_real;
  logic                               page_out_end;
  logic                               stale_out_end;
  logic                               runout;
  logic                               rs_claim;

  always_comb begin
    page_new            = '0;
    page_new.cmd        = page_cmd_i;
    page_new.pass       = page_pass_i;
    page_new.lpage      = page_lpage_i;
    page_new.part_first = page_part_first_i;
    page_new.part_last  = page_part_last_i || page_pass_last_i;
    page_new.pass_last  = page_pass_last_i;
    page_new.high       = page_high_i;
    page_new.resume     = page_resume_i && !page_high_i;
    page_new.watch      = page_watch_i && !page_high_i;
  end

  assign fill_go = fill_req && fill_ahead_i;
  assign rd_stale = job_stale(cut_i, page_job(rd_page_q));
  assign hold = marker_go_i || flush_pend || fill_go || fill_active;
  assign discard = rd_full_q && (rd_tok_q == '0) && rd_stale;
  assign issue = rd_full_q && issue_go_i && advance_i
                 && ((rd_tok_q != '0)
                     || (!hold && !rd_stale && (!rd_page_q.pass_last || rs_room)));
  assign issue_marker = marker_go_i && cut_i.valid && (rd_tok_q == '0) && advance_i;
  assign rs_claim = issue && (rd_tok_q == '0) && rd_page_q.pass_last;
  assign runout = cut_rise && (rd_tok_q != '0) && rd_stale;

  assign out_page = st_page_q[STAGES-1];
  assign out_stale = job_stale(cut_i, page_job(out_page));
  assign out_real = advance_i && st_valid_q[STAGES-1] && !st_marker_q[STAGES-1] && !out_stale;
  assign page_out_end = out_real && (st_tok_q[STAGES-1] == LAST_TOK);
  assign stale_out_end = advance_i && st_valid_q[STAGES-1] && !st_marker_q[STAGES-1] && out_stale
                         && (st_tok_q[STAGES-1] == LAST_TOK) && out_page.pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_full_q   <= 1'b0;
      rd_tok_q    <= '0;
      st_valid_q  <= '0;
      st_marker_q <= '0;
    end else begin
      if (!rd_full_q && page_load_i) begin
        rd_full_q <= 1'b1;
      end
      if (issue) begin
        rd_tok_q <= rd_tok_q + 1'b1;
      end
      if ((issue && (rd_tok_q == LAST_TOK)) || discard) begin
        rd_full_q <= 1'b0;
      end
      if (advance_i) begin
        st_valid_q  <= {st_valid_q[STAGES-2:0], issue || issue_marker};
        st_marker_q <= {st_marker_q[STAGES-2:0], issue_marker};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rd_full_q && page_load_i) begin
      rd_page_q <= page_new;
    end
    if (advance_i) begin
      st_tok_q  <= {st_tok_q[STAGES-2:0], issue_marker ? LAST_TOK : rd_tok_q};
      st_page_q <= {st_page_q[STAGES-2:0], rd_page_q};
      out_tok_q <= st_tok_q[STAGES-1];
    end
  end

  // ===========================================================================
  // Row under test
  // ===========================================================================

  ew_job_t                            restore_job;
  ew_page_meta_t                      out_meta;
  ew_merge_code_t                     out_code;
  logic           [EW_ROWS-1:0][EW_M_W-1:0] rowst_bank_m;
  logic           [EW_ROWS-1:0][      31:0] rowst_bank_l;
  logic           [EW_ROWS-1:0]             rowst_bank_seen;

  always_comb begin
    restore_job            = '0;
    restore_job.cmd        = restore_cmd_i;
    restore_job.pass       = restore_pass_i;
    restore_job.lpage      = restore_lpage_i;
    restore_job.part_first = restore_part_first_i;
    restore_job.resume     = 1'b1;
    restore_job.susp_bank  = restore_susp_bank_i;

    out_meta               = '0;
    out_meta.job           = page_job(out_page);

    out_code               = '0;
    out_code.merge_any     = merge_any_i;
  end

  ew_softmax_row u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cut_i              (cut_i),
      .cut_rise_i         (cut_rise),
      .restore_due_i      (restore_due_i),
      .restore_job_i      (restore_job),
      .restore_rowst_i    ('0),
      .restore_bank_l_i   ('0),
      .restore_bank_seen_i('0),
      .rtok_i             (rd_tok_q),
      .issue_marker_i     (issue_marker),
      .runout_i           (runout),
      .fill_go_i          (fill_go),
      .rs_claim_i         (rs_claim),
      .stage_idle_i       (st_valid_q == '0),
      .out_real_i         (out_real),
      .page_out_end_i     (page_out_end),
      .stale_out_end_i    (stale_out_end),
      .out_meta_i         (out_meta),
      .out_code_i         (out_code),
      .out_tok_i          (out_tok_q),
      .p24_i              ('0),
      .flush_pend_o       (flush_pend),
      .fill_req_o         (fill_req),
      .fill_active_o      (fill_active),
      .rs_room_o          (rs_room),
      .rowst_valid_o      (rowst_valid),
      .rowst_ready_i      (rowst_ready_i),
      .rowst_o            (rowst),
      .rowst_bank_m_o     (rowst_bank_m),
      .rowst_bank_l_o     (rowst_bank_l),
      .rowst_bank_seen_o  (rowst_bank_seen)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================

  logic fill_start;
  logic fill_drop;
  logic save_push;
  logic save_pend;
  logic record_load;

  assign fill_start  = u_dut.fill_start;
  assign fill_drop   = u_dut.fill_drop;
  assign save_push   = u_dut.save_push;
  assign save_pend   = u_dut.save_pend_q;
  assign record_load = u_dut.done_pipe_q[u_dut.DONE_STEPS-1];

  // A restore load is fed at most once, and not after its drop
  logic armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else begin
      if (restore_due_i) begin
        armed_q <= 1'b1;
      end
      if (fill_req && fill_drop) begin
        armed_q <= 1'b0;
      end
      if (fill_start) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Jobs loaded and fed, until their page ends at the sum or a cut makes
  // them stale (the reference of a_fill_once)
  logic    loaded_q;
  ew_job_t loaded_job_q;
  logic    fed_q;
  ew_job_t fed_job_q;
  logic    same_loaded;
  logic    same_fed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
      fed_q    <= 1'b0;
    end else begin
      if (page_out_end && out_page.resume) begin
        loaded_q <= 1'b0;
        fed_q    <= 1'b0;
      end
      if (cut_rise && job_stale(cut_i, loaded_job_q)) begin
        loaded_q <= 1'b0;
      end
      if (cut_rise && job_stale(cut_i, fed_job_q)) begin
        fed_q <= 1'b0;
      end
      if (restore_due_i) begin
        loaded_q <= 1'b1;
      end
      if (fill_start) begin
        fed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_due_i) begin
      loaded_job_q <= restore_job;
    end
    if (fill_start) begin
      fed_job_q <= u_dut.fill_job_q;
    end
  end

  assign same_loaded = loaded_q && (restore_job.cmd == loaded_job_q.cmd)
                       && (restore_job.pass == loaded_job_q.pass)
                       && (restore_job.lpage == loaded_job_q.lpage);
  assign same_fed = fed_q && (restore_job.cmd == fed_job_q.cmd) && (restore_job.pass == fed_job_q.pass)
                    && (restore_job.lpage == fed_job_q.lpage);

  // The watched page through the sum, the record and the cut. A page
  // enters the sum with its first summed token and ends with its last.
  logic watch_used_q;
  logic watch_dropped_q;
  logic watch_started_q;
  logic watch_ended_q;
  logic later_ended_q;
  logic sum_watch_q;
  logic done_watch_q;
  logic cut_watch_q;
  logic page_enter;
  logic cut_on_watch;
  logic later_ended;
  logic watch_drop;

  assign page_enter = out_real && (st_tok_q[STAGES-1] == '0);
  assign cut_on_watch = cut_rise && cut_watch_i;
  assign later_ended = later_ended_q || (page_out_end && !out_page.watch && watch_started_q);
  assign watch_drop = (discard && rd_page_q.watch)
                      || (advance_i && st_valid_q[STAGES-1] && !st_marker_q[STAGES-1]
                          && out_stale && out_page.watch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_used_q    <= 1'b0;
      watch_dropped_q <= 1'b0;
      watch_started_q <= 1'b0;
      watch_ended_q   <= 1'b0;
      later_ended_q   <= 1'b0;
      sum_watch_q     <= 1'b0;
      done_watch_q    <= 1'b0;
      cut_watch_q     <= 1'b0;
    end else begin
      if (!rd_full_q && page_load_i && page_new.watch) begin
        watch_used_q <= 1'b1;
      end
      if (page_enter && out_page.watch) begin
        watch_started_q <= 1'b1;
      end
      if (watch_drop) begin
        watch_dropped_q <= 1'b1;
      end
      if (page_out_end && !out_page.watch && watch_started_q) begin
        later_ended_q <= 1'b1;
      end
      if (page_out_end) begin
        sum_watch_q <= out_page.watch;
        if (out_page.watch) begin
          watch_ended_q <= 1'b1;
        end
      end
      if (record_load) begin
        done_watch_q <= sum_watch_q;
      end
      if (cut_rise) begin
        cut_watch_q <= cut_watch_i;
      end
      if (!cut_i.valid) begin
        cut_watch_q <= 1'b0;
      end
    end
  end

  // Last page of each command slot that ended at the sum
  logic [SLOTS-1:0]                 end_seen_q;
  logic [SLOTS-1:0]                 end_last_q;
  logic [SLOTS-1:0][EW_PASS_W-1:0]  end_pass_q;
  logic [SLOTS-1:0][EW_LPAGE_W-1:0] end_lpage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_seen_q <= '0;
    end else if (page_out_end && !out_page.high) begin
      end_seen_q[out_page.cmd] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_out_end && !out_page.high) begin
      end_last_q[out_page.cmd]  <= out_page.pass_last;
      end_pass_q[out_page.cmd]  <= out_page.pass;
      end_lpage_q[out_page.cmd] <= out_page.lpage;
    end
  end

  // Partition first pages at the running sum's add
  logic [4:0] first_pipe_q;
  logic       sum_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pipe_q <= '0;
    end else begin
      first_pipe_q <= {
        first_pipe_q[3:0],
        u_dut.sum_valid && !fill_active && (u_dut.sum_tok == LAST_TOK) && sum_first_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_out_end) begin
      sum_first_q <= out_page.part_first;
    end
  end

  // Cycles since the last page end at the sum, held at 15
  logic [3:0] gap_q;
  logic       ended_q;
  logic       gap_pipe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q   <= 4'd15;
      ended_q <= 1'b0;
    end else if (page_out_end) begin
      gap_q   <= 4'd1;
      ended_q <= 1'b1;
    end else if (gap_q != 4'd15) begin
      gap_q <= gap_q + 4'd1;
    end
  end

  // The page end is on its way to the record
  assign gap_pipe = (gap_q != '0) && (gap_q <= 4'd9);

  // Markers issued under the present cut, and whether one of them has left
  // the output stage
  logic [STAGES-1:0] st_cut_marker_q;
  logic              marker_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_cut_marker_q <= '0;
      marker_out_q    <= 1'b0;
    end else begin
      if (advance_i) begin
        st_cut_marker_q <= {st_cut_marker_q[STAGES-2:0], issue_marker};
      end
      if (advance_i && st_valid_q[STAGES-1] && st_marker_q[STAGES-1]
          && st_cut_marker_q[STAGES-1]) begin
        marker_out_q <= 1'b1;
      end
      if (cut_rise) begin
        st_cut_marker_q <= {{(STAGES - 1) {1'b0}}, issue_marker};
        marker_out_q    <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The output array holds the cut unchanged from susp_req to cut_clear.
  // The scheduler clears a cut only once its marker has reached the output
  // array, and a saving cut only once the suspend store reports the save,
  // which waits for the saved row state.
  ew_cut_t cut_q;
  logic    cut_legal;

  always_ff @(posedge clk_i) begin
    cut_q <= cut_i;
  end

  assign cut_legal = (!(cut_i.valid && cut_seen_q) || (cut_q == cut_i))
                     && (!save_pend || cut_i.valid)
                     && (!(cut_seen_q && !cut_i.valid) || marker_out_q);

  // The write side loads a restore at the first score of a resume job that
  // continues a partition or names a bank image, never of a stale job. It
  // loads a job once until its page is in or a cut makes it stale
  // (restored_q), and a job whose page is in comes again only after a cut
  // has made it stale or its page has ended at the sum.
  logic restore_legal;

  assign restore_legal = !restore_due_i
                         || ((!restore_part_first_i || restore_susp_bank_i)
                             && !job_stale(cut_i, restore_job) && !same_loaded && !same_fed);

  // The read side starts a page of a slot only after the pages of that slot
  // that ended before it, or after the command's last page (slot reuse)
  logic page_order_legal;

  assign page_order_legal = !(page_enter && !out_page.high && end_seen_q[out_page.cmd]
                              && !end_last_q[out_page.cmd])
                            || page_after(out_page.pass, out_page.lpage,
                                          end_pass_q[out_page.cmd], end_lpage_q[out_page.cmd]);

  logic [  EW_CMD_W-1:0] watch_cmd_q;
  logic [ EW_PASS_W-1:0] watch_pass_q;
  logic [EW_LPAGE_W-1:0] watch_lpage_q;
  logic                  watch_pass_last_q;

  always_ff @(posedge clk_i) begin
    if (!rd_full_q && page_load_i && page_new.watch) begin
      watch_cmd_q       <= page_new.cmd;
      watch_pass_q      <= page_new.pass;
      watch_lpage_q     <= page_new.lpage;
      watch_pass_last_q <= page_new.pass_last;
    end
  end

  // One page is watched. A saving cut falls on it only when it is the page
  // the output array holds or finished last, which the sum runs at most a
  // few tokens ahead of: the page has entered the sum, no token of it was
  // dropped as stale and no later page has ended there.
  logic watch_legal;

  assign watch_legal = !(page_load_i && !rd_full_q && page_watch_i && watch_used_q)
                       && (!cut_on_watch
                           || (watch_started_q && !watch_dropped_q && !watch_drop
                               && !later_ended
                               && !cut_i.none && !cut_i.kept && !cut_i.cmd_last
                               && !cut_i.pass_last && !watch_pass_last_q
                               && (cut_i.cmd == watch_cmd_q) && (cut_i.pass == watch_pass_q)
                               && (cut_i.lpage == watch_lpage_q)));

  // A merge follows only a partition's last page
  logic code_legal;

  assign code_legal = !merge_any_i || out_page.part_last;

  // After a saving cut on the watched page, no later page ends at the sum
  // until the save has left. The output array finishes the cut page and
  // then holds its inputs only until its own images have left, which the
  // suspend store takes whatever the row state does, so this rule is
  // stronger than the array gives. Only task kept relies on it.
  logic hold_legal;

`ifdef NO_HOLD
  assign hold_legal = 1'b1;
`else
  assign hold_legal = !(cut_watch_q && save_pend && page_out_end && !out_page.watch);
`endif

  // Reference state of the lead and drain rules: tokens summed after the
  // watched page's end (held at 31), row state places held by a save or by
  // a page issued before the watched page, and whether a cut has been held
  // since that page was issued
  logic [4:0] past_q;
  logic [1:0] other_q;
  logic [1:0] release_now;
  logic [1:0] other_left;
  logic       watch_issue;
  logic       watch_issued_q;
  logic       cut_since_q;

  assign release_now = 2'(u_dut.rowst_pop) + 2'(stale_out_end && !watch_started_q);
  assign watch_issue = issue && (rd_tok_q == '0) && rd_page_q.watch;
  assign other_left  = watch_issue ? u_dut.rs_count_q : other_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q         <= '0;
      other_q        <= '0;
      watch_issued_q <= 1'b0;
      cut_since_q    <= 1'b0;
    end else begin
      if (page_out_end && out_page.watch) begin
        past_q <= '0;
      end else if (out_real && watch_ended_q && (past_q != '1)) begin
        past_q <= past_q + 5'd1;
      end
      if (watch_issue) begin
        watch_issued_q <= 1'b1;
      end
      if ((watch_issue || watch_issued_q) && cut_i.valid) begin
        cut_since_q <= 1'b1;
      end
      other_q <= ((other_left > release_now) ? (other_left - release_now) : 2'd0)
                 + 2'(save_push);
    end
  end

  // At a saving cut the output array is on the cut page, or between pages
  // with the cut page the last it finished, so it has taken no token of a
  // later page. The read side sums a token as it enters its output stage
  // and holds it there, and in the three FP8 V scale stages, until the
  // array takes it, so at most four tokens past the cut page are summed.
  logic lead_legal;

  assign lead_legal = !cut_on_watch || (past_q <= 5'd4);

  // The array takes the first token of a page only after the drain of every
  // earlier pass, and merge and finalize takes a drain beat only with its
  // pass's row state, so the row states of pages before the cut page have
  // left when the cut names it. Merge and finalize passes a saved row state
  // to the suspend store, which takes it at once. Only places claimed by
  // pages issued after the cut page are then held.
  logic drain_legal;

  assign drain_legal = !cut_on_watch || (other_q == '0);

  // A task's jobs are emitted only while no cut of it is held, and a later
  // cut of the task names its last cut page with kept set until a later
  // page has finished. A saving cut on the watched page is therefore the
  // first cut held since that page was issued.
  logic first_legal;

  assign first_legal = !cut_on_watch || !cut_since_q;

`ifdef FORMAL
  always_comb begin
    m_cut_legal : assume (cut_legal);
    m_restore_legal : assume (restore_legal);
    m_page_order_legal : assume (page_order_legal);
    m_watch_legal : assume (watch_legal);
    m_code_legal : assume (code_legal);
    m_hold_legal : assume (hold_legal);
`ifdef ROOM
    m_lead_legal : assume (lead_legal);
    m_drain_legal : assume (drain_legal);
    m_first_legal : assume (first_legal);
`endif
  end
`else
  m_cut_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) cut_legal);
  m_restore_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) restore_legal);
  m_page_order_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) page_order_legal);
  m_watch_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) watch_legal);
  m_code_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) code_legal);
  m_hold_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) hold_legal);
  m_lead_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) lead_legal);
  m_drain_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) drain_legal);
  m_first_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) first_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic fill_load;
  logic fill_fresh;
  logic fill_once;
  logic save_own;
  logic save_page;
  logic save_kept;
  logic first_zero;

  assign fill_load = !fill_start || armed_q;
  assign fill_fresh = !fill_start || !job_stale(cut_i, u_dut.fill_job_q);
  assign fill_once = !(fill_start && fed_q) || (u_dut.fill_job_q.cmd != fed_job_q.cmd)
                     || (u_dut.fill_job_q.pass != fed_job_q.pass)
                     || (u_dut.fill_job_q.lpage != fed_job_q.lpage);
  assign save_own = !save_push
                    || ((u_dut.done_meta_q.job.cmd == cut_i.cmd)
                        && (u_dut.done_meta_q.job.pass == cut_i.pass)
                        && (u_dut.done_meta_q.job.lpage == cut_i.lpage)
                        && !u_dut.done_meta_q.job.high && !u_dut.done_meta_q.job.pass_last
                        && !cut_i.pass_last);
  assign save_page = !(save_push && cut_watch_q) || done_watch_q;
  assign save_kept = !(cut_watch_q && save_pend && u_dut.done_valid_q && done_watch_q
                       && record_load) || save_push;
  assign first_zero = !first_pipe_q[4] || u_dut.g_sum[0].u_sum.scaled_zero_q;

  // Invariants that make the properties inductive
  logic inv_armed;
  logic inv_fresh;
  logic inv_fed;
  logic inv_sum_watch;
  logic inv_done_watch;
  logic inv_done_other;

  assign inv_armed = (fill_req == armed_q);
  assign inv_fresh = !(fill_req && cut_i.valid && cut_seen_q && job_stale(cut_i, u_dut.fill_job_q));
  assign inv_fed = !(fill_req && fed_q && (u_dut.fill_job_q.cmd == fed_job_q.cmd)
                     && (u_dut.fill_job_q.pass == fed_job_q.pass)
                     && (u_dut.fill_job_q.lpage == fed_job_q.lpage));
  assign inv_sum_watch = !sum_watch_q
                         || ((u_dut.sum_meta_q.job.cmd == watch_cmd_q)
                             && (u_dut.sum_meta_q.job.pass == watch_pass_q)
                             && (u_dut.sum_meta_q.job.lpage == watch_lpage_q)
                             && !u_dut.sum_meta_q.job.high);
  assign inv_done_watch = !done_watch_q
                          || ((u_dut.done_meta_q.job.cmd == watch_cmd_q)
                              && (u_dut.done_meta_q.job.pass == watch_pass_q)
                              && (u_dut.done_meta_q.job.lpage == watch_lpage_q)
                              && !u_dut.done_meta_q.job.high);
  // A record of another page with the watched page's slot, pass and page
  // can be held only while a page end of that slot is on its way to the
  // record, or after a later page has ended
  assign inv_done_other = !(u_dut.done_valid_q && !done_watch_q && watch_started_q
                            && !watch_dropped_q && !later_ended_q && !u_dut.done_meta_q.job.high
                            && !u_dut.done_meta_q.job.pass_last
                            && (u_dut.done_meta_q.job.cmd == watch_cmd_q)
                            && (u_dut.done_meta_q.job.pass == watch_pass_q)
                            && (u_dut.done_meta_q.job.lpage == watch_lpage_q))
                          || (gap_pipe && !sum_watch_q && (u_dut.sum_meta_q.job.cmd == watch_cmd_q));

  // Stage tokens follow the read position in issue order, and after a page
  // end the next one is at least 16 tokens away
  logic [STAGES-1:0] st_real;
  logic [STAGES-1:0] st_cut_mark;
  logic [STAGES-1:0] st_watch;
  logic [STAGES-1:0] st_watch_last;
  logic              inv_read_seq;
  logic              inv_read_gap;
  logic              inv_read_page;

  assign st_real       = st_valid_q & ~st_marker_q;
  assign st_cut_mark   = st_valid_q & st_marker_q & st_cut_marker_q;
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    assign st_watch[s]      = st_real[s] && st_page_q[s].watch;
    assign st_watch_last[s] = st_watch[s] && (st_tok_q[s] == LAST_TOK);
  end

  assign inv_read_seq = (rd_full_q || (rd_tok_q == '0))
                        && (!st_real[0] || (TOK_W'(st_tok_q[0] + 1'b1) == rd_tok_q))
                        && (!st_real[1]
                            || (TOK_W'(st_tok_q[1] + 1'b1 + TOK_W'(st_real[0])) == rd_tok_q))
                        && (!st_real[2]
                            || (TOK_W'(st_tok_q[2] + 1'b1 + TOK_W'(st_real[0]) + TOK_W'(st_real[1]))
                                == rd_tok_q));

  // Tokens below the read position are of the page held there, and a token
  // above an older one is of the same page
  assign inv_read_page = (!(st_real[0] && (st_tok_q[0] < rd_tok_q)) || (st_page_q[0] == rd_page_q))
                         && (!(st_real[1] && (st_tok_q[1] < rd_tok_q)) || (st_page_q[1] == rd_page_q))
                         && (!(st_real[2] && (st_tok_q[2] < rd_tok_q)) || (st_page_q[2] == rd_page_q))
                         && (!(st_real[0] && st_real[1] && (st_tok_q[0] > st_tok_q[1]))
                             || (st_page_q[0] == st_page_q[1]))
                         && (!(st_real[1] && st_real[2] && (st_tok_q[1] > st_tok_q[2]))
                             || (st_page_q[1] == st_page_q[2]))
                         && (!(st_real[0] && st_real[2] && (st_tok_q[0] > st_tok_q[2]))
                             || (st_page_q[0] == st_page_q[2]));

  assign inv_read_gap = (gap_q > 4'd12)
                        || (({1'b0, rd_tok_q} <= ({1'b0, gap_q} + 5'd2))
                            && (!st_real[0] || (st_tok_q[0] < rd_tok_q))
                            && (!st_real[1] || (st_tok_q[1] < rd_tok_q))
                            && (!st_real[2] || (st_tok_q[2] < rd_tok_q)));

  // No token reaches the sum during a fill. The tokens in flight then belong
  // to a page that ran out, stale under a cut that stays until a marker
  // issued after them has left.
  function automatic logic cut_stale(input page_t page);
    return cut_seen_q && job_stale(cut_q, page_job(page));
  endfunction

  function automatic logic cut_holds(input page_t page);
    return cut_stale(page) && !marker_out_q;
  endfunction

  logic inv_fill_stale;
  logic inv_runout;
  logic inv_stale_flight;

  // A token stale under the present cut is ahead of every marker of it
  assign inv_stale_flight = (!(st_real[0] && cut_stale(st_page_q[0]))
                             || (!marker_out_q && !st_cut_mark[1] && !st_cut_mark[2]))
                            && (!(st_real[1] && cut_stale(st_page_q[1]))
                                || (!marker_out_q && !st_cut_mark[2]))
                            && (!(st_real[2] && cut_stale(st_page_q[2])) || !marker_out_q)
                            && (!((rd_tok_q != '0) && cut_stale(rd_page_q))
                                || (!marker_out_q && (st_cut_mark == '0)));

  assign inv_fill_stale = !fill_active
                          || ((!st_real[0] || (cut_holds(st_page_q[0]) && !st_cut_mark[1]
                                               && !st_cut_mark[2]))
                              && (!st_real[1] || (cut_holds(st_page_q[1]) && !st_cut_mark[2]))
                              && (!st_real[2] || cut_holds(st_page_q[2])));
  assign inv_runout = !((fill_active || flush_pend) && (rd_tok_q != '0))
                      || (cut_holds(rd_page_q) && (st_cut_mark == '0));

  // Each page end reaches the record nine cycles later, and the last page
  // end of each slot is held in the end table
  logic inv_sum_pipe;
  logic inv_sum_table;
  logic inv_done_fresh;
  logic inv_done_table;

  assign inv_sum_pipe = ((u_dut.sum_event_q && (out_tok_q == LAST_TOK)) == (gap_q == 4'd1))
                        && !((gap_q == 4'd1) && fill_active)
                        && (u_dut.done_pipe_q == ((gap_pipe && (gap_q != 4'd1))
                                                  ? (8'd1 << (gap_q - 4'd2)) : 8'd0))
                        && (!(gap_pipe && (gap_q != 4'd1))
                            || (u_dut.done_pipe_cmd_q == u_dut.sum_meta_q.job.cmd))
                        && (!u_dut.done_valid_q || ended_q) && (ended_q || (gap_q == 4'd15))
                        && (!(ended_q && !gap_pipe) || u_dut.done_valid_q);
  assign inv_sum_table = !(ended_q && !u_dut.sum_meta_q.job.high)
                         || (end_seen_q[u_dut.sum_meta_q.job.cmd]
                             && (end_pass_q[u_dut.sum_meta_q.job.cmd] == u_dut.sum_meta_q.job.pass)
                             && (end_lpage_q[u_dut.sum_meta_q.job.cmd] == u_dut.sum_meta_q.job.lpage)
                             && (end_last_q[u_dut.sum_meta_q.job.cmd]
                                 == u_dut.sum_meta_q.job.pass_last));
  assign inv_done_fresh = !(u_dut.done_valid_q && !gap_pipe)
                          || ((u_dut.done_meta_q.job.cmd == u_dut.sum_meta_q.job.cmd)
                              && (u_dut.done_meta_q.job.pass == u_dut.sum_meta_q.job.pass)
                              && (u_dut.done_meta_q.job.lpage == u_dut.sum_meta_q.job.lpage)
                              && (u_dut.done_meta_q.job.high == u_dut.sum_meta_q.job.high)
                              && (u_dut.done_meta_q.job.pass_last == u_dut.sum_meta_q.job.pass_last)
                              && (done_watch_q == sum_watch_q));
  assign inv_done_table = !(u_dut.done_valid_q && !u_dut.done_meta_q.job.high)
                          || (gap_pipe && (u_dut.sum_meta_q.job.cmd == u_dut.done_meta_q.job.cmd))
                          || (end_seen_q[u_dut.done_meta_q.job.cmd]
                              && (end_pass_q[u_dut.done_meta_q.job.cmd] == u_dut.done_meta_q.job.pass)
                              && (end_lpage_q[u_dut.done_meta_q.job.cmd] == u_dut.done_meta_q.job.lpage)
                              && (end_last_q[u_dut.done_meta_q.job.cmd]
                                  == u_dut.done_meta_q.job.pass_last));

  // Watched page flags, tokens and cut
  logic watch_flight;
  logic inv_watch_flags;
  logic inv_watch_pages;
  logic inv_watch_flight;
  logic inv_watch_after;
  logic inv_watch_cut;
  logic inv_watch_later;

  assign watch_flight = watch_started_q && !watch_ended_q && !watch_dropped_q;

  assign inv_watch_flags = (!watch_started_q || watch_used_q) && (!watch_ended_q || watch_used_q)
                           && (!sum_watch_q || watch_ended_q) && (!done_watch_q || watch_ended_q)
                           && (!cut_watch_q || watch_started_q) && (!later_ended_q || watch_started_q);

  function automatic logic watch_page(input page_t page);
    return watch_used_q && (page.cmd == watch_cmd_q) && (page.pass == watch_pass_q)
           && (page.lpage == watch_lpage_q) && (page.pass_last == watch_pass_last_q) && !page.high;
  endfunction

  assign inv_watch_pages = (!st_watch[0] || watch_page(st_page_q[0]))
                           && (!st_watch[1] || watch_page(st_page_q[1]))
                           && (!st_watch[2] || watch_page(st_page_q[2]))
                           && (!(rd_full_q && rd_page_q.watch) || watch_page(rd_page_q));

  // While the watched page is in flight every token ahead of its last one
  // is its own, so no other page ends, and it entered after the last page
  // of its slot
  assign inv_watch_flight = !watch_flight
                            || ((!end_seen_q[watch_cmd_q] || end_last_q[watch_cmd_q]
                                 || page_after(watch_pass_q, watch_lpage_q,
                                               end_pass_q[watch_cmd_q], end_lpage_q[watch_cmd_q]))
                                && (!st_real[0] || st_watch[0] || st_watch_last[1]
                                    || st_watch_last[2])
                                && (!st_real[1] || st_watch[1] || st_watch_last[2])
                                && (!st_real[2] || st_watch[2])
                                && (((rd_tok_q != '0) && rd_page_q.watch)
                                    || (st_watch_last != '0)));
  assign inv_watch_after = (!watch_ended_q || ((st_watch == '0) && !(rd_full_q && rd_page_q.watch)))
                           && (!st_watch_last[2] || ((st_watch[1:0] == '0)
                                                    && !(rd_full_q && rd_page_q.watch)))
                           && (!st_watch_last[1] || (!st_watch[0]
                                                    && !(rd_full_q && rd_page_q.watch)))
                           && (!st_watch_last[0] || !(rd_full_q && rd_page_q.watch));

  assign inv_watch_cut = (!cut_watch_q
                          || (cut_seen_q && !watch_dropped_q && !watch_pass_last_q
                              && (cut_q.cmd == watch_cmd_q) && (cut_q.pass == watch_pass_q)
                              && (cut_q.lpage == watch_lpage_q) && !cut_q.none && !cut_q.kept
                              && !cut_q.cmd_last && !cut_q.pass_last))
                         && (!save_pend || (cut_seen_q && !cut_q.none && !cut_q.kept
                                            && !cut_q.cmd_last && !cut_q.pass_last));

  // A page end after the watched page has started and is not its own is a
  // later one
  assign inv_watch_later = (!(((gap_q == 4'd1) || watch_ended_q) && watch_started_q && !sum_watch_q)
                            || later_ended_q)
                           && (!(done_watch_q && watch_started_q && gap_pipe) || later_ended_q)
                           && (!(watch_started_q && !watch_dropped_q && later_ended_q)
                               || watch_ended_q);

  // The hold before the save, as the environment rule gives it
  logic inv_watch_hold;

  assign inv_watch_hold = !(cut_watch_q && save_pend) || !later_ended_q;

  // Under a cut on the watched page no later page of its slot ends. A page
  // of the slot whose first token has left since is after the watched page,
  // so stale under the cut, or was stale at that token and stays so. The
  // slot's end table entry and every record of the slot then stay the
  // watched page's.
  logic [STAGES-1:0] st_entered;
  logic              rd_entered;
  logic              inv_cut_stale;
  logic              inv_cut_table;

  assign st_entered[2] = st_tok_q[2] != '0;
  assign st_entered[1] = st_tok_q[1] > TOK_W'(st_real[2]);
  assign st_entered[0] = st_tok_q[0] > (TOK_W'(st_real[2]) + TOK_W'(st_real[1]));
  assign rd_entered    = rd_tok_q > (TOK_W'(st_real[2]) + TOK_W'(st_real[1]) + TOK_W'(st_real[0]));

  function automatic logic slot_after(input page_t page);
    return (page.cmd != watch_cmd_q) || page.high
           || page_after(page.pass, page.lpage, watch_pass_q, watch_lpage_q);
  endfunction

  assign inv_cut_stale = !((cut_watch_q || (watch_started_q && !later_ended_q && !watch_pass_last_q))
                           && watch_ended_q)
                         || ((!(st_real[0] && st_entered[0]) || slot_after(st_page_q[0])
                              || (cut_holds(st_page_q[0]) && !st_cut_mark[1] && !st_cut_mark[2]))
                             && (!(st_real[1] && st_entered[1]) || slot_after(st_page_q[1])
                                 || (cut_holds(st_page_q[1]) && !st_cut_mark[2]))
                             && (!(st_real[2] && st_entered[2]) || slot_after(st_page_q[2])
                                 || cut_holds(st_page_q[2]))
                             && (!(rd_full_q && (rd_tok_q != '0) && rd_entered)
                                 || slot_after(rd_page_q)
                                 || (cut_holds(rd_page_q) && (st_cut_mark == '0))));
  assign inv_cut_table = !((cut_watch_q || (watch_started_q && !later_ended_q)) && watch_ended_q)
                         || (end_seen_q[watch_cmd_q] && (end_last_q[watch_cmd_q] == watch_pass_last_q)
                             && (end_pass_q[watch_cmd_q] == watch_pass_q)
                             && (end_lpage_q[watch_cmd_q] == watch_lpage_q)
                             && (!(!u_dut.sum_meta_q.job.high
                                   && (u_dut.sum_meta_q.job.cmd == watch_cmd_q))
                                 || sum_watch_q)
                             && (!(u_dut.done_valid_q && !u_dut.done_meta_q.job.high
                                   && (u_dut.done_meta_q.job.cmd == watch_cmd_q))
                                 || done_watch_q || (gap_pipe && sum_watch_q)));

  logic pend;

  assign pend = cut_watch_q && save_pend;

  // The save never waits for room once the cut page's record is in
  logic room_free;

  assign room_free = !(pend && done_watch_q && !rs_room);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifndef FIRST
`ifndef SAVE
      f_fill_load : assert (fill_load);
      f_fill_fresh : assert (fill_fresh);
      f_fill_once : assert (fill_once);
      f_inv_armed : assert (inv_armed);
      f_inv_fresh : assert (inv_fresh);
      f_inv_fed : assert (inv_fed);
`endif
`endif
`ifndef FILL
`ifndef SAVE
      f_first_zero : assert (first_zero);
`endif
`endif
`ifndef FIRST
`ifndef FILL
`ifdef KEPT
      f_save_kept : assert (save_kept);
`else
      f_save_own : assert (save_own);
      f_save_page : assert (save_page);
`endif
`ifdef ROOM
      f_room_free : assert (room_free);
`else
      f_inv_sum_watch : assert (inv_sum_watch);
      f_inv_done_watch : assert (inv_done_watch);
      f_inv_done_other : assert (inv_done_other);
      f_inv_read_seq : assert (inv_read_seq);
      f_inv_read_gap : assert (inv_read_gap);
      f_inv_read_page : assert (inv_read_page);
      f_inv_fill_stale : assert (inv_fill_stale);
      f_inv_runout : assert (inv_runout);
      f_inv_stale_flight : assert (inv_stale_flight);
      f_inv_sum_pipe : assert (inv_sum_pipe);
      f_inv_sum_table : assert (inv_sum_table);
      f_inv_done_fresh : assert (inv_done_fresh);
      f_inv_done_table : assert (inv_done_table);
      f_inv_watch_flags : assert (inv_watch_flags);
      f_inv_watch_pages : assert (inv_watch_pages);
      f_inv_watch_flight : assert (inv_watch_flight);
      f_inv_watch_after : assert (inv_watch_after);
      f_inv_watch_cut : assert (inv_watch_cut);
      f_inv_watch_later : assert (inv_watch_later);
      f_inv_cut_stale : assert (inv_cut_stale);
      f_inv_cut_table : assert (inv_cut_table);
`ifndef NO_HOLD
      f_inv_watch_hold : assert (inv_watch_hold);
`endif
`endif
`endif
`endif
    end
  end
`else
  a_fill_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_load);
  a_fill_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_fresh);
  a_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_once);
  a_save_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_own);
  a_save_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_page);
  a_save_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_kept);
  a_first_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_zero);
  a_inv_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_armed);
  a_inv_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_fresh);
  a_inv_fed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_fed);
  a_inv_sum_watch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_sum_watch);
  a_inv_done_watch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_done_watch);
  a_inv_done_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_done_other);
  a_inv_read_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_read_seq);
  a_inv_read_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_read_gap);
  a_inv_read_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_read_page);
  a_inv_fill_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_fill_stale);
  a_inv_runout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_runout);
  a_inv_stale_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_stale_flight);
  a_inv_sum_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_sum_pipe);
  a_inv_sum_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_sum_table);
  a_inv_done_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_done_fresh);
  a_inv_done_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_done_table);
  a_inv_watch_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch_flags);
  a_inv_watch_pages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch_pages);
  a_inv_watch_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch_flight);
  a_inv_watch_after :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch_after);
  a_inv_watch_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch_cut);
  a_inv_watch_later :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch_later);
  a_inv_watch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watch_hold);
  a_inv_cut_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_cut_stale);
  a_inv_cut_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_cut_table);
  a_room_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_free);
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic cover_save;
  logic cover_full;
  logic cover_first;

  assign cover_save  = save_push && cut_watch_q;
  assign cover_full  = cut_watch_q && save_pend && done_watch_q && !rs_room;
  assign cover_first = first_pipe_q[4];

  // Cases of the save under the lead and drain rules: the cut comes with
  // tokens past the cut page in the sum, the save waits with a later page
  // in the sum and with a place claimed by it, and a pass's last page waits
  // for room while the saving cut is held
  logic cover_lead;
  logic cover_wait;
  logic cover_claim;
  logic cover_room;

  assign cover_lead  = cut_on_watch && (past_q != '0);
  assign cover_wait  = cut_watch_q && save_pend && (past_q != '0);
  assign cover_claim = cut_watch_q && save_pend && (u_dut.rs_count_q != '0);
  assign cover_room  = cut_watch_q && rd_full_q && (rd_tok_q == '0) && rd_page_q.pass_last
                       && !rs_room && issue_go_i && advance_i && !hold && !rd_stale;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_save : cover (cover_save);
`ifndef ROOM
      c_full : cover (cover_full);
`endif
      c_fill : cover (fill_start);
      c_first : cover (cover_first);
`ifdef ROOM
      c_lead : cover (cover_lead);
      c_wait : cover (cover_wait);
      c_claim : cover (cover_claim);
      c_room : cover (cover_room);
`endif
    end
  end
`else
  c_save :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_save);
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_full);
  c_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_start);
  c_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_first);
  c_lead :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_lead);
  c_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_wait);
  c_claim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_claim);
  c_room :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_room);
`endif

endmodule
