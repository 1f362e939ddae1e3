// =============================================================================
// ew_out_array.sv
// Output array of wide p x v accumulators
// =============================================================================

module ew_out_array
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
    parameter type     prob_t   = ew_prob_t,
    parameter type     vchunk_t = ew_vchunk_t,
    parameter type     drain_t  = ew_drain_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  prob_valid_i,
    output logic  prob_ready_o,
    input  prob_t prob_i,

    // Partition merge terms, held with prob_i
    input logic [EW_ROWS-1:0]                  part_seen_i,
    input logic [EW_ROWS-1:0]                  bank_seen_i,
    input logic [EW_ROWS-1:0][EW_WACC_EXP_W:0] bank_shift_i,
    input logic [EW_ROWS-1:0][EW_WACC_EXP_W:0] part_shift_i,

    input  logic    val_valid_i,
    output logic    val_ready_o,
    input  vchunk_t val_i,

    output logic   drain_valid_o,
    input  logic   drain_ready_i,
    output drain_t drain_o,

    // Restore of accumulators and merge bank, requested by a resume job
    output logic                      restore_req_valid_o,
    input  logic                      restore_req_ready_i,
    output ew_job_t                   restore_req_o,
    input  logic                      restore_valid_i,
    output logic                      restore_ready_o,
    input  logic                      restore_bank_i,
    input  logic                      restore_last_i,
    input  logic       [         2:0] restore_row_i,
    input  logic       [         1:0] restore_acc_i,
    input  ew_wacc_t   [EW_LANES-1:0] restore_data_i,
    input  ew_status_e                restore_err_i,
    input  logic       [        31:0] restore_detail_i,

    // Suspend point
    input  logic                   susp_req_i,
    input  logic    [EW_CMD_W-1:0] susp_cmd_i,
    input  logic                   cut_clear_i,
    output ew_cut_t                cut_o,
    output logic                   marker_done_o,
    output logic                   marker_fail_o,

    // Page completions
    output logic    page_done_o,
    output ew_job_t page_done_job_o
);

  localparam int ROWS = EW_ROWS;
  localparam int LANES = EW_LANES;
  localparam int STAGES = 3;
  localparam logic [3:0] LAST_TOK = 4'(EW_TOKENS - 1);

  if ((CFG.rows != ROWS) || (CFG.lanes != LANES)) begin : g_size_check
    $error("ew_out_array: rows and lanes must match the stream types");
  end

  function automatic int pass_rows(input logic [3:0] rows);
    return ((rows == 4'd0) || (rows > 4'(ROWS))) ? ROWS : int'(rows);
  endfunction

  // ===========================================================================
  // Pairing of probabilities and value chunks
  // ===========================================================================

  logic                    draining_q;
  logic                    merge_pending_q;
  logic                    merge_block_q;
  logic                    drain_after_q;
  logic       [       1:0] merge_next_q;
  logic                    saving_q;
  logic                    save_due_q;
  logic                    restore_hold;
  logic                    cut_open;
  logic       [STAGES-1:0] stage_valid_q;
  logic                    fire;
  logic                    merge_hold;
  logic                    fire_last;
  logic                    part_end;
  logic                    pass_end;
  logic                    token_first;
  logic       [       1:0] acc_index;
  logic       [       5:0] token_chunk;
  ew_cut_t                 cut_q;
  logic                    prob_stale;
  logic                    val_stale;
  logic                    prob_drop;
  logic                    val_drop;
  ew_status_e              pass_err_q;
  logic       [      31:0] pass_detail_q;
  ew_status_e              err_now;
  logic       [      31:0] detail_now;

  // Inputs are refused through reset and accepted from the first cycle after it
  logic                    live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Stale tokens are dropped on each input on their own
  assign prob_stale = job_stale(cut_q, prob_i.job);
  assign val_stale = job_stale(cut_q, val_i.job);
  assign prob_drop = live_q && prob_valid_i && prob_stale;
  assign val_drop = live_q && val_valid_i && val_stale;

  // Tokens wait while the task's state is saved, from the end of the cut page.
  // A chunk waits for the merge operation of its accumulator to issue, and
  // every chunk waits for a merge before a drain. Once a merge operation has
  // held a chunk, the rest issue back to back. The value stream then stops
  // once per boundary instead of in every other cycle, which costs the FP8
  // stream a restart bubble each time it stops.
  assign merge_hold = merge_pending_q
                      && (drain_after_q || merge_block_q || (acc_index >= merge_next_q));
  assign fire = live_q && prob_valid_i && val_valid_i && !prob_stale && !val_stale
                && !draining_q && !merge_hold && !saving_q && !(save_due_q && !cut_open)
                && !restore_hold;
  assign val_ready_o = fire || val_drop;
  assign prob_ready_o = (fire && val_i.tok_end) || prob_drop;
  assign fire_last = fire && val_i.tok_end && (val_i.tok == LAST_TOK);
  assign part_end = fire_last && (val_i.job.part_last || val_i.job.pass_last);
  assign pass_end = part_end && val_i.job.pass_last;

  // Accumulator of the chunk, and whether it is the page's first visit there
  always_comb begin
    token_chunk = ({2'b00, val_i.tok} << val_i.job.dcode) | {4'd0, val_i.chunk};
    case (val_i.job.dcode)
      2'd0:    acc_index = val_i.tok[1:0];
      2'd1:    acc_index = {val_i.tok[0], val_i.chunk[0]};
      default: acc_index = val_i.chunk;
    endcase
    token_first = (token_chunk < 6'd4);
  end

  // ===========================================================================
  // Suspend point
  // ===========================================================================

  localparam int SLOTS = 1 << EW_CMD_W;

  // Page record of a slot, held in the cut format
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ew_cut_t page_record(input ew_job_t job);
    ew_cut_t record;
    record           = '0;
    record.valid     = 1'b1;
    record.cmd       = job.cmd;
    record.pass      = job.pass;
    record.part      = job.part;
    record.lpage     = job.lpage;
    record.part_last = job.part_last;
    record.pass_last = job.pass_last;
    record.cmd_last  = job.cmd_last;
    return record;
  endfunction

  function automatic logic same_page(input ew_cut_t record, input ew_job_t job);
    return (record.cmd == job.cmd) && (record.pass == job.pass) && (record.lpage == job.lpage);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  ew_cut_t [SLOTS-1:0] last_q;
  logic    [SLOTS-1:0] kept_q;
  logic    [SLOTS-1:0] fail_q;
  logic                marker_fail_q;
  logic                page_open_q;
  ew_job_t             page_job_q;
  logic                bank_used_q;
  logic                restoring_q;
  logic                restored_q;
  logic                prob_marker_q;
  logic                val_marker_q;
  logic                marker_done_q;
  logic                page_done_q;
  ew_job_t             page_done_job_q;
  ew_cut_t             cut_new;
  logic                save_need;
  logic                save_acc_q;
  logic                fire_c;
  logic                open_c;
  logic                page_open_next;
  ew_job_t             page_job_next;
  logic                prob_marker_next;
  logic                val_marker_next;

  assign fire_c = fire && (val_i.job.cmd == susp_cmd_i) && !val_i.job.high;
  assign open_c = page_open_q && (page_job_q.cmd == susp_cmd_i) && !page_job_q.high;

  // A resumed task that has finished no page since its resume keeps the cut
  // of its last suspend, because the store still holds those images
  always_comb begin
    cut_new       = '0;
    cut_new.valid = 1'b1;
    cut_new.cmd   = susp_cmd_i;
    if (fire_c && fire_last) begin
      cut_new = page_record(val_i.job);
    end else if (kept_q[susp_cmd_i]) begin
      cut_new      = last_q[susp_cmd_i];
      cut_new.kept = 1'b1;
    end else if (fire_c) begin
      cut_new = page_record(val_i.job);
    end else if (open_c) begin
      cut_new = page_record(page_job_q);
    end else if (last_q[susp_cmd_i].valid) begin
      cut_new = last_q[susp_cmd_i];
    end else begin
      cut_new.none = 1'b1;
    end
    save_need = !(cut_new.none || cut_new.kept || cut_new.pass_last || cut_new.cmd_last);
  end

  always_comb begin
    page_open_next = page_open_q;
    page_job_next  = page_job_q;
    if (fire) begin
      page_open_next = !fire_last;
      page_job_next  = val_i.job;
    end
  end

  assign cut_open = page_open_q && same_page(cut_q, page_job_q) && !page_job_q.high;
  assign prob_marker_next = prob_marker_q || (prob_drop && prob_i.job.susp);
  assign val_marker_next = val_marker_q || (val_drop && val_i.job.susp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q         <= '0;
      last_q        <= '0;
      kept_q        <= '0;
      page_open_q   <= 1'b0;
      save_due_q    <= 1'b0;
      save_acc_q    <= 1'b0;
      prob_marker_q <= 1'b0;
      val_marker_q  <= 1'b0;
      marker_done_q <= 1'b0;
      marker_fail_q <= 1'b0;
      fail_q        <= '0;
      page_done_q   <= 1'b0;
    end else begin
      page_open_q   <= page_open_next;
      page_done_q   <= fire_last;
      marker_done_q <= prob_marker_next && val_marker_next;
      marker_fail_q <= prob_marker_next && val_marker_next && fail_q[cut_q.cmd];
      prob_marker_q <= prob_marker_next && !val_marker_next;
      val_marker_q  <= val_marker_next && !prob_marker_next;
      if (fire_last) begin
        last_q[val_i.job.cmd] <= page_record(val_i.job);
        if (val_i.job.cmd_last) begin
          last_q[val_i.job.cmd].valid <= 1'b0;
        end
        // The pages of a resumed command can still complete behind the next
        // normal command's cut, and they free its images as they would without it
        if (!cut_q.valid || (cut_q.cmd != val_i.job.cmd)) begin
          kept_q[val_i.job.cmd] <= 1'b0;
        end

        // A command has failed once a completed page carries an error. A page
        // dropped by a kept cut never completes, so its error is not counted.
        if (val_i.job.cmd_last) begin
          fail_q[val_i.job.cmd] <= 1'b0;
        end else if (err_now != EW_ST_OK) begin
          fail_q[val_i.job.cmd] <= 1'b1;
        end
      end
      if (susp_req_i) begin
        cut_q              <= cut_new;
        save_due_q         <= save_need;
        save_acc_q         <= save_need && !cut_new.part_last;
        kept_q[susp_cmd_i] <= save_need || cut_new.kept;
        // The open page of a resumed task is abandoned with its restore
        if (job_stale(cut_new, page_job_next)) begin
          page_open_q <= 1'b0;
        end
      end else if (cut_clear_i) begin
        cut_q.valid <= 1'b0;
      end
      if (save_due_q && !cut_open && !merge_pending_q && !draining_q) begin
        save_due_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    page_job_q <= page_job_next;
    if (fire_last) begin
      page_done_job_q <= val_i.job;
    end
  end

  assign cut_o           = cut_q;
  assign marker_done_o   = marker_done_q;
  assign marker_fail_o   = marker_fail_q;
  assign page_done_o     = page_done_q;
  assign page_done_job_o = page_done_job_q;

  // ===========================================================================
  // Restore before the first token of a resume job
  // ===========================================================================

  logic    restore_due;
  logic    restore_start;
  logic    restore_fire;
  logic    restore_req_q;
  ew_job_t restore_job_q;
  ew_job_t head_job;
  logic    head_resume;

  // A job that starts a new partition without a bank image starts fresh
  always_comb begin
    head_job = val_valid_i ? val_i.job : prob_i.job;
    head_resume = ((val_valid_i && !val_stale) || (prob_valid_i && !prob_stale))
                  && head_job.resume && (!head_job.part_first || head_job.susp_bank);
  end

  assign restore_due = live_q && head_resume && !restored_q;
  assign restore_hold = restore_due || restoring_q;
  assign restore_start = restore_due && !restoring_q && !draining_q && !merge_pending_q && !saving_q
                         && !save_due_q && (stage_valid_q == '0);
  assign restore_req_valid_o = restore_req_q;
  assign restore_req_o = restore_job_q;
  assign restore_ready_o = live_q && restoring_q && !restore_req_q;
  assign restore_fire = restore_valid_i && restore_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restoring_q   <= 1'b0;
      restore_req_q <= 1'b0;
      restored_q    <= 1'b0;
    end else begin
      if (restore_start) begin
        restoring_q   <= 1'b1;
        restore_req_q <= 1'b1;
      end
      if (restore_req_valid_o && restore_req_ready_i) begin
        restore_req_q <= 1'b0;
      end
      if (restore_fire && restore_last_i) begin
        restoring_q <= 1'b0;
        restored_q  <= 1'b1;
      end
      if (fire_last && val_i.job.resume) begin
        restored_q <= 1'b0;
      end
      if (susp_req_i && kept_q[susp_cmd_i] && !(fire_c && fire_last)) begin
        restoring_q   <= 1'b0;
        restore_req_q <= 1'b0;
        restored_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_start) begin
      restore_job_q <= head_job;
    end
  end

  // ===========================================================================
  // Operation register and stage tracking
  // ===========================================================================

  localparam int SHIFT_W = EW_WACC_EXP_W + 1;
  localparam logic [SHIFT_W-1:0] CLEAR_SHIFT = SHIFT_W'(1 << EW_WACC_EXP_W);

  logic                                    merge_issue;
  logic      [STAGES-1:0]                  stage_merge_q;
  logic      [STAGES-1:0][            1:0] stage_acc_q;
  logic                                    op_touch_q;
  logic                                    op_fresh_q;
  logic      [  ROWS-1:0][    SHIFT_W-1:0] op_shift_q;
  logic      [  ROWS-1:0][   EW_X40_W-1:0] op_p_q;
  logic      [  ROWS-1:0]                  op_vis_q;
  ew_chunk_t                               op_v_q;
  logic      [  ROWS-1:0]                  merge_seen_q;
  logic      [  ROWS-1:0]                  merge_bank_seen_q;
  logic      [  ROWS-1:0][EW_WACC_EXP_W:0] merge_bank_shift_q;
  logic      [  ROWS-1:0][EW_WACC_EXP_W:0] merge_part_shift_q;

  // A merge operation takes every cycle in which no chunk is taken
  assign merge_issue = merge_pending_q && !fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_merge_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], fire || merge_issue};
      stage_merge_q <= {stage_merge_q[STAGES-2:0], merge_issue};
    end
  end

  // The visible rows are cleared between chunks, so that the lanes take their
  // short path on cycles that add nothing. A merge lowers the accumulator by
  // part_shift only where the bank has seen the row, and a copy takes it
  // unchanged.
  always_ff @(posedge clk_i) begin
    stage_acc_q <= {stage_acc_q[STAGES-2:0], merge_issue ? merge_next_q : acc_index};
    op_vis_q    <= (fire && !val_i.nodata) ? prob_i.vis : '0;
    if (fire) begin
      op_touch_q <= token_first;
      op_fresh_q <= token_first && val_i.job.part_first;
      for (int r = 0; r < ROWS; r++) begin
        op_shift_q[r] <= (prob_i.rescale[r] == 8'd255) ? CLEAR_SHIFT : SHIFT_W'(prob_i.rescale[r]);
      end
      op_p_q <= prob_i.p;
      op_v_q <= val_i.data;
    end else if (merge_issue) begin
      op_touch_q <= 1'b1;
      op_fresh_q <= 1'b0;
      for (int r = 0; r < ROWS; r++) begin
        op_shift_q[r] <= merge_bank_seen_q[r] ? merge_part_shift_q[r] : '0;
      end
    end
  end

  // ===========================================================================
  // Partition merge
  // ===========================================================================

  // A partition issues one merge operation for each accumulator index, 0 to
  // 3, from the cycle after its last chunk. The first partition of a pass
  // that is also its last skips the merge and drains the accumulators
  // directly. The merge terms are held until the last bank write.
  logic merge_start;
  logic merge_last;

  assign merge_start = part_end && (bank_used_q || !val_i.job.pass_last);
  assign merge_last  = merge_issue && (merge_next_q == 2'd3);

  always_ff @(posedge clk_i) begin
    if (merge_start) begin
      merge_seen_q       <= part_seen_i;
      merge_bank_seen_q  <= bank_seen_i;
      merge_bank_shift_q <= bank_shift_i;
      merge_part_shift_q <= part_shift_i;
    end
  end

  // ===========================================================================
  // Drain and save control
  // ===========================================================================

  logic    [2:0] drain_row_q;
  logic    [1:0] drain_acc_q;
  logic          drain_last;
  logic          image_last;
  logic          drain_fire;
  logic          save_start;
  logic          save_bank_q;
  ew_job_t       drain_job_q;
  ew_job_t       save_job;

  assign drain_last = (drain_row_q == 3'(pass_rows(drain_job_q.rows) - 1)) && (drain_acc_q == 2'd3);
  assign image_last = (drain_row_q == 3'(ROWS - 1)) && (drain_acc_q == 2'd3);
  assign drain_fire = (draining_q || saving_q) && drain_ready_i;

  // The save starts once the cut page and its merge are done, from the first
  // accumulator as a drain does
  assign save_start = save_due_q && !cut_open && !merge_pending_q && !draining_q;

  // First error of the pass, from either stream
  always_comb begin
    err_now    = pass_err_q;
    detail_now = pass_detail_q;
    if (err_now == EW_ST_OK) begin
      if (val_i.job.err != EW_ST_OK) begin
        err_now    = val_i.job.err;
        detail_now = val_i.job.err_detail;
      end else if (prob_i.job.err != EW_ST_OK) begin
        err_now    = prob_i.job.err;
        detail_now = prob_i.job.err_detail;
      end
    end
  end

  // The drain starts in the cycle after the last chunk, or after merge
  // operation 3. The four operations before it went to index 0 to 3 in that
  // order and are written back in time for the drain, which reads them in the
  // same order one per cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_pending_q <= 1'b0;
      merge_block_q   <= 1'b0;
      merge_next_q    <= '0;
      drain_after_q   <= 1'b0;
      bank_used_q     <= 1'b0;
      draining_q      <= 1'b0;
      saving_q        <= 1'b0;
      save_bank_q     <= 1'b0;
      drain_row_q     <= '0;
      drain_acc_q     <= '0;
      pass_err_q      <= EW_ST_OK;
      pass_detail_q   <= '0;
    end else begin
      if (fire) begin
        pass_err_q    <= err_now;
        pass_detail_q <= detail_now;
      end
      if (merge_start) begin
        merge_pending_q <= 1'b1;
        drain_after_q   <= val_i.job.pass_last;
      end else if (pass_end) begin
        draining_q <= 1'b1;
      end
      if (merge_issue) begin
        merge_next_q <= merge_next_q + 1'b1;
        if (val_valid_i && !val_stale) begin
          merge_block_q <= 1'b1;
        end
      end
      if (merge_last) begin
        merge_pending_q <= 1'b0;
        merge_block_q   <= 1'b0;
        bank_used_q     <= 1'b1;
        draining_q      <= drain_after_q;
      end
      if (restore_fire && restore_bank_i) begin
        bank_used_q <= 1'b1;
      end
      if (save_start) begin
        saving_q    <= 1'b1;
        save_bank_q <= !save_acc_q;
      end
      if (drain_fire) begin
        drain_acc_q <= drain_acc_q + 1'b1;
        if (drain_acc_q == 2'd3) begin
          drain_row_q <= drain_row_q + 1'b1;
        end
        if (draining_q && drain_last) begin
          draining_q    <= 1'b0;
          bank_used_q   <= 1'b0;
          drain_row_q   <= '0;
          drain_acc_q   <= '0;
          pass_err_q    <= EW_ST_OK;
          pass_detail_q <= '0;
        end
        // The task's state has left, so the bank and the error are free for
        // the next command
        if (saving_q && image_last) begin
          if (!save_bank_q && bank_used_q) begin
            save_bank_q <= 1'b1;
          end else begin
            saving_q      <= 1'b0;
            save_bank_q   <= 1'b0;
            bank_used_q   <= 1'b0;
            pass_err_q    <= EW_ST_OK;
            pass_detail_q <= '0;
          end
        end
      end
      // The pass error saved with the images comes back with them
      if (restore_fire && restore_last_i) begin
        pass_err_q    <= restore_err_i;
        pass_detail_q <= restore_detail_i;
      end

      if (susp_req_i && kept_q[susp_cmd_i] && !(fire_c && fire_last)
          && (restoring_q || restored_q)) begin
        bank_used_q   <= 1'b0;
        pass_err_q    <= EW_ST_OK;
        pass_detail_q <= '0;
      end

      // An abandoned page leaves no error behind for the next command
      if (susp_req_i && cut_new.kept && job_stale(cut_new, page_job_next)) begin
        pass_err_q    <= EW_ST_OK;
        pass_detail_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_end) begin
      drain_job_q            <= val_i.job;
      drain_job_q.err        <= err_now;
      drain_job_q.err_detail <= detail_now;
    end
  end

  always_comb begin
    save_job            = '0;
    save_job.cmd        = cut_q.cmd;
    save_job.pass       = cut_q.pass;
    save_job.part       = cut_q.part;
    save_job.lpage      = cut_q.lpage;
    save_job.part_last  = cut_q.part_last;
    save_job.rows       = 4'(ROWS);
    save_job.susp       = 1'b1;
    save_job.susp_bank  = save_bank_q;
    save_job.err        = pass_err_q;
    save_job.err_detail = pass_detail_q;
  end

  // ===========================================================================
  // Restore write register
  // ===========================================================================

  // A restore beat is written into the cells in the cycle after it is taken.
  // The register keeps the restore bus off the cells' inputs, which load it
  // from every lane of every row. Tokens wait for the last beat to be taken,
  // so the first one reads its accumulators after the last write.
  logic     [ ROWS-1:0]      restore_acc_we_q;
  logic     [ ROWS-1:0]      restore_bank_we_q;
  logic     [ ROWS-1:0][1:0] restore_index_q;
  ew_wacc_t [LANES-1:0]      restore_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_acc_we_q  <= '0;
      restore_bank_we_q <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        restore_acc_we_q[r]  <= restore_fire && !restore_bank_i && (restore_row_i == 3'(r));
        restore_bank_we_q[r] <= restore_fire && restore_bank_i && (restore_row_i == 3'(r));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS; r++) begin
      restore_index_q[r] <= restore_acc_i;
    end
    restore_data_q <= restore_data_i;
  end

  // ===========================================================================
  // Multiply-add cells
  // ===========================================================================

  ew_wacc_t [ROWS-1:0][LANES-1:0] acc;
  ew_wacc_t [ROWS-1:0][LANES-1:0] bank;
  ew_wacc_t [ROWS-1:0][LANES-1:0] bank_next;
  ew_wacc_t [ROWS-1:0][LANES-1:0] sum;
  logic     [ROWS-1:0]            merge_add;
  logic                           value_write;
  logic     [ROWS-1:0]            bank_write;

  assign value_write = stage_valid_q[STAGES-1] && !stage_merge_q[STAGES-1];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign merge_add[r]  = merge_seen_q[r] && merge_bank_seen_q[r];
    assign bank_write[r] = stage_valid_q[STAGES-1] && stage_merge_q[STAGES-1] && merge_seen_q[r];

    for (genvar n = 0; n < LANES; n++) begin : g_lane
      ew_out_bank u_bank (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .issue_acc_i   (merge_next_q),
          .bank_shift_i  (merge_bank_shift_q[r]),
          .next_o        (bank_next[r][n]),
          .write_i       (bank_write[r]),
          .write_acc_i   (stage_acc_q[STAGES-1]),
          .write_data_i  (sum[r][n]),
          .restore_i     (restore_bank_we_q[r]),
          .restore_acc_i (restore_index_q[r]),
          .restore_data_i(restore_data_q[n]),
          .read_acc_i    (drain_acc_q),
          .bank_o        (bank[r][n])
      );

      ew_out_mac u_mac (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .read_acc_i    (stage_acc_q[0]),
          .touch_i       (op_touch_q),
          .fresh_i       (op_fresh_q),
          .shift_i       (op_shift_q[r]),
          .p_i           (op_p_q[r]),
          .vis_i         (op_vis_q[r]),
          .v_i           (op_v_q[n]),
          .merge_i       (stage_merge_q[0]),
          .add_i         (merge_add[r]),
          .bank_i        (bank_next[r][n]),
          .write_i       (value_write),
          .write_acc_i   (stage_acc_q[STAGES-1]),
          .sum_o         (sum[r][n]),
          .restore_i     (restore_acc_we_q[r]),
          .restore_acc_i (restore_index_q[r]),
          .restore_data_i(restore_data_q[n]),
          .drain_acc_i   (drain_acc_q),
          .acc_o         (acc[r][n])
      );
    end
  end

  always_comb begin
    drain_o      = '0;
    drain_o.job  = saving_q ? save_job : drain_job_q;
    drain_o.row  = drain_row_q;
    drain_o.acc  = drain_acc_q;
    drain_o.last = saving_q ? (image_last && (save_bank_q || !bank_used_q)) : drain_last;
    if (saving_q) begin
      drain_o.data = save_bank_q ? bank[drain_row_q] : acc[drain_row_q];
    end else begin
      drain_o.data = bank_used_q ? bank[drain_row_q] : acc[drain_row_q];
    end
  end

  assign drain_valid_o = draining_q || saving_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [       1:0] chunk_q;
  logic [STAGES-1:0] value_op;
  logic [STAGES-1:0] merge_op;
  logic [STAGES-1:0] pending_write;
  logic [STAGES-1:0] pending_bank_write;
  logic [STAGES-1:1] pending_merge_read;
  logic [       1:0] merge_issued_q;

  for (genvar s = 0; s < STAGES; s++) begin : g_pending
    assign value_op[s] = stage_valid_q[s] && !stage_merge_q[s];
    assign merge_op[s] = stage_valid_q[s] && stage_merge_q[s];
    assign pending_write[s] = value_op[s] && (stage_acc_q[s] == drain_acc_q);
    assign pending_bank_write[s] = merge_op[s] && (stage_acc_q[s] == drain_acc_q);
  end

  logic shifts_clamped;

  always_comb begin
    shifts_clamped = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      if ((bank_shift_i[r] > CLEAR_SHIFT) || (part_shift_i[r] > CLEAR_SHIFT)) begin
        shifts_clamped = 1'b0;
      end
    end
  end

  for (genvar s = 1; s < STAGES; s++) begin : g_merge_read
    assign pending_merge_read[s] = value_op[s] && (stage_acc_q[s] == stage_acc_q[0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_issued_q <= 2'd3;
    end else if (merge_issue) begin
      merge_issued_q <= merge_next_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
    end else if (susp_req_i && job_stale(cut_new, page_job_next)) begin
      chunk_q <= '0;
    end else if (fire) begin
      chunk_q <= val_i.tok_end ? '0 : chunk_q + 1'b1;
    end
  end

  a_pair_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> (prob_i.job.cmd == val_i.job.cmd) && (prob_i.job.pass == val_i.job.pass)
             && (prob_i.job.lpage == val_i.job.lpage) && (prob_i.tok == val_i.tok));
  a_chunk_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> (val_i.chunk == chunk_q)
             && (val_i.tok_end == (3'(val_i.chunk) == chunks_of(
      val_i.job.dcode
  ) - 3'd1)));
  // Read at the operation register, written two cycles later
  a_revisit_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (value_op[0] && value_op[1]) |-> (stage_acc_q[0] != stage_acc_q[1]));
  a_revisit_2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (value_op[0] && value_op[2]) |-> (stage_acc_q[0] != stage_acc_q[2]));
  a_merge_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_op[0] |-> (pending_merge_read == '0));
  a_merge_before_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && merge_pending_q) |-> !drain_after_q && (acc_index < merge_next_q));
  a_merge_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_issue |-> (merge_next_q == merge_issued_q + 2'd1));
  a_merge_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_end |-> !merge_pending_q);
  a_merge_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_start |-> shifts_clamped);
  a_drain_no_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draining_q |-> !fire);
  a_merge_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge_pending_q && draining_q));
  a_merge_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      merge_pending_q
  ) |-> (merge_next_q == 2'd0));
  a_drain_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (draining_q || saving_q) |-> (pending_write == '0));
  a_bank_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (draining_q || saving_q) |-> (pending_bank_write == '0));
  a_drain_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      draining_q
  ) |-> (drain_row_q == 3'd0) && (drain_acc_q == 2'd0));
  a_drain_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain_valid_o && !drain_ready_i) |=> (drain_valid_o && $stable(
      drain_o
  )));
  a_prob_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (prob_valid_i && !prob_ready_o) |=> prob_valid_i);
  a_val_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (val_valid_i && !val_ready_o) |=> val_valid_i);

  // Suspend and restore
  a_one_suspend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) susp_req_i |-> !cut_q.valid);
  a_marker_after_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((prob_valid_i && prob_i.job.susp) || (val_valid_i && val_i.job.susp)) |-> cut_q.valid);
  a_nothing_after_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fire && cut_q.valid && !val_i.job.high && (val_i.job.cmd == cut_q.cmd))
    |-> !cut_q.kept && same_page(
      cut_q, val_i.job
  ));
  a_save_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    saving_q |-> !draining_q && !merge_pending_q && !restoring_q && !fire);
  a_save_image :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_start |-> save_acc_q || bank_used_q);
  a_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restore_fire |-> (stage_valid_q == '0) && !draining_q && !merge_pending_q && !saving_q);
  a_restore_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((restore_acc_we_q | restore_bank_we_q) != '0)
    |-> !stage_valid_q[STAGES-1] && !merge_pending_q && !draining_q && !saving_q);
  a_clear_after_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cut_clear_i |-> cut_q.valid && !save_due_q && !saving_q);
`endif

endmodule
