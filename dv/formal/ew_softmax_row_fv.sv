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

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The output array holds the cut unchanged from susp_req to cut_clear.
  // The scheduler clears a saving cut only once the suspend store reports
  // the save, which waits for the saved row state.
  ew_cut_t cut_q;
  logic    cut_legal;

  always_ff @(posedge clk_i) begin
    cut_q <= cut_i;
  end

  assign cut_legal = (!(cut_i.valid && cut_seen_q) || (cut_q == cut_i))
                     && (!save_pend || cut_i.valid);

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
  // until the save has left. The output array finishes the cut page, then
  // holds its inputs until its save is taken, which merge and finalize
  // takes with the row state, and the skid between the units holds fewer
  // than 16 tokens. Task room drops this rule.
  logic hold_legal;

`ifdef ROOM
  assign hold_legal = 1'b1;
`else
  assign hold_legal = !(cut_watch_q && save_pend && page_out_end && !out_page.watch);
`endif

`ifdef FORMAL
  always_comb begin
    m_cut_legal : assume (cut_legal);
    m_restore_legal : assume (restore_legal);
    m_page_order_legal : assume (page_order_legal);
    m_watch_legal : assume (watch_legal);
    m_code_legal : assume (code_legal);
    m_hold_legal : assume (hold_legal);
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
  assign inv_done_other = !(u_dut.done_valid_q && !done_watch_q && watch_started_q
                            && !watch_dropped_q && !u_dut.done_meta_q.job.high
                            && !u_dut.done_meta_q.job.pass_last
                            && (u_dut.done_meta_q.job.cmd == watch_cmd_q)
                            && (u_dut.done_meta_q.job.pass == watch_pass_q)
                            && (u_dut.done_meta_q.job.lpage == watch_lpage_q));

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
      f_save_own : assert (save_own);
      f_save_page : assert (save_page);
      f_save_kept : assert (save_kept);
      f_inv_sum_watch : assert (inv_sum_watch);
      f_inv_done_watch : assert (inv_done_watch);
      f_inv_done_other : assert (inv_done_other);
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

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_save : cover (cover_save);
      c_full : cover (cover_full);
      c_fill : cover (fill_start);
      c_first : cover (cover_first);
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
`endif

endmodule
