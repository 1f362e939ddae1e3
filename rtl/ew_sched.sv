// =============================================================================
// ew_sched.sv
// Job scheduler, passes and page jobs
// =============================================================================

module ew_sched
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG    = EW_CFG_DEFAULT,
    parameter type     cmd_t  = ew_cmd_t,
    parameter type     pass_t = ew_pass_t,
    parameter type     job_t  = ew_job_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    // The tag and append source fields are not needed here, and the command check
    // has already put the default partition size into the descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t        cmd_i,
    input  logic [15:0] part_default_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic  pass_valid_o,
    input  logic  pass_ready_i,
    output pass_t pass_o,

    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,

    input logic [(1<<EW_CMD_W)-1:0] abort_i,
    input logic [(1<<EW_CMD_W)-1:0] app_abort_i,

    // Starvation limits from the CSRs
    input logic [31:0] starve_limit_i,
    input logic [15:0] starve_pages_i,

    // Suspend handshake with the output array and the suspend store
    output logic                   susp_req_o,
    output logic    [EW_CMD_W-1:0] susp_cmd_o,
    input  ew_cut_t                cut_i,
    output logic                   cut_clear_o,
    input  logic                   marker_done_i,
    input  logic                   marker_fail_i,
    input  logic                   page_done_i,
    // Only the slot, class and last-page flag of a finished page are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                   page_done_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   save_done_i,
    input  logic    [         1:0] save_slot_i,
    input  logic                   save_bank_i,
    input  logic    [         1:0] save_bank_slot_i,

    // First key burst of an accepted high command
    output logic      hoist_valid_o,
    input  logic      hoist_ready_i,
    output ew_hoist_t hoist_o,

    // Statistics events
    output logic stat_preempt_o,
    output logic stat_resume_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int ROWS_W = 7;  // G x T, at most 64
  localparam int STEP_W = 4;  // row steps left before the next pass
  localparam int INLINE_W = 3;  // jobs of the pass so far, saturates at 4
  localparam int WSTART_W = 34;  // L - T - W + 1, signed
  localparam int QSTEP_W = 13;  // 8 rows x 2D bytes
  localparam int PAGE_CMP_W = EW_LPAGE_W + 1;
  localparam int PART_W = 16;

  localparam logic [EW_LEN_W-1:0] WINDOW_MAX = EW_LEN_W'(1 << 17);
  localparam logic [ROWS_W-1:0] PASS_ROWS = ROWS_W'(CFG.rows);
  localparam logic [STEP_W-1:0] PASS_STEPS = STEP_W'(CFG.rows);
  localparam logic [INLINE_W-1:0] INLINE_N = INLINE_W'(4);
  localparam logic [EW_ADDR_W-1:0] LSE_STEP = EW_ADDR_W'(4 * CFG.rows);
  localparam logic [QSTEP_W-1:0] QSTEP_BASE = QSTEP_W'(128 * CFG.rows);

  typedef enum logic {
    SCHED_IDLE = 1'b0,
    SCHED_RUN  = 1'b1
  } sched_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  logic                                 run_q;
  sched_state_e                         state_q;
  logic                                 aborted_q;
  logic                                 pass_open_q;
  logic                                 cmd_first_q;
  logic                                 part_first_q;
  logic          [    STEP_W-1:0]       step_q;
  logic          [  INLINE_W-1:0]       inline_q;
  logic          [EW_LPAGE_W-1:0]       lpage_q;
  logic          [ EW_PASS_W-1:0]       pass_q;
  logic          [EW_LPAGE_W-1:0]       part_q;
  logic          [    PART_W-1:0]       part_page_q;
  logic          [    ROWS_W-1:0]       rows_left_q;
  logic          [           2:0]       tok_q;
  logic          [           2:0]       head_q;

  // Command fields
  logic          [  EW_CMD_W-1:0]       slot_q;
  logic                                 high_q;
  logic          [           1:0]       dcode_q;
  logic                                 fp8_q;
  logic          [           3:0]       groups_q;
  logic          [           3:0]       tokens_q;
  logic          [  EW_LEN_W-1:0]       len_q;
  ew_mask_mode_e                        mask_mode_q;
  logic                                 window_en_q;
  logic          [  EW_LEN_W-1:0]       window_q;
  logic          [           7:0][ 7:0] tree_q;
  logic          [          31:0]       scale_c_q;
  logic          [           3:0][31:0] inline_page_q;
  logic          [ EW_ADDR_W-1:0]       bt_base_q;
  logic          [ EW_ADDR_W-1:0]       k_base_q;
  logic          [ EW_ADDR_W-1:0]       v_base_q;
  logic          [ EW_ADDR_W-1:0]       scale_base_q;
  logic          [           5:0]       page_shift_q;
  logic          [           5:0]       scale_shift_q;
  logic          [   QSTEP_W-1:0]       qstep_q;
  logic          [    PART_W-1:0]       part_size_q;

  // Derived page bounds
  logic          [EW_LPAGE_W-1:0]       first_page_q;
  logic          [EW_LPAGE_W-1:0]       last_page_q;
  logic          [           3:0]       tok_last_q;
  logic                                 win_on_q;
  logic          [PAGE_CMP_W-1:0]       win_page_q;
  logic          [           3:0]       win_tok_q;

  // Appended positions L - T to L - 1
  logic                                 app_on_q;
  logic          [EW_LPAGE_W-1:0]       app_page_q;
  logic          [           3:0]       app_tok_q;
  logic          [           2:0]       app_row_q;

  // Per-pass addresses
  logic          [ EW_ADDR_W-1:0]       q_addr_q;
  logic          [ EW_ADDR_W-1:0]       o_addr_q;
  logic          [ EW_ADDR_W-1:0]       lse_addr_q;

  // ===========================================================================
  // Command acceptance
  // ===========================================================================

  // A high command waits in the pending register until the active context is
  // free. A resumed task is reloaded from its own saved command.
  logic                                 high_wait_q;
  logic                                 high_aborted_q;
  logic                                 high_abort;
  cmd_t                                 high_cmd_q;
  logic                                 task_live_q;
  logic                                 task_aborted_q;
  cmd_t                                 task_cmd_q;
  logic                                 susp_q;
  logic                                 susp_busy_q;
  logic                                 marker_pend_q;
  logic                                 guard_q;
  logic          [          15:0]       guard_emit_q;
  logic                                 starved;
  logic          [          15:0]       starve_pages;

  logic                                 high_ready;
  logic                                 normal_ready;
  logic                                 high_take;
  logic                                 normal_take;
  logic                                 high_load;
  logic                                 resume_load;
  logic                                 susp_go;
  logic                                 resume_due;
  logic                                 load;
  cmd_t                                 ld_cmd;

  logic          [  EW_LEN_W-1:0]       len_in;
  logic          [  EW_LEN_W-2:0]       len_in_m1;
  logic signed   [  WSTART_W-1:0]       win_start;
  logic                                 first_over;
  logic          [    ROWS_W-1:0]       rows_total;
  logic          [  WSTART_W-1:0]       len_wide;
  logic          [  WSTART_W-1:0]       tokens_wide;
  logic          [  WSTART_W-1:0]       window_wide;
  logic                                 window_over;
  logic          [  EW_LEN_W-1:0]       window_clamp;
  logic          [EW_LPAGE_W-1:0]       first_in;
  logic          [  EW_LEN_W-2:0]       app_pos;

  assign high_ready = run_q && !high_wait_q && (!hoist_valid_o || hoist_ready_i);
  assign normal_ready = run_q && (state_q == SCHED_IDLE) && !high_wait_q && !susp_q && !susp_busy_q
                   && !marker_pend_q;

  assign cmd_ready_o = cmd_i.high ? high_ready : normal_ready;
  assign high_take = cmd_valid_i && cmd_i.high && high_ready;
  assign normal_take = cmd_valid_i && !cmd_i.high && normal_ready;

  // Suspend the running task for a pending high command
  assign susp_go = high_wait_q && task_live_q && !task_aborted_q && !susp_q && !susp_busy_q
                && !guard_q && !marker_pend_q;

  assign resume_due = susp_q && !susp_busy_q && !marker_pend_q && (state_q == SCHED_IDLE)
                   && (starved || (!high_wait_q && !(cmd_valid_i && cmd_i.high)));
  assign resume_load = resume_due && !normal_take;
  assign high_load = high_wait_q && (state_q == SCHED_IDLE) && !marker_pend_q && !susp_go
                && !resume_due;

  // The append writer starts at the acceptance, so a high command that waits
  // here can already have failed. It then ends at its first job.
  assign high_abort = high_wait_q && (high_aborted_q || abort_i[high_cmd_q.slot]
                                      || app_abort_i[high_cmd_q.slot]);
  assign load = normal_take || high_load || resume_load;

  always_comb begin
    if (resume_load) begin
      ld_cmd = task_cmd_q;
    end else if (high_load) begin
      ld_cmd = high_cmd_q;
    end else begin
      ld_cmd = cmd_i;
    end
  end

  assign len_in = ld_cmd.desc.len[EW_LEN_W-1:0];
  assign len_in_m1 = len_in[EW_LEN_W-2:0] - 1'b1;

  // First position any row can see under the window
  assign len_wide = WSTART_W'(len_in);
  assign tokens_wide = WSTART_W'(ld_cmd.desc.tokens);
  assign window_wide = WSTART_W'(ld_cmd.desc.window);
  assign win_start = $signed(len_wide - tokens_wide - window_wide + WSTART_W'(1));

  assign first_over = {ld_cmd.desc.first_page, 4'h0} >= {2'b00, len_in};
  assign rows_total = ROWS_W'(ld_cmd.desc.groups * ld_cmd.desc.tokens);
  assign window_over = ld_cmd.desc.window > 32'(WINDOW_MAX);
  assign window_clamp = window_over ? WINDOW_MAX : ld_cmd.desc.window[EW_LEN_W-1:0];
  assign first_in = first_over ? len_in_m1[EW_LPAGE_W+3:4] : ld_cmd.desc.first_page[EW_LPAGE_W-1:0];
  assign app_pos = len_in[EW_LEN_W-2:0] - (EW_LEN_W - 1)'(ld_cmd.desc.tokens);

  always_ff @(posedge clk_i) begin
    if (load) begin
      slot_q        <= ld_cmd.slot;
      high_q        <= ld_cmd.high;
      dcode_q       <= ld_cmd.desc.dcode;
      fp8_q         <= ld_cmd.desc.fp8;
      groups_q      <= ld_cmd.desc.groups;
      tokens_q      <= ld_cmd.desc.tokens;
      len_q         <= len_in;
      mask_mode_q   <= ld_cmd.desc.mask_mode;
      window_en_q   <= ld_cmd.desc.window_en;
      window_q      <= window_clamp;
      tree_q        <= ld_cmd.desc.tree;
      scale_c_q     <= ld_cmd.desc.scale_c;
      inline_page_q <= ld_cmd.desc.inline_page;
      bt_base_q     <= ld_cmd.desc.bt_base;
      k_base_q      <= ld_cmd.desc.k_base;
      v_base_q      <= ld_cmd.desc.v_base;
      scale_base_q  <= ld_cmd.desc.scale_base;
      page_shift_q  <= ld_cmd.desc.page_shift;
      scale_shift_q <= ld_cmd.desc.scale_shift;
      qstep_q       <= QSTEP_BASE << ld_cmd.desc.dcode;
      part_size_q   <= ld_cmd.desc.part_pages;
      last_page_q   <= len_in_m1[EW_LPAGE_W+3:4];
      tok_last_q    <= len_in_m1[3:0];
      first_page_q  <= first_in;
      win_on_q      <= ld_cmd.desc.window_en && (win_start > 0);
      win_page_q    <= win_start[PAGE_CMP_W+3:4];
      win_tok_q     <= win_start[3:0];
      app_on_q      <= CFG.append_en && ld_cmd.desc.append;
      app_page_q    <= app_pos[EW_LPAGE_W+3:4];
      app_tok_q     <= app_pos[3:0];
      app_row_q     <= 3'(5'd16 - 5'(app_pos[3:0]));
    end
    if (high_take) begin
      high_cmd_q <= cmd_i;
    end
    if (normal_take) begin
      task_cmd_q <= cmd_i;
    end
  end

  // ===========================================================================
  // Resume point
  // ===========================================================================

  // The slot and valid bit of the held cut are known from the suspend itself
  /* verilator lint_off UNUSEDSIGNAL */
  ew_cut_t                  cut_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     seek_q;
  logic                     seek_pos_q;
  logic                     resume_q;
  logic    [ EW_PASS_W-1:0] seek_pass;
  logic    [EW_LPAGE_W-1:0] seek_page;
  logic    [EW_LPAGE_W-1:0] part_prod_q;
  logic    [EW_LPAGE_W-1:0] seek_part_page;
  logic    [EW_LPAGE_W-1:0] seek_index;
  logic                     seek_fresh;
  logic                     seek_skip;

  // The cut is stable for the whole suspension, so the partition start of the
  // cut page is formed long before it is needed.
  always_ff @(posedge clk_i) begin
    part_prod_q <= EW_LPAGE_W'(cut_q.part * task_cmd_q.desc.part_pages);
  end

  assign seek_fresh = cut_q.none || cut_q.pass_last;
  assign seek_pass = cut_q.none ? '0 : cut_q.pass_last ? cut_q.pass + 1'b1 : cut_q.pass;
  assign seek_page = seek_fresh ? first_page_q : cut_q.lpage + 1'b1;
  assign seek_index = seek_page - first_page_q;
  assign seek_part_page = seek_index - part_prod_q;
  assign seek_skip = seek_q && (pass_q != seek_pass) && (step_q == '0);

  // ===========================================================================
  // Pass and job sequencing
  // ===========================================================================

  logic       pass_start;
  logic       job_emit;
  logic       marker_emit;
  logic       pass_end;
  logic       cmd_end;
  logic       last_pass;
  logic [3:0] pass_rows;
  logic       part_end;
  logic       use_inline;
  logic       step_head_wrap;
  logic       guard_hold;

  assign last_pass = (rows_left_q <= PASS_ROWS);
  assign pass_rows = last_pass ? rows_left_q[3:0] : PASS_ROWS[3:0];

  // A written 0 is taken as 1, so a starved task always completes a page
  assign starve_pages = (starve_pages_i == '0) ? 16'd1 : starve_pages_i;

  // A starved task stops after its guaranteed pages while a high command waits
  assign guard_hold = guard_q && high_wait_q && !aborted_q && !high_q
                   && (guard_emit_q >= starve_pages);

  assign marker_emit = marker_pend_q && (!job_valid_o || job_ready_i);
  assign pass_start = (state_q == SCHED_RUN) && !seek_q && !pass_open_q && (step_q == '0)
                   && !guard_hold && !marker_pend_q && !susp_go
                   && (!pass_valid_o || pass_ready_i);
  assign job_emit   = (state_q == SCHED_RUN) && !seek_q && (pass_open_q || pass_start)
                   && !guard_hold && !marker_pend_q && !susp_go
                   && (!job_valid_o || job_ready_i);

  // An abort ends the current pass at the next job, and that job ends the command
  assign pass_end = (lpage_q == last_page_q) || aborted_q;
  assign cmd_end = pass_end && (last_pass || aborted_q);

  // Partitions of P pages counted from the pass's first page. P = 0 leaves the
  // pass whole.
  assign part_end = pass_end || ((part_size_q != '0) && (part_page_q == part_size_q - 1'b1));
  assign use_inline = (inline_q < INLINE_N) && !aborted_q;

  assign step_head_wrap = ({1'b0, head_q} + 4'd1) == groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      state_q      <= SCHED_IDLE;
      aborted_q    <= 1'b0;
      pass_open_q  <= 1'b0;
      cmd_first_q  <= 1'b0;
      part_first_q <= 1'b0;
      step_q       <= '0;
      inline_q     <= '0;
      lpage_q      <= '0;
      pass_q       <= '0;
      part_q       <= '0;
      part_page_q  <= '0;
      rows_left_q  <= '0;
      tok_q        <= '0;
      head_q       <= '0;
      seek_q       <= 1'b0;
      seek_pos_q   <= 1'b0;
      resume_q     <= 1'b0;
    end else begin
      run_q <= 1'b1;

      // Command start, or reload of the suspended task
      if (load) begin
        state_q      <= SCHED_RUN;
        aborted_q    <= (resume_load && task_aborted_q) || (high_load && high_abort);
        pass_open_q  <= 1'b0;
        cmd_first_q  <= !resume_load;
        part_first_q <= 1'b1;
        step_q       <= '0;
        inline_q     <= '0;
        lpage_q      <= first_in;
        pass_q       <= '0;
        part_q       <= '0;
        part_page_q  <= '0;
        rows_left_q  <= rows_total;
        tok_q        <= '0;
        head_q       <= '0;
        seek_q       <= resume_load;
        seek_pos_q   <= 1'b0;
        resume_q     <= resume_load;
      end

      if ((state_q == SCHED_RUN) && (abort_i[slot_q] || app_abort_i[slot_q])) begin
        aborted_q <= 1'b1;
      end

      // Row counters step one row a cycle toward the next pass
      if (pass_start || seek_skip) begin
        step_q <= PASS_STEPS;
      end else if ((step_q != '0) && !load) begin
        step_q <= step_q - 1'b1;
        if (step_head_wrap) begin
          head_q <= '0;
          tok_q  <= tok_q + 1'b1;
        end else begin
          head_q <= head_q + 1'b1;
        end
      end

      // Resume point, then whole passes skipped up to it
      if (seek_q && !load) begin
        if (!seek_pos_q) begin
          seek_pos_q <= 1'b1;
          lpage_q <= seek_page;
          part_q       <= (seek_fresh || !cut_q.part_last) ? (seek_fresh ? '0 : cut_q.part)
                                                          : cut_q.part + 1'b1;
          part_page_q <= (seek_fresh || cut_q.part_last) ? '0 : PART_W'(seek_part_page);
          part_first_q <= seek_fresh || cut_q.part_last || (seek_part_page == '0);
          inline_q <= (seek_index >= EW_LPAGE_W'(INLINE_N)) ? INLINE_N : INLINE_W'(seek_index);
        end
        if (seek_skip) begin
          pass_q      <= pass_q + 1'b1;
          rows_left_q <= rows_left_q - PASS_ROWS;
        end else if (seek_pos_q && (pass_q == seek_pass) && (step_q == '0)) begin
          seek_q <= 1'b0;
        end
      end

      if (pass_start) begin
        pass_open_q <= 1'b1;
      end

      if (job_emit) begin
        cmd_first_q <= 1'b0;
        resume_q    <= 1'b0;
        if (pass_end) begin
          pass_open_q  <= 1'b0;
          part_first_q <= 1'b1;
          inline_q     <= '0;
          lpage_q      <= first_page_q;
          pass_q       <= pass_q + 1'b1;
          part_q       <= '0;
          part_page_q  <= '0;
          rows_left_q  <= rows_left_q - PASS_ROWS;
          if (cmd_end) begin
            state_q <= SCHED_IDLE;
          end
        end else begin
          part_first_q <= part_end;
          lpage_q      <= lpage_q + 1'b1;
          if (part_end) begin
            part_q      <= part_q + 1'b1;
            part_page_q <= '0;
          end else begin
            part_page_q <= part_page_q + 1'b1;
          end
          if (inline_q != INLINE_N) begin
            inline_q <= inline_q + 1'b1;
          end
        end
      end

      // The suspended task leaves the active context at once
      if (susp_go && !high_q) begin
        state_q <= SCHED_IDLE;
        seek_q  <= 1'b0;
      end
    end
  end

  // Per-pass addresses
  always_ff @(posedge clk_i) begin
    if (load) begin
      q_addr_q   <= ld_cmd.desc.q_addr;
      o_addr_q   <= ld_cmd.desc.o_addr;
      lse_addr_q <= ld_cmd.desc.lse_addr;
    end else if ((job_emit && pass_end) || seek_skip) begin
      q_addr_q   <= q_addr_q + EW_ADDR_W'(qstep_q);
      o_addr_q   <= o_addr_q + EW_ADDR_W'(qstep_q);
      lse_addr_q <= lse_addr_q + LSE_STEP;
    end
  end

  // ===========================================================================
  // Suspend and resume
  // ===========================================================================

  logic                     cut_got_q;
  logic                     marker_seen_q;
  logic                     save_seen_q;
  logic                     save_need;
  logic                     clear_go;
  logic                     task_page_done;
  logic [              1:0] susp_slot_q;
  logic                     susp_bank_q;
  logic [              1:0] susp_bank_slot_q;
  logic                     starve_on_q;
  logic [             31:0] starve_cnt_q;
  logic [             15:0] pages_q;
  logic                     pages_met;
  logic                     starve_clear;
  logic [    EW_PASS_W-1:0] marker_pass_q;
  logic                     marker_last_q;
  logic [    EW_PASS_W-1:0] task_pass_q;

  // A page abort between the suspend request and the marker's arrival may come
  // from a page after the cut, which is read again after the resume. It is
  // dropped here, and the output array reports at the marker whether a page
  // up to the cut failed.
  logic [(1<<EW_CMD_W)-1:0] task_abort;

  assign task_abort = (susp_go || (susp_busy_q && !marker_seen_q)) ? '0 : abort_i;

  assign save_need = !(cut_q.none || cut_q.kept || cut_q.pass_last || cut_q.cmd_last);
  assign clear_go = susp_busy_q && cut_got_q && marker_seen_q && (save_seen_q || !save_need);
  assign task_page_done = page_done_i && !page_done_job_i.high
                       && (page_done_job_i.cmd == task_cmd_q.slot) && task_live_q;
  assign starved = starve_on_q && (starve_cnt_q > starve_limit_i);
  assign pages_met = pages_q >= starve_pages;
  assign starve_clear = starve_on_q && !susp_q && pages_met && !resume_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_wait_q      <= 1'b0;
      high_aborted_q   <= 1'b0;
      task_live_q      <= 1'b0;
      task_aborted_q   <= 1'b0;
      susp_q           <= 1'b0;
      susp_busy_q      <= 1'b0;
      marker_pend_q    <= 1'b0;
      guard_q          <= 1'b0;
      guard_emit_q     <= '0;
      cut_got_q        <= 1'b0;
      marker_seen_q    <= 1'b0;
      save_seen_q      <= 1'b0;
      cut_q            <= '0;
      susp_slot_q      <= '0;
      susp_bank_q      <= 1'b0;
      susp_bank_slot_q <= '0;
      starve_on_q      <= 1'b0;
      starve_cnt_q     <= '0;
      pages_q          <= '0;
      marker_pass_q    <= '0;
      marker_last_q    <= 1'b0;
      task_pass_q      <= '0;
      susp_req_o       <= 1'b0;
      susp_cmd_o       <= '0;
      cut_clear_o      <= 1'b0;
      stat_preempt_o   <= 1'b0;
      stat_resume_o    <= 1'b0;
    end else begin
      susp_req_o     <= susp_go;
      cut_clear_o    <= clear_go;
      stat_preempt_o <= susp_go;
      stat_resume_o  <= resume_load;

      // Pending high command
      if (high_take) begin
        high_wait_q    <= 1'b1;
        high_aborted_q <= 1'b0;
      end else if (high_load) begin
        high_wait_q    <= 1'b0;
        high_aborted_q <= 1'b0;
      end else begin
        high_aborted_q <= high_abort;
      end

      // Running task
      if (job_emit && !high_q) begin
        task_pass_q <= pass_q;
      end
      if (task_live_q && (task_abort[task_cmd_q.slot] || app_abort_i[task_cmd_q.slot])) begin
        task_aborted_q <= 1'b1;
      end
      if (susp_busy_q && marker_done_i && marker_fail_i) begin
        task_aborted_q <= 1'b1;
      end
      if (task_page_done && page_done_job_i.cmd_last) begin
        task_live_q <= 1'b0;
      end

      // Suspend request and marker
      if (susp_go) begin
        susp_q        <= 1'b1;
        susp_busy_q   <= 1'b1;
        marker_pend_q <= 1'b1;
        cut_got_q     <= 1'b0;
        marker_seen_q <= 1'b0;
        save_seen_q   <= 1'b0;
        susp_cmd_o    <= task_cmd_q.slot;
        if (!starve_on_q || starve_clear) begin
          starve_on_q  <= 1'b1;
          starve_cnt_q <= '0;
        end
        marker_pass_q <= (!high_q && pass_open_q) ? pass_q : task_pass_q;
        marker_last_q <= !high_q && pass_open_q && !seek_q;
      end
      if (marker_emit) begin
        marker_pend_q <= 1'b0;
      end

      // Cut, marker and save reports
      if (susp_busy_q && cut_i.valid && !cut_got_q) begin
        cut_got_q <= 1'b1;
        cut_q     <= cut_i;
      end
      if (susp_busy_q && marker_done_i) begin
        marker_seen_q <= 1'b1;
      end
      if (susp_busy_q && save_done_i) begin
        save_seen_q      <= 1'b1;
        susp_slot_q      <= save_slot_i;
        susp_bank_q      <= save_bank_i;
        susp_bank_slot_q <= save_bank_slot_i;
      end
      if (clear_go) begin
        susp_busy_q <= 1'b0;
        // The output array forgets a command's last page once it finishes, so a
        // task that ended just before its cut was fixed is cut as none and ends here
        if (cut_q.cmd_last || !task_live_q) begin
          susp_q <= 1'b0;
        end
        if (cut_q.none || cut_q.pass_last) begin
          susp_bank_q <= 1'b0;
        end
      end

      // A task whose timer has run out, at its resume or while it runs, keeps
      // its guaranteed pages before it can be suspended again.
      if (resume_load) begin
        susp_q       <= 1'b0;
        guard_q      <= starved;
        guard_emit_q <= '0;
        pages_q      <= '0;
      end else begin
        if (starved && !susp_q && task_live_q) begin
          guard_q <= 1'b1;
        end else if (!starve_on_q) begin
          guard_q <= 1'b0;
        end
        if (job_emit && !high_q && guard_q && (guard_emit_q != '1)) begin
          guard_emit_q <= guard_emit_q + 1'b1;
        end
      end
      if (task_page_done && !susp_q && (pages_q != '1)) begin
        pages_q <= pages_q + 1'b1;
      end
      if (starve_clear && !susp_go) begin
        starve_on_q <= 1'b0;
        guard_q     <= 1'b0;
      end else if (starve_on_q && (starve_cnt_q != '1)) begin
        starve_cnt_q <= starve_cnt_q + 1'b1;
      end
      if (task_page_done && page_done_job_i.cmd_last) begin
        starve_on_q <= 1'b0;
        guard_q     <= 1'b0;
      end

      // A new normal command replaces the task record, whatever else happens
      if (normal_take) begin
        task_live_q    <= 1'b1;
        task_aborted_q <= 1'b0;
        guard_q        <= 1'b0;
        starve_on_q    <= 1'b0;
        starve_cnt_q   <= '0;
        pages_q        <= '0;
        susp_bank_q    <= 1'b0;
        task_pass_q    <= '0;
      end
    end
  end

  // ===========================================================================
  // First key request
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hoist_valid_o <= 1'b0;
    end else if (high_take) begin
      hoist_valid_o <= 1'b1;
    end else if (hoist_ready_i) begin
      hoist_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (high_take) begin
      hoist_o.cmd <= cmd_i.slot;
      hoist_o.addr <= cmd_i.desc.k_base
                    + (EW_ADDR_W'(cmd_i.desc.inline_page[0]) << cmd_i.desc.page_shift);
    end
  end

  // ===========================================================================
  // Pass request
  // ===========================================================================

  pass_t pass_d;

  always_comb begin
    pass_d           = '0;
    pass_d.cmd       = slot_q;
    pass_d.pass      = pass_q;
    pass_d.rows      = pass_rows;
    pass_d.tok0      = tok_q;
    pass_d.head0     = head_q;
    pass_d.groups    = groups_q;
    pass_d.tokens    = tokens_q;
    pass_d.dcode     = dcode_q;
    pass_d.len       = len_q;
    pass_d.mask_mode = mask_mode_q;
    pass_d.window_en = window_en_q;
    pass_d.window    = window_q;
    pass_d.tree      = tree_q;
    pass_d.scale_c   = scale_c_q;
    pass_d.q_addr    = q_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_o <= 1'b0;
    end else if (pass_start) begin
      pass_valid_o <= 1'b1;
    end else if (pass_ready_i) begin
      pass_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_start) begin
      pass_o <= pass_d;
    end
  end

  // ===========================================================================
  // Page job
  // ===========================================================================

  job_t job_d;

  always_comb begin
    job_d                = '0;
    job_d.cmd            = slot_q;
    job_d.pass           = pass_q;
    job_d.part           = part_q;
    job_d.lpage          = lpage_q;
    job_d.lpage_end      = last_page_q;
    job_d.ppage          = use_inline ? inline_page_q[inline_q[1:0]] : '0;
    job_d.ppage_ok       = use_inline;
    job_d.tok_lo         = (win_on_q && (win_page_q == PAGE_CMP_W'(lpage_q))) ? win_tok_q : 4'd0;
    job_d.tok_hi         = (lpage_q == last_page_q) ? tok_last_q : 4'd15;
    job_d.cmd_first      = cmd_first_q;
    job_d.part_first     = part_first_q;
    job_d.part_last      = part_end;
    job_d.pass_last      = pass_end;
    job_d.cmd_last       = cmd_end;
    job_d.high           = high_q;
    job_d.dcode          = dcode_q;
    job_d.fp8            = fp8_q;
    job_d.rows           = pass_rows;
    job_d.bt_base        = bt_base_q;
    job_d.k_base         = k_base_q;
    job_d.v_base         = v_base_q;
    job_d.scale_base     = scale_base_q;
    job_d.page_shift     = page_shift_q;
    job_d.scale_shift    = scale_shift_q;
    job_d.o_addr         = o_addr_q;
    job_d.lse_addr       = lse_addr_q;
    job_d.err            = EW_ST_OK;
    job_d.err_detail     = '0;
    job_d.resume         = resume_q;
    job_d.susp_slot      = resume_q ? susp_slot_q : 2'd0;
    job_d.susp_bank      = resume_q && susp_bank_q;
    job_d.susp_bank_slot = resume_q ? susp_bank_slot_q : 2'd0;

    // The walker and the fetch engine forget a suspended task's aborts, so an
    // aborted resume carries its own error to stop translation and reads. A
    // command that failed while queued does the same.
    if ((resume_q || cmd_first_q) && aborted_q) begin
      job_d.err = EW_ST_RDERR;
    end

    // Tail pages of an append
    if (app_on_q && (lpage_q >= app_page_q)) begin
      job_d.app_here = 1'b1;
      job_d.app_tok  = (lpage_q == app_page_q) ? app_tok_q : 4'd0;
      job_d.app_row  = (lpage_q == app_page_q) ? 3'd0 : app_row_q;
    end

    // The marker keeps the task's identity and carries no page. A high command
    // loaded while the task was guarded can still be in the sequencer.
    if (marker_pend_q) begin
      job_d.cmd            = task_cmd_q.slot;
      job_d.pass           = marker_pass_q;
      job_d.ppage          = '0;
      job_d.ppage_ok       = 1'b0;
      job_d.cmd_first      = 1'b0;
      job_d.part_first     = 1'b0;
      job_d.part_last      = 1'b0;
      job_d.pass_last      = marker_last_q;
      job_d.cmd_last       = 1'b0;
      job_d.high           = 1'b0;
      job_d.err            = EW_ST_OK;
      job_d.susp           = 1'b1;
      job_d.resume         = 1'b0;
      job_d.susp_slot      = '0;
      job_d.susp_bank      = 1'b0;
      job_d.susp_bank_slot = '0;
      job_d.app_here       = 1'b0;
      job_d.app_tok        = '0;
      job_d.app_row        = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_o <= 1'b0;
    end else if (job_emit || marker_emit) begin
      job_valid_o <= 1'b1;
    end else if (job_ready_i) begin
      job_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_emit || marker_emit) begin
      job_o <= job_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_job_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_valid_o && !job_ready_i) |=> (job_valid_o && $stable(job_o)));
  a_pass_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pass_valid_o && !pass_ready_i) |=> (pass_valid_o && $stable(pass_o)));
  a_hoist_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hoist_valid_o && !hoist_ready_i) |=> (hoist_valid_o && $stable(hoist_o)));
  a_load_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> (state_q == SCHED_IDLE));
  a_load_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({normal_take, high_load, resume_load}));
  a_job_in_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_emit |-> (pass_open_q || pass_start));
  a_page_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SCHED_RUN && !seek_q) |-> (lpage_q <= last_page_q));
  a_rows_left : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SCHED_RUN) |-> (rows_left_q != '0));
  a_inline_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    inline_q <= INLINE_N);
  a_part_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state_q == SCHED_RUN) && !seek_q && (part_size_q != '0)) |-> (part_page_q < part_size_q));
  a_part_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SCHED_RUN && !seek_q) |-> (part_first_q == (part_page_q == '0)));

  // Appended tokens lie below L and take at most eight append rows
  a_app_tokens : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_valid_o && job_o.app_here) |->
    (!job_o.susp && (job_o.app_tok <= job_o.tok_hi)
     && ((4'(job_o.app_row) + job_o.tok_hi - job_o.app_tok) < 4'd8)));

  // One suspend at a time, and a marker exactly once per suspend
  a_susp_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
    susp_go |-> !susp_q && !susp_busy_q && !marker_pend_q);
  a_marker_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    marker_emit |=> !marker_pend_q);
  a_marker_after_req : assert property (@(posedge clk_i) disable iff (!rst_ni)
    susp_req_o |-> marker_pend_q);
  a_marker_before_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_go |-> !marker_pend_q);

  // No normal job between the request and the cut clear, except the marker
  a_no_normal_job : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_emit && susp_busy_q) |-> high_q);
  a_marker_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    marker_emit |-> !job_emit);

  // Resume only after the cut is cleared, with nothing left to save
  a_resume_cleared : assert property (@(posedge clk_i) disable iff (!rst_ni)
    resume_load |-> !susp_busy_q && susp_q && !cut_q.cmd_last);
  a_resume_job : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_emit && resume_q) |-> !high_q && !cmd_first_q && !susp_busy_q);
  a_clear_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cut_clear_o |-> !susp_busy_q);

  // A task resumed by its timer completes a page before its next suspend
  logic starved_resume_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_resume_q <= 1'b0;
    end else if (resume_load) begin
      starved_resume_q <= starved;
    end else if (susp_go || normal_take) begin
      starved_resume_q <= 1'b0;
    end
  end
  a_starved_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (susp_go && starved_resume_q) |-> (pages_q != '0));
`endif
  // verilog_format: on

endmodule
