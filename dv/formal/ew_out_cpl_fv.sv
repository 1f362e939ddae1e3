// =============================================================================
// ew_out_cpl_fv.sv
// Formal wrapper for pass and command ends through finalize
// =============================================================================

module ew_out_cpl_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    // Choices of the abstract scheduler
    input logic       start_i,
    input logic       start_slot_i,
    input logic       start_high_i,
    input logic [1:0] start_dcode_i,
    input logic [3:0] start_rows_i,
    input logic       push_i,
    input logic       part_last_i,
    input logic       pass_last_i,
    input logic       cmd_last_i,
    input logic       sparse_i,
    input logic       val_err_i,
    input logic       prob_err_i,
    input logic       susp_i,
    input logic       clear_i,
    input logic       resume_i,

    // Choices of the streams, the suspend store and the write path
    input logic val_valid_i,
    input logic prob_valid_i,
    input logic rowst_valid_i,
    input logic rowst_err_i,
    input logic susp_ready_i,
    input logic susp_rowst_ready_i,
    input logic restore_req_ready_i,
    input logic restore_valid_i,
    input logic restore_last_i,
    input logic restore_bank_i,
    input logic wr_ready_i,

    // Slot of a new pass or save when finalize is proved alone
    input logic fin_slot_i
);

  localparam int JQ_DEPTH = 2;
  localparam int JQ_CNT_W = $clog2(JQ_DEPTH + 1);
  localparam int RQ_DEPTH = 4;
  localparam int EQ_DEPTH = 4;
  localparam logic [3:0] LAST_TOK = 4'(EW_TOKENS - 1);

  // Bound from a pass end to its last record at the write path, with every
  // ready of the neighbours held off for at most STALL cycles at a time
`ifdef OUT_CPL_BOUND
  localparam int STALL = 1;
  localparam int BOUND = 220;
  localparam int DRAIN_BOUND = 68;
`endif

  // ===========================================================================
  // Abstract page jobs
  // ===========================================================================

  // A page job of one of the two slots of the small build, with its stream
  // choices. A sparse page carries tokens 0 and 15 only.
  typedef struct packed {
    logic       cmd;
    logic       high;
    logic       pass;
    logic [1:0] lpage;
    logic       part_first;
    logic       part_last;
    logic       pass_last;
    logic       cmd_last;
    logic       resume;
    logic       susp;
    logic       susp_bank;
    logic       val_err;
    logic       prob_err;
    logic       sparse;
  } item_t;

  function automatic ew_job_t job_of(input item_t item, input logic [1:0] dcode,
                                     input logic [3:0] rows, input logic prob_side);
    ew_job_t job;
    job            = '0;
    job.cmd        = EW_CMD_W'(item.cmd);
    job.pass       = EW_PASS_W'(item.pass);
    job.lpage      = EW_LPAGE_W'(item.lpage);
    job.part_first = item.part_first;
    job.part_last  = item.part_last;
    job.pass_last  = item.pass_last;
    job.cmd_last   = item.cmd_last;
    job.high       = item.high;
    job.dcode      = item.susp ? 2'd0 : dcode;
    job.rows       = rows;
    job.susp       = item.susp;
    job.resume     = item.resume;
    job.susp_bank  = item.susp_bank;
    job.err        = (prob_side ? item.prob_err : item.val_err) ? EW_ST_PAGEFAULT : EW_ST_OK;
    return job;
  endfunction

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic                                   prob_valid;
  logic                                   prob_ready;
  ew_prob_t                               prob;
  logic                                   val_valid;
  logic                                   val_ready;
  ew_vchunk_t                             val;
  logic                                   drain_valid;
  logic                                   drain_ready;
  ew_drain_t                              drain;
  logic                                   restore_req_valid;
  logic                                   restore_req_ready;
  ew_job_t                                restore_req;
  logic                                   restore_valid;
  logic                                   restore_ready;
  logic                                   restore_bank;
  ew_status_e                             restore_err;
  logic                                   susp_req;
  logic                                   cut_clear;
  ew_cut_t                                cut;
  logic                                   marker_done;
  logic                                   marker_fail;
  logic                                   page_done;
  ew_job_t                                page_done_job;
  logic                                   rowst_valid;
  logic                                   rowst_ready;
  ew_rowstate_t                           rowst;
  logic                                   wr_valid;
  ew_wr_req_t                             wr;
  logic                                   susp_valid;
  ew_drain_t                              susp;
  logic                                   susp_rowst_valid;
  ew_rowstate_t                           susp_rowst;
  logic         [EW_ROWS-1:0][EW_M_W-1:0] susp_bank_m;
  logic         [EW_ROWS-1:0][      31:0] susp_bank_l;
  logic         [EW_ROWS-1:0]             susp_bank_seen;
  logic                                   susp_cmd_bit;

`ifndef OUT_CPL_FIN
  ew_out_array #(
      .CFG(CFG)
  ) u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .prob_valid_i       (prob_valid),
      .prob_ready_o       (prob_ready),
      .prob_i             (prob),
      .part_seen_i        ('0),
      .bank_seen_i        ('0),
      .bank_shift_i       ('0),
      .part_shift_i       ('0),
      .val_valid_i        (val_valid),
      .val_ready_o        (val_ready),
      .val_i              (val),
      .drain_valid_o      (drain_valid),
      .drain_ready_i      (drain_ready),
      .drain_o            (drain),
      .restore_req_valid_o(restore_req_valid),
      .restore_req_ready_i(restore_req_ready),
      .restore_req_o      (restore_req),
      .restore_valid_i    (restore_valid),
      .restore_ready_o    (restore_ready),
      .restore_bank_i     (restore_bank),
      .restore_last_i     (restore_last_i),
      .restore_row_i      ('0),
      .restore_acc_i      ('0),
      .restore_data_i     ('0),
      .restore_err_i      (restore_err),
      .restore_detail_i   ('0),
      .susp_req_i         (susp_req),
      .susp_cmd_i         (EW_CMD_W'(susp_cmd_bit)),
      .cut_clear_i        (cut_clear),
      .cut_o              (cut),
      .marker_done_o      (marker_done),
      .marker_fail_o      (marker_fail),
      .page_done_o        (page_done),
      .page_done_job_o    (page_done_job)
  );
`else
  // Finalize alone, fed by the drain generator below in place of the array
  assign prob_ready        = 1'b0;
  assign val_ready         = 1'b0;
  assign restore_req_valid = 1'b0;
  assign restore_req       = '0;
  assign restore_ready     = 1'b0;
  assign cut               = '0;
  assign marker_done       = 1'b0;
  assign marker_fail       = 1'b0;
  assign page_done         = 1'b0;
  assign page_done_job     = '0;
`endif

`ifndef OUT_CPL_ARRAY
  ew_merge_fin #(
      .CFG(CFG)
  ) u_fin (
      .cut_i             (cut),
`include "ew_merge_fin_ports.svh"
  );
`else
  // The output array alone, its drain taken by free readies
  assign drain_ready      = rst_ni && (drain.job.susp ? susp_ready_i : wr_ready_i);
  assign susp_valid       = drain_valid && drain.job.susp;
  assign susp             = drain;
  assign rowst_ready      = 1'b0;
  assign wr_valid         = 1'b0;
  assign wr               = '0;
  assign susp_rowst_valid = 1'b0;
  assign susp_rowst       = '0;
  assign susp_bank_m      = '0;
  assign susp_bank_l      = '0;
  assign susp_bank_seen   = '0;
`endif

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Abstract scheduler state
  // ===========================================================================

  typedef enum logic [1:0] {
    PH_RUN,
    PH_MARK,
    PH_SUSP,
    PH_OFF
  } phase_e;

  logic    [1:0]      live_q;
  logic    [1:0]      hi_q;
  logic    [1:0][1:0] dcode_q;
  logic    [1:0][3:0] rows_q;
  logic    [1:0]      started_q;
  logic    [1:0]      pass_q;
  logic    [1:0][1:0] lpage_q;
  logic    [1:0]      part_end_q;
  logic    [1:0]      pass_end_q;
  logic    [1:0]      pushed_q;
  logic    [1:0]      resume_q;
  logic    [1:0]      bank_img_q;
  logic    [1:0]      acc_img_q;
  logic    [1:0]      saved_err_q;
  logic               task_valid_q;
  logic               task_q;
  logic               high_valid_q;
  logic               high_q;
  phase_e             phase_q;
  ew_cut_t            cut_rec_q;
  logic               marker_seen_q;
  logic               save_need_q;
  logic               save_seen_q;
  logic               rq_has_susp;

  // ===========================================================================
  // Cut tracking
  // ===========================================================================

  ew_cut_t            cut_prev_q;
  logic               cut_rise;
  logic               cut_fall;
  logic               cut_save;

  assign cut_rise = cut.valid && !cut_prev_q.valid;
  assign cut_fall = !cut.valid && cut_prev_q.valid;
  assign cut_save = !(cut.none || cut.kept || cut.pass_last || cut.cmd_last);

  // ===========================================================================
  // Page job queue and the two streams
  // ===========================================================================

  item_t [JQ_DEPTH-1:0] jq_q;
  logic  [JQ_CNT_W-1:0] jq_count_q;
  logic  [JQ_CNT_W-1:0] val_ptr_q;
  logic  [         3:0] val_tok_q;
  logic  [         1:0] val_chunk_q;
  logic  [JQ_CNT_W-1:0] prob_ptr_q;
  logic  [         3:0] prob_tok_q;
  item_t                val_item;
  item_t                prob_item;
  logic                 val_avail;
  logic                 prob_avail;
  logic  [         3:0] val_tok;
  logic  [         3:0] prob_tok;
  logic                 val_tok_end;
  logic                 val_fire;
  logic                 prob_fire;
  logic                 val_take;
  logic                 prob_take;
  logic                 page_end;
  logic                 item_err;

  assign val_item    = jq_q[val_ptr_q[JQ_CNT_W-2:0]];
  assign prob_item   = jq_q[prob_ptr_q[JQ_CNT_W-2:0]];
  assign val_avail   = val_ptr_q < jq_count_q;
  assign prob_avail  = prob_ptr_q < jq_count_q;
  assign val_tok     = val_item.susp ? LAST_TOK : val_tok_q;
  assign prob_tok    = prob_item.susp ? LAST_TOK : prob_tok_q;
  assign val_tok_end = (3'(val_chunk_q) == chunks_of(val.job.dcode) - 3'd1);

  // Stream words carry their job and position, and no data
  always_comb begin
    val         = '0;
    val.job     = job_of(val_item, dcode_q[val_item.cmd], rows_q[val_item.cmd], 1'b0);
    val.tok     = val_tok;
    val.chunk   = val_chunk_q;
    val.tok_end = val_tok_end;
    val.nodata  = val_item.susp;

    prob        = '0;
    prob.job    = job_of(prob_item, dcode_q[prob_item.cmd], rows_q[prob_item.cmd], 1'b1);
    prob.tok    = prob_tok;
  end

  assign val_valid  = val_avail && val_valid_i;
  assign prob_valid = prob_avail && prob_valid_i;
  assign val_take   = val_valid && val_ready;
  assign prob_take  = prob_valid && prob_ready;

  // A word taken and not stale under the present cut was used, not dropped
  assign val_fire   = val_take && !job_stale(cut, val.job);
  assign prob_fire  = prob_take && !job_stale(cut, prob.job);
  assign page_end   = val_fire && val_tok_end && (val_tok == LAST_TOK);
  assign item_err   = val_item.val_err || prob_item.prob_err;

  // ===========================================================================
  // Abstract scheduler
  // ===========================================================================

  logic        jq_has         [2];
  logic        start_ok;
  logic        marker_ok;
  logic        high_ok;
  logic        norm_ok;
  logic        push;
  logic        push_slot;
  item_t       push_item;
  logic        next_first;
  logic        next_pass;
  logic  [1:0] next_lpage;
  logic        next_cmd_last;
  logic        next_pass_last;
  logic        resume_go;
  logic        susp_save_fire;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      jq_has[s] = 1'b0;
      for (int e = 0; e < JQ_DEPTH; e++) begin
        if ((JQ_CNT_W'(e) < jq_count_q) && (jq_q[e].cmd == 1'(s))) begin
          jq_has[s] = 1'b1;
        end
      end
    end
  end

  // A slot is taken again once its command end has reached the write path
`ifdef OUT_CPL_FIN
  logic fin_has[2];

  assign start_ok = rst_ni && start_i && !live_q[start_slot_i] && !fin_has[start_slot_i]
                    && (start_rows_i != 4'd0) && (start_rows_i <= 4'd8) && (start_dcode_i != 2'd3);
`else
  assign start_ok = rst_ni && start_i && !live_q[start_slot_i] && !jq_has[start_slot_i]
                    && !(cut.valid && (cut.cmd == EW_CMD_W'(start_slot_i)))
                    && (start_high_i ? !high_valid_q : (!task_valid_q && (phase_q == PH_RUN)))
                    && (start_rows_i != 4'd0) && (start_rows_i <= 4'd8)
                    && (start_dcode_i != 2'd3);
`endif

  // The marker follows the suspend request, and high pages wait for it
  assign marker_ok = phase_q == PH_MARK;
  assign high_ok = high_valid_q && !pushed_q[high_q]
                   && (!task_valid_q || pushed_q[task_q] || (phase_q == PH_SUSP)
                       || (phase_q == PH_OFF));
  // A high command runs to its last page before the normal task's next page
  assign norm_ok = task_valid_q && !pushed_q[task_q] && (phase_q == PH_RUN)
                   && !(high_valid_q && !pushed_q[high_q]);
`ifdef OUT_CPL_FIN
  assign push = 1'b0;
`else
  assign push = rst_ni && push_i && (jq_count_q < JQ_CNT_W'(JQ_DEPTH)) && (marker_ok || high_ok || norm_ok);
`endif
  assign push_slot = marker_ok ? task_q : (high_ok ? high_q : task_q);

  // Next page of the slot, from its last page, within two passes of four pages
  always_comb begin
    next_first     = !started_q[push_slot];
    next_pass      = next_first ? 1'b0 : (pass_q[push_slot] | pass_end_q[push_slot]);
    next_lpage     = (next_first || pass_end_q[push_slot]) ? 2'd0 : lpage_q[push_slot] + 2'd1;
    next_cmd_last  = cmd_last_i || (next_pass && (pass_last_i || (next_lpage == 2'd3)));
    next_pass_last = pass_last_i || (next_lpage == 2'd3) || next_cmd_last;

    push_item      = '0;
    if (marker_ok) begin
      push_item.cmd = task_q;
      push_item.susp = 1'b1;
      push_item.sparse = 1'b1;
    end else begin
      push_item.cmd        = push_slot;
      push_item.high       = hi_q[push_slot];
      push_item.pass       = next_pass;
      push_item.lpage      = next_lpage;
      push_item.part_first = next_first || pass_end_q[push_slot] || part_end_q[push_slot];
      push_item.part_last  = part_last_i || next_pass_last;
      push_item.pass_last  = next_pass_last;
      push_item.cmd_last   = next_cmd_last;
      push_item.resume     = resume_q[push_slot];
      push_item.susp_bank  = resume_q[push_slot] && bank_img_q[push_slot];
      push_item.val_err    = val_err_i;
      push_item.prob_err   = prob_err_i;
      push_item.sparse     = sparse_i;
    end
  end

  // The scheduler suspends its running normal task while no cut is held, and
  // clears the cut once the marker has passed and the save has gone out
`ifdef OUT_CPL_FIN
  assign susp_req = 1'b0;
`else
  assign susp_req = rst_ni && susp_i && task_valid_q && (phase_q == PH_RUN) && !cut.valid;
`endif
  assign susp_cmd_bit = task_q;
  assign cut_clear = rst_ni && clear_i && cut.valid && cut_prev_q.valid && marker_seen_q
                     && (!save_need_q || (save_seen_q && !rq_has_susp));
  assign resume_go = rst_ni && resume_i && (phase_q == PH_OFF) && !cut.valid;
  assign susp_save_fire = susp_valid && susp_ready_i;

  // Stream positions step by chunk and token, and a job leaves the queue once
  // both streams have passed it
  logic [JQ_CNT_W-1:0] val_ptr_next;
  logic [         3:0] val_tok_next;
  logic [         1:0] val_chunk_next;
  logic [JQ_CNT_W-1:0] prob_ptr_next;
  logic [         3:0] prob_tok_next;
  logic [JQ_CNT_W-1:0] jq_count_next;
  logic                jq_pop;
  logic [JQ_CNT_W-2:0] jq_slot;

  always_comb begin
    val_ptr_next   = val_ptr_q;
    val_tok_next   = val_tok_q;
    val_chunk_next = val_chunk_q;
    prob_ptr_next  = prob_ptr_q;
    prob_tok_next  = prob_tok_q;
    jq_count_next  = jq_count_q + JQ_CNT_W'(push);
    jq_pop         = 1'b0;

    if (val_take) begin
      if (!val_tok_end) begin
        val_chunk_next = val_chunk_q + 2'd1;
      end else if (val_tok == LAST_TOK) begin
        val_chunk_next = '0;
        val_ptr_next   = val_ptr_q + 1'b1;
        val_tok_next   = '0;
      end else begin
        val_chunk_next = '0;
        val_tok_next   = val_item.sparse ? LAST_TOK : val_tok_q + 4'd1;
      end
    end

    if (prob_take) begin
      if (prob_tok == LAST_TOK) begin
        prob_ptr_next = prob_ptr_q + 1'b1;
        prob_tok_next = '0;
      end else begin
        prob_tok_next = prob_item.sparse ? LAST_TOK : prob_tok_q + 4'd1;
      end
    end

    if ((val_ptr_next != '0) && (prob_ptr_next != '0)) begin
      val_ptr_next  = val_ptr_next - 1'b1;
      prob_ptr_next = prob_ptr_next - 1'b1;
      jq_count_next = jq_count_next - 1'b1;
      jq_pop        = 1'b1;
    end
    jq_slot = (JQ_CNT_W - 1)'(jq_count_q - JQ_CNT_W'(jq_pop));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jq_q          <= '0;
      jq_count_q    <= '0;
      val_ptr_q     <= '0;
      val_tok_q     <= '0;
      val_chunk_q   <= '0;
      prob_ptr_q    <= '0;
      prob_tok_q    <= '0;
      live_q        <= '0;
      hi_q          <= '0;
      dcode_q       <= '0;
      rows_q        <= '0;
      started_q     <= '0;
      pass_q        <= '0;
      lpage_q       <= '0;
      part_end_q    <= '0;
      pass_end_q    <= '0;
      pushed_q      <= '0;
      resume_q      <= '0;
      bank_img_q    <= '0;
      acc_img_q     <= '0;
      saved_err_q   <= '0;
      task_valid_q  <= 1'b0;
      task_q        <= 1'b0;
      high_valid_q  <= 1'b0;
      high_q        <= 1'b0;
      phase_q       <= PH_RUN;
      cut_prev_q    <= '0;
      cut_rec_q     <= '0;
      marker_seen_q <= 1'b0;
      save_need_q   <= 1'b0;
      save_seen_q   <= 1'b0;
    end else begin
      cut_prev_q  <= cut;

      // Streams and queue
      val_ptr_q   <= val_ptr_next;
      val_tok_q   <= val_tok_next;
      val_chunk_q <= val_chunk_next;
      prob_ptr_q  <= prob_ptr_next;
      prob_tok_q  <= prob_tok_next;
      jq_count_q  <= jq_count_next;
      if (jq_pop) begin
        for (int e = 0; e < JQ_DEPTH - 1; e++) begin
          jq_q[e] <= jq_q[e+1];
        end
      end
      if (push) begin
        jq_q[jq_slot] <= push_item;
      end

      // Pages pushed
      if (push) begin
        if (marker_ok) begin
          phase_q <= PH_SUSP;
        end else begin
          started_q[push_slot]  <= 1'b1;
          pass_q[push_slot]     <= push_item.pass;
          lpage_q[push_slot]    <= push_item.lpage;
          part_end_q[push_slot] <= push_item.part_last;
          pass_end_q[push_slot] <= push_item.pass_last;
          resume_q[push_slot]   <= 1'b0;
          if (push_item.cmd_last) begin
            pushed_q[push_slot] <= 1'b1;
          end
        end
      end

      // Commands end at their last page in the output array
      if (page_end && val_item.cmd_last) begin
        if (val_item.high) begin
          high_valid_q <= 1'b0;
        end else if (task_valid_q && (task_q == val_item.cmd)) begin
          task_valid_q <= 1'b0;
        end
      end

      // Suspend, cut and resume
      if (susp_req) begin
        phase_q <= PH_MARK;
      end
      if (cut_rise) begin
        cut_rec_q     <= cut;
        marker_seen_q <= 1'b0;
        save_need_q   <= cut_save;
        save_seen_q   <= 1'b0;
        if (!cut.kept) begin
          bank_img_q[cut.cmd[0]]  <= 1'b0;
          acc_img_q[cut.cmd[0]]   <= 1'b0;
          saved_err_q[cut.cmd[0]] <= 1'b0;
        end
      end
      if (marker_done && cut.valid) begin
        marker_seen_q <= 1'b1;
      end
      if (susp_save_fire) begin
        if (susp.job.susp_bank) begin
          bank_img_q[susp.job.cmd[0]] <= 1'b1;
        end else begin
          acc_img_q[susp.job.cmd[0]] <= 1'b1;
        end
        saved_err_q[susp.job.cmd[0]] <= susp.job.err != EW_ST_OK;
        if (susp.last) begin
          save_seen_q <= 1'b1;
        end
      end
      if (cut_fall && (phase_q == PH_SUSP)) begin
        phase_q <= cut_prev_q.cmd_last ? PH_RUN : PH_OFF;
      end
      if (resume_go) begin
        phase_q            <= PH_RUN;
        pushed_q[task_q]   <= 1'b0;
        resume_q[task_q]   <= 1'b1;
        started_q[task_q]  <= !cut_rec_q.none;
        pass_q[task_q]     <= cut_rec_q.pass[0];
        lpage_q[task_q]    <= cut_rec_q.lpage[1:0];
        part_end_q[task_q] <= cut_rec_q.part_last;
        pass_end_q[task_q] <= cut_rec_q.pass_last;
      end

      // Command starts and ends
      if (start_ok) begin
        live_q[start_slot_i]     <= 1'b1;
        hi_q[start_slot_i]       <= start_high_i;
        dcode_q[start_slot_i]    <= start_dcode_i;
        rows_q[start_slot_i]     <= start_rows_i;
        started_q[start_slot_i]  <= 1'b0;
        pushed_q[start_slot_i]   <= 1'b0;
        resume_q[start_slot_i]   <= 1'b0;
        bank_img_q[start_slot_i] <= 1'b0;
        acc_img_q[start_slot_i]  <= 1'b0;
        if (start_high_i) begin
          high_valid_q <= 1'b1;
          high_q       <= start_slot_i;
        end else begin
          task_valid_q <= 1'b1;
          task_q       <= start_slot_i;
        end
      end
`ifndef OUT_CPL_ARRAY
      if (wr_valid && wr_ready_i && (wr.kind == EW_WR_END)) begin
        live_q[wr.cmd[0]] <= 1'b0;
      end
`else
      if (drain_valid && drain_ready && drain.last && !drain.job.susp && drain.job.cmd_last) begin
        live_q[drain.job.cmd[0]] <= 1'b0;
      end
`endif
    end
  end

  // ===========================================================================
  // Abstract suspend store
  // ===========================================================================

  // The store answers a restore request with any number of beats, the final
  // one marked last, from the images its command saved, and returns the pass
  // error saved with them. A kept cut of the restoring command abandons it.
  logic rest_busy_q;
  logic rest_cmd_q;
  logic rest_abandon;

  assign rest_abandon = cut_rise && cut.kept && (cut.cmd[0] == rest_cmd_q);
  assign restore_req_ready = rst_ni && restore_req_ready_i && !rest_busy_q;
  assign restore_valid = rest_busy_q && restore_valid_i && !rest_abandon;
  assign restore_bank = acc_img_q[rest_cmd_q] ? (restore_bank_i && bank_img_q[rest_cmd_q]) : 1'b1;
  assign restore_err = saved_err_q[rest_cmd_q] ? EW_ST_PAGEFAULT : EW_ST_OK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_busy_q <= 1'b0;
      rest_cmd_q  <= 1'b0;
    end else begin
      if (restore_req_valid && restore_req_ready) begin
        rest_busy_q <= 1'b1;
        rest_cmd_q  <= restore_req.cmd[0];
      end else if (rest_abandon || (restore_valid && restore_ready && restore_last_i)) begin
        rest_busy_q <= 1'b0;
      end
    end
  end

`ifdef OUT_CPL_ARRAY
  // ===========================================================================
  // Expected drains
  // ===========================================================================

  // Every pass end is expected as one drain of the pass, whose last beat
  // carries the command end and the error state of the pass
  typedef struct packed {
    logic cmd;
    logic pass;
    logic fin;
    logic err;
  } pass_rec_t;

  pass_rec_t [1:0] aq_q;
  logic      [1:0] aq_count_q;
  logic      [1:0] err_pass_q;
  logic      [1:0] err_page_q;
  logic            aq_push;
  logic            aq_pop;
  logic            drain_take;
  pass_rec_t       aq_item;
  pass_rec_t       aq_head;

  assign rowst_valid = 1'b0;
  assign rowst       = '0;
  assign rq_has_susp = 1'b0;
  assign drain_take  = drain_valid && drain_ready && !drain.job.susp;
  assign aq_push     = page_end && val_item.pass_last;
  assign aq_pop      = drain_take && drain.last;
  assign aq_head     = aq_q[0];

  always_comb begin
    aq_item      = '0;
    aq_item.cmd  = val_item.cmd;
    aq_item.pass = val_item.pass;
    aq_item.fin  = val_item.cmd_last;
    aq_item.err  = err_pass_q[val_item.cmd] || err_page_q[val_item.cmd] || item_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aq_q       <= '0;
      aq_count_q <= '0;
      err_pass_q <= '0;
      err_page_q <= '0;
    end else begin
      if (aq_pop) begin
        aq_q[0] <= aq_q[1];
      end
      if (aq_push) begin
        aq_q[1'(aq_count_q-2'(aq_pop))] <= aq_item;
      end
      aq_count_q <= aq_count_q + 2'(aq_push) - 2'(aq_pop);

      // Errors of the open page count once it finishes, and an open page
      // abandoned by a kept cut leaves none
      if (val_fire) begin
        if (item_err) begin
          err_page_q[val_item.cmd] <= 1'b1;
        end
        if (page_end) begin
          err_page_q[val_item.cmd] <= 1'b0;
          err_pass_q[val_item.cmd] <= !val_item.pass_last
                                      && (err_pass_q[val_item.cmd] || err_page_q[val_item.cmd]
                                          || item_err);
        end
      end
      if (cut_rise && cut.kept) begin
        err_page_q[cut.cmd[0]] <= 1'b0;
      end
    end
  end
`else
  // ===========================================================================
  // Pass ends
  // ===========================================================================

  logic [1:0] err_done_q;
  logic [1:0] err_open_q;
  logic       pe_valid;
  logic       pe_cmd;
  logic       pe_pass;
  logic       pe_fin;
  logic       pe_prior;
  logic       save_due;
  logic       save_cmd;

`ifdef OUT_CPL_FIN
  // A pass end is a new drain segment with its row state, and a save is a
  // segment of image beats with its own row state. Segments leave in order.
  typedef struct packed {
    logic susp;
    logic cmd;
    logic pass;
    logic fin;
    logic err;
  } seg_t;

  seg_t [1:0] sq_q;
  logic [1:0] sq_count_q;
  logic [2:0] seg_row_q;
  logic [1:0] seg_acc_q;
  logic [1:0] seg_pass_q;
  logic [1:0] seg_done_q;
  logic       seg_hold_q;
  logic       save_open_q;
  logic       seg_new;
  logic       seg_save;
  logic       seg_take;
  logic       seg_last;
  seg_t       seg_head;
  seg_t       seg_item;
  logic [2:0] seg_rows;

  assign seg_head = sq_q[0];
  assign seg_new  = rst_ni && push_i && live_q[fin_slot_i] && !seg_done_q[fin_slot_i]
                    && (sq_count_q != 2'd2);
  // One save at a time, its row state taken before the next one
  assign seg_save = rst_ni && susp_i && !seg_new && (sq_count_q != 2'd2) && !save_open_q;
  assign seg_rows = ((rows_q[seg_head.cmd] == 4'd0) || (rows_q[seg_head.cmd] > 4'd8)) ? 3'd7
                    : 3'(rows_q[seg_head.cmd] - 4'd1);
  assign seg_last = seg_head.susp ? restore_last_i : ((seg_row_q == seg_rows) && (seg_acc_q == 2'd3));

  always_comb begin
    seg_item            = '0;
    seg_item.susp       = seg_save;
    seg_item.cmd        = fin_slot_i;
    seg_item.pass       = seg_pass_q[fin_slot_i];
    seg_item.fin        = seg_save ? 1'b0 : (cmd_last_i || seg_pass_q[fin_slot_i]);
    seg_item.err        = !seg_save && val_err_i;

    drain               = '0;
    drain.job.cmd       = EW_CMD_W'(seg_head.cmd);
    drain.job.pass      = EW_PASS_W'(seg_head.pass);
    drain.job.pass_last = !seg_head.susp;
    drain.job.cmd_last  = seg_head.fin;
    drain.job.susp      = seg_head.susp;
    drain.job.susp_bank = seg_head.susp && sparse_i;
    drain.job.dcode     = dcode_q[seg_head.cmd];
    drain.job.rows      = seg_head.susp ? 4'd8 : rows_q[seg_head.cmd];
    drain.job.err       = seg_head.err ? EW_ST_PAGEFAULT : EW_ST_OK;
    drain.row           = seg_row_q;
    drain.acc           = seg_acc_q;
    drain.last          = seg_last;
  end

  assign drain_valid = (sq_count_q != '0) && val_valid_i;
  assign seg_take    = drain_valid && drain_ready;

  logic fin_has_save;

  always_comb begin
    fin_has_save = 1'b0;
    for (int e = 0; e < 2; e++) begin
      if ((2'(e) < sq_count_q) && sq_q[e].susp) begin
        fin_has_save = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      fin_has[k] = 1'b0;
      for (int e = 0; e < 2; e++) begin
        if ((2'(e) < sq_count_q) && (sq_q[e].cmd == 1'(k))) begin
          fin_has[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_q        <= '0;
      sq_count_q  <= '0;
      seg_row_q   <= '0;
      seg_acc_q   <= '0;
      seg_pass_q  <= '0;
      seg_done_q  <= '0;
      seg_hold_q  <= 1'b0;
      save_open_q <= 1'b0;
    end else begin
      seg_hold_q <= drain_valid && !drain_ready;
      if (seg_save) begin
        save_open_q <= 1'b1;
      end else if (!fin_has_save && !rq_has_susp) begin
        save_open_q <= 1'b0;
      end
      if (seg_take) begin
        if (seg_last) begin
          sq_q[0]   <= sq_q[1];
          seg_row_q <= '0;
          seg_acc_q <= '0;
        end else begin
          seg_acc_q <= seg_acc_q + 2'd1;
          if (seg_acc_q == 2'd3) begin
            seg_row_q <= seg_row_q + 3'd1;
          end
        end
      end
      if (seg_new || seg_save) begin
        sq_q[1'(sq_count_q-2'(seg_take&&seg_last))] <= seg_item;
      end
      sq_count_q <= sq_count_q + 2'(seg_new || seg_save) - 2'(seg_take && seg_last);
      if (seg_new) begin
        seg_pass_q[fin_slot_i] <= 1'b1;
        if (seg_item.fin) begin
          seg_done_q[fin_slot_i] <= 1'b1;
        end
      end
      if (start_ok) begin
        seg_pass_q[start_slot_i] <= 1'b0;
        seg_done_q[start_slot_i] <= 1'b0;
      end
    end
  end

  assign pe_valid = seg_new;
  assign pe_cmd   = fin_slot_i;
  assign pe_pass  = seg_item.pass;
  assign pe_fin   = seg_item.fin;
  assign pe_prior = err_done_q[fin_slot_i] || val_err_i;
  assign save_due = seg_save;
  assign save_cmd = fin_slot_i;
`else
  assign pe_valid = page_end && val_item.pass_last;
  assign pe_cmd   = val_item.cmd;
  assign pe_pass  = val_item.pass;
  assign pe_fin   = val_item.cmd_last;
  assign pe_prior = err_done_q[val_item.cmd] || err_open_q[val_item.cmd] || item_err;
  assign save_due = cut_rise && cut_save;
  assign save_cmd = cut.cmd[0];
`endif

  // ===========================================================================
  // Abstract row states
  // ===========================================================================

  // The row state of a pass follows its last page into the output array, and
  // the row state of a saving cut follows the cut
  typedef struct packed {
    logic susp;
    logic cmd;
    logic pass;
    logic cmd_last;
    logic err;
  } rs_item_t;

  rs_item_t [RQ_DEPTH-1:0] rq_q;
  logic     [         1:0] rq_head_q;
  logic     [         2:0] rq_count_q;
  logic                    rq_susp_due_q;
  logic                    rq_susp_cmd_q;
  logic                    rq_push;
  rs_item_t                rq_item;
  rs_item_t                rq_head;

  always_comb begin
    rq_item = '0;
    rq_push = 1'b0;
    if (pe_valid) begin
      rq_push          = 1'b1;
      rq_item.cmd      = pe_cmd;
      rq_item.pass     = pe_pass;
      rq_item.cmd_last = pe_fin;
      rq_item.err      = rowst_err_i;
    end else if (rq_susp_due_q) begin
      rq_push      = 1'b1;
      rq_item.susp = 1'b1;
      rq_item.cmd  = rq_susp_cmd_q;
    end
  end

  assign rq_head = rq_q[rq_head_q];

  always_comb begin
    rq_has_susp = rq_susp_due_q;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if ((3'(e) < rq_count_q) && rq_q[rq_head_q+2'(e)].susp) begin
        rq_has_susp = 1'b1;
      end
    end
  end
  assign rowst_valid = (rq_count_q != '0) && rowst_valid_i;

  always_comb begin
    rowst               = '0;
    rowst.job           = '0;
    rowst.job.cmd       = EW_CMD_W'(rq_head.cmd);
    rowst.job.pass      = EW_PASS_W'(rq_head.pass);
    rowst.job.cmd_last  = rq_head.cmd_last;
    rowst.job.pass_last = !rq_head.susp;
    rowst.job.susp      = rq_head.susp;
    rowst.job.rows      = rq_head.susp ? 4'd8 : rows_q[rq_head.cmd];
    rowst.job.err       = rq_head.err ? EW_ST_RDERR : EW_ST_OK;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_q          <= '0;
      rq_head_q     <= '0;
      rq_count_q    <= '0;
      rq_susp_due_q <= 1'b0;
      rq_susp_cmd_q <= 1'b0;
    end else begin
      if (save_due) begin
        rq_susp_due_q <= 1'b1;
        rq_susp_cmd_q <= save_cmd;
      end else if (rq_push && rq_item.susp) begin
        rq_susp_due_q <= 1'b0;
      end
      if (rq_push) begin
        rq_q[rq_head_q+2'(rq_count_q)] <= rq_item;
      end
      if (rowst_valid && rowst_ready) begin
        rq_head_q <= rq_head_q + 2'd1;
      end
      rq_count_q <= rq_count_q + 3'(rq_push) - 3'(rowst_valid && rowst_ready);
    end
  end

  // ===========================================================================
  // Expected end records
  // ===========================================================================

  // A pass end is expected as its LSE beat when the command has no error, and
  // a command end as its END record with the error state. A failed pass that
  // does not end its command writes nothing.
  typedef struct packed {
    logic cmd;
    logic lse;
    logic fin;
    logic err;
  } rec_t;

  rec_t [EQ_DEPTH-1:0] eq_q;
  logic [         1:0] eq_head_q;
  logic [         2:0] eq_count_q;
  logic                lse_seen_q;
  logic                pass_failed;
  logic                eq_push;
  rec_t                eq_item;
  rec_t                eq_head;
  logic                eq_pop;
  logic                wr_fire;
  logic                wr_end;
  logic                wr_lse;
  logic                wr_data;

  assign pass_failed = pe_prior || rowst_err_i;
  assign eq_push = pe_valid && (!pass_failed || pe_fin);

  always_comb begin
    eq_item     = '0;
    eq_item.cmd = pe_cmd;
    eq_item.lse = !pass_failed;
    eq_item.fin = pe_fin;
    eq_item.err = pass_failed;
  end

  assign eq_head = eq_q[eq_head_q];
  assign wr_fire = wr_valid && wr_ready_i;
  assign wr_end  = wr_fire && (wr.kind == EW_WR_END);
  assign wr_lse  = wr_fire && (wr.kind == EW_WR_DATA) && (wr.strb != '1);
  assign wr_data = wr_fire && (wr.kind == EW_WR_DATA) && (wr.strb == '1);
  assign eq_pop  = wr_end || (wr_lse && !eq_head.fin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_q       <= '0;
      eq_head_q  <= '0;
      eq_count_q <= '0;
      lse_seen_q <= 1'b0;
      err_done_q <= '0;
      err_open_q <= '0;
    end else begin
      if (eq_push) begin
        eq_q[eq_head_q+2'(eq_count_q)] <= eq_item;
      end
      if (eq_pop) begin
        eq_head_q <= eq_head_q + 2'd1;
      end
      eq_count_q <= eq_count_q + 3'(eq_push) - 3'(eq_pop);
      if (eq_pop) begin
        lse_seen_q <= 1'b0;
      end else if (wr_lse) begin
        lse_seen_q <= 1'b1;
      end

`ifdef OUT_CPL_FIN
      if (pe_valid) begin
        err_done_q[pe_cmd] <= !pe_fin && pass_failed;
      end
`else
      // Errors of a command count once its page has finished, and an open
      // page abandoned by a kept cut leaves none
      if (val_fire) begin
        if (item_err) begin
          err_open_q[val_item.cmd] <= 1'b1;
        end
        if (page_end) begin
          err_open_q[val_item.cmd] <= 1'b0;
          err_done_q[val_item.cmd] <= err_done_q[val_item.cmd] || err_open_q[val_item.cmd]
                                      || item_err || (val_item.pass_last && rowst_err_i);
          if (val_item.cmd_last) begin
            err_done_q[val_item.cmd] <= 1'b0;
          end
        end
      end
      if (cut_rise && cut.kept) begin
        err_open_q[cut.cmd[0]] <= 1'b0;
      end
`endif
    end
  end

`endif

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic val_hold_q;
  logic prob_hold_q;
  logic rowst_hold_q;
  logic hold_legal;
  logic reset_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      val_hold_q   <= 1'b0;
      prob_hold_q  <= 1'b0;
      rowst_hold_q <= 1'b0;
    end else begin
      val_hold_q   <= val_valid && !val_ready;
      prob_hold_q  <= prob_valid && !prob_ready;
      rowst_hold_q <= rowst_valid && !rowst_ready;
    end
  end

  // Streams hold a word until it is taken
`ifdef OUT_CPL_FIN
  assign hold_legal = (!seg_hold_q || val_valid_i) && (!rowst_hold_q || rowst_valid_i);
`else
  assign hold_legal = (!val_hold_q || val_valid_i) && (!prob_hold_q || prob_valid_i)
                      && (!rowst_hold_q || rowst_valid_i);
`endif
  assign reset_legal = rst_ni || (!val_valid_i && !prob_valid_i && !rowst_valid_i);

  // Errors may be left out to prove the record order alone
`ifdef OUT_CPL_NOERR
  logic error_legal;

  assign error_legal = !val_err_i && !prob_err_i && !rowst_err_i;
`endif

`ifdef OUT_CPL_BOUND
  // Readies held off for at most STALL cycles, and row states offered at once
  logic [1:0] wr_stall_q;
  logic [1:0] susp_stall_q;
  logic [1:0] srs_stall_q;
  logic       bound_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_stall_q   <= '0;
      susp_stall_q <= '0;
      srs_stall_q  <= '0;
    end else begin
      wr_stall_q   <= (wr_valid && !wr_ready_i) ? wr_stall_q + 2'd1 : '0;
      susp_stall_q <= (susp_valid && !susp_ready_i) ? susp_stall_q + 2'd1 : '0;
      srs_stall_q  <= (susp_rowst_valid && !susp_rowst_ready_i) ? srs_stall_q + 2'd1 : '0;
    end
  end

`ifdef OUT_CPL_ARRAY
  logic [1:0] drain_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_stall_q <= '0;
    end else begin
      drain_stall_q <= (drain_valid && !drain_ready) ? drain_stall_q + 2'd1 : '0;
    end
  end

  assign bound_legal = (drain_stall_q < 2'(STALL)) || drain_ready || !rst_ni;
`else
  assign bound_legal = ((wr_stall_q < 2'(STALL)) || wr_ready_i)
                       && ((susp_stall_q < 2'(STALL)) || susp_ready_i)
                       && ((srs_stall_q < 2'(STALL)) || susp_rowst_ready_i)
                       && ((rq_count_q == '0) || rowst_valid_i || !rst_ni);
`endif
`endif

`ifdef FORMAL
  always_comb begin
    m_hold_legal : assume (hold_legal);
    m_reset_legal : assume (reset_legal);
`ifdef OUT_CPL_NOERR
    m_error_legal : assume (error_legal);
`endif
`ifdef OUT_CPL_BOUND
    m_bound_legal : assume (bound_legal);
`endif
  end
`else
  m_hold_legal :
  assume property (@(posedge clk_i) hold_legal);
  m_reset_legal :
  assume property (@(posedge clk_i) reset_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic reset_quiet;
  logic done_right;
  logic page_end_q;
  logic page_cmd_q;
  logic page_pass_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_end_q       <= 1'b0;
      page_cmd_q       <= 1'b0;
      page_pass_last_q <= 1'b0;
    end else begin
      page_end_q       <= page_end;
      page_cmd_q       <= val_item.cmd;
      page_pass_last_q <= val_item.pass_last;
    end
  end

  assign reset_quiet = !wr_valid && !drain_valid && !susp_valid && !prob_ready && !val_ready;
  assign done_right  = (page_done == page_end_q)
                       && (!page_done || ((page_done_job.cmd == EW_CMD_W'(page_cmd_q))
                                          && (page_done_job.pass_last == page_pass_last_q)));

`ifdef OUT_CPL_ARRAY
  logic drain_right;
  logic drain_err_right;
  logic room_right;

  assign drain_right = !drain_take || ((aq_count_q != '0)
                                       && (drain.job.cmd == EW_CMD_W'(aq_head.cmd))
                                       && (drain.job.pass == EW_PASS_W'(aq_head.pass))
                                       && (!drain.last || (drain.job.cmd_last == aq_head.fin)));
  assign drain_err_right = !(drain_take && drain.last)
                           || ((drain.job.err != EW_ST_OK) == aq_head.err);
  assign room_right = !(aq_push && !aq_pop && (aq_count_q == 2'd2));

`ifdef OUT_CPL_BOUND
  // Cycles since the pass end of each expected drain
  logic [1:0][6:0] aq_age_q;
  logic [1:0][6:0] aq_age;
  logic            age_right;

  always_comb begin
    aq_age = aq_age_q;
    for (int e = 0; e < 2; e++) begin
      if ((2'(e) < aq_count_q) && (aq_age[e] != '1)) begin
        aq_age[e] = aq_age[e] + 7'd1;
      end
    end
    if (aq_pop) begin
      aq_age[0] = aq_age[1];
      aq_age[1] = '0;
    end
    if (aq_push) begin
      aq_age[1'(aq_count_q-2'(aq_pop))] = 7'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aq_age_q <= '0;
    end else begin
      aq_age_q <= aq_age;
    end
  end

  assign age_right = (aq_age_q[0] <= 7'(DRAIN_BOUND)) && (aq_age_q[1] <= 7'(DRAIN_BOUND));
`endif

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_drain_right : assert (drain_right);
`ifdef OUT_CPL_BOUND
      f_age_right : assert (age_right);
`endif
`ifdef OUT_CPL_ERR
      f_drain_err_right : assert (drain_err_right);
`endif
      f_room_right : assert (room_right);
      f_done_right : assert (done_right);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_drain_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_right);
  a_drain_err_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_err_right);
  a_room_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_right);
  a_done_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_right);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_error_drain : cover (aq_pop && aq_head.err && aq_head.fin);
      c_second_pass : cover (aq_pop && aq_head.pass);
      c_cut_drop : cover (val_take && !val_fire);
      c_marker : cover (marker_done);
      c_save_beat : cover (susp_save_fire);
    end
  end
`endif
`else
  logic end_right;
  logic lse_right;
  logic data_right;
  logic kind_right;
  logic room_right;

  assign end_right  = !wr_end || ((eq_count_q != '0) && eq_head.fin
                                  && (EW_CMD_W'(eq_head.cmd) == wr.cmd)
                                  && (lse_seen_q == eq_head.lse)
                                  && ((wr.status != EW_ST_OK) == eq_head.err));
  assign lse_right  = !wr_lse || ((eq_count_q != '0) && eq_head.lse && !lse_seen_q
                                  && (EW_CMD_W'(eq_head.cmd) == wr.cmd));
  assign data_right = !wr_data || ((eq_count_q != '0) && eq_head.lse && !lse_seen_q
                                   && (EW_CMD_W'(eq_head.cmd) == wr.cmd));
  assign kind_right = !wr_valid || (wr.kind == EW_WR_DATA) || (wr.kind == EW_WR_END);
  assign room_right = !(eq_push && (eq_count_q == 3'(EQ_DEPTH)))
                      && !(rq_push && (rq_count_q == 3'(RQ_DEPTH)));

`ifdef OUT_CPL_BOUND
  // Cycles since each expected record's pass end
  logic [EQ_DEPTH-1:0][7:0] eq_age_q;
  logic                     age_right;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_age_q <= '0;
    end else begin
      for (int e = 0; e < EQ_DEPTH; e++) begin
        if (eq_pop && (eq_head_q == 2'(e))) begin
          eq_age_q[e] <= '0;
        end else if (eq_push && ((eq_head_q + 2'(eq_count_q)) == 2'(e))) begin
          eq_age_q[e] <= 8'd1;
        end else if ((eq_age_q[e] != '0) && (eq_age_q[e] != '1)) begin
          eq_age_q[e] <= eq_age_q[e] + 8'd1;
        end
      end
    end
  end

  always_comb begin
    age_right = 1'b1;
    for (int e = 0; e < EQ_DEPTH; e++) begin
      if (eq_age_q[e] > 8'(BOUND)) begin
        age_right = 1'b0;
      end
    end
  end
`endif

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_end_right : assert (end_right);
      f_lse_right : assert (lse_right);
      f_data_right : assert (data_right);
      f_kind_right : assert (kind_right);
      f_room_right : assert (room_right);
      f_done_right : assert (done_right);
`ifdef OUT_CPL_BOUND
      f_age_right : assert (age_right);
`endif
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_end_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_right);
  a_lse_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lse_right);
  a_data_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_right);
  a_kind_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kind_right);
  a_room_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_right);
  a_done_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_right);
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_two_pass_end : cover (wr_end && (eq_count_q == 3'd2));
      c_error_end : cover (wr_end && (wr.status != EW_ST_OK));
`ifdef OUT_CPL_FIN
      c_lse_end : cover (wr_end && lse_seen_q);
      c_save_through : cover (susp_save_fire && susp.last);
`else
      c_saved_end : cover (wr_end && (rest_busy_q || (phase_q != PH_RUN)));
      c_kept_cut : cover (cut_rise && cut.kept);
      c_restore_end : cover (restore_valid && restore_ready && restore_last_i);
`endif
    end
  end
`endif
`endif

endmodule
