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
    // The tag and append fields are not needed here, and the command check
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

    input logic [(1<<EW_CMD_W)-1:0] abort_i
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

  // Per-pass addresses
  logic          [ EW_ADDR_W-1:0]       q_addr_q;
  logic          [ EW_ADDR_W-1:0]       o_addr_q;
  logic          [ EW_ADDR_W-1:0]       lse_addr_q;

  // ===========================================================================
  // Command acceptance
  // ===========================================================================

  logic                                 cmd_take;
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

  assign cmd_ready_o = run_q && (state_q == SCHED_IDLE);
  assign cmd_take = cmd_valid_i && cmd_ready_o;

  assign len_in = cmd_i.desc.len[EW_LEN_W-1:0];
  assign len_in_m1 = len_in[EW_LEN_W-2:0] - 1'b1;

  // First position any row can see under the window
  assign len_wide = WSTART_W'(len_in);
  assign tokens_wide = WSTART_W'(cmd_i.desc.tokens);
  assign window_wide = WSTART_W'(cmd_i.desc.window);
  assign win_start = $signed(len_wide - tokens_wide - window_wide + WSTART_W'(1));

  assign first_over = {cmd_i.desc.first_page, 4'h0} >= {2'b00, len_in};
  assign rows_total = ROWS_W'(cmd_i.desc.groups * cmd_i.desc.tokens);
  assign window_over = cmd_i.desc.window > 32'(WINDOW_MAX);
  assign window_clamp = window_over ? WINDOW_MAX : cmd_i.desc.window[EW_LEN_W-1:0];
  assign first_in = first_over ? len_in_m1[EW_LPAGE_W+3:4] : cmd_i.desc.first_page[EW_LPAGE_W-1:0];

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      slot_q        <= cmd_i.slot;
      high_q        <= cmd_i.high;
      dcode_q       <= cmd_i.desc.dcode;
      fp8_q         <= cmd_i.desc.fp8;
      groups_q      <= cmd_i.desc.groups;
      tokens_q      <= cmd_i.desc.tokens;
      len_q         <= len_in;
      mask_mode_q   <= cmd_i.desc.mask_mode;
      window_en_q   <= cmd_i.desc.window_en;
      window_q      <= window_clamp;
      tree_q        <= cmd_i.desc.tree;
      scale_c_q     <= cmd_i.desc.scale_c;
      inline_page_q <= cmd_i.desc.inline_page;
      bt_base_q     <= cmd_i.desc.bt_base;
      k_base_q      <= cmd_i.desc.k_base;
      v_base_q      <= cmd_i.desc.v_base;
      scale_base_q  <= cmd_i.desc.scale_base;
      page_shift_q  <= cmd_i.desc.page_shift;
      scale_shift_q <= cmd_i.desc.scale_shift;
      qstep_q       <= QSTEP_BASE << cmd_i.desc.dcode;
      part_size_q   <= cmd_i.desc.part_pages;
      last_page_q   <= len_in_m1[EW_LPAGE_W+3:4];
      tok_last_q    <= len_in_m1[3:0];
      first_page_q  <= first_in;
      win_on_q      <= cmd_i.desc.window_en && (win_start > 0);
      win_page_q    <= win_start[PAGE_CMP_W+3:4];
      win_tok_q     <= win_start[3:0];
    end
  end

  // ===========================================================================
  // Pass and job sequencing
  // ===========================================================================

  logic       pass_start;
  logic       job_emit;
  logic       pass_end;
  logic       cmd_end;
  logic       last_pass;
  logic [3:0] pass_rows;
  logic       part_end;
  logic       use_inline;
  logic       step_head_wrap;

  assign last_pass = (rows_left_q <= PASS_ROWS);
  assign pass_rows = last_pass ? rows_left_q[3:0] : PASS_ROWS[3:0];

  assign pass_start = (state_q == SCHED_RUN) && !pass_open_q && (step_q == '0)
                   && (!pass_valid_o || pass_ready_i);
  assign job_emit   = (state_q == SCHED_RUN) && (pass_open_q || pass_start)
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
    end else begin
      run_q <= 1'b1;

      // Command start
      if (cmd_take) begin
        state_q      <= SCHED_RUN;
        aborted_q    <= 1'b0;
        pass_open_q  <= 1'b0;
        cmd_first_q  <= 1'b1;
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
      end

      if ((state_q == SCHED_RUN) && abort_i[slot_q]) begin
        aborted_q <= 1'b1;
      end

      // Row counters step one row a cycle toward the next pass
      if (pass_start) begin
        step_q <= PASS_STEPS;
      end else if ((step_q != '0) && !cmd_take) begin
        step_q <= step_q - 1'b1;
        if (step_head_wrap) begin
          head_q <= '0;
          tok_q  <= tok_q + 1'b1;
        end else begin
          head_q <= head_q + 1'b1;
        end
      end

      if (pass_start) begin
        pass_open_q <= 1'b1;
      end

      if (job_emit) begin
        cmd_first_q <= 1'b0;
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
    end
  end

  // Per-pass addresses
  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      q_addr_q   <= cmd_i.desc.q_addr;
      o_addr_q   <= cmd_i.desc.o_addr;
      lse_addr_q <= cmd_i.desc.lse_addr;
    end else if (job_emit && pass_end) begin
      q_addr_q   <= q_addr_q + EW_ADDR_W'(qstep_q);
      o_addr_q   <= o_addr_q + EW_ADDR_W'(qstep_q);
      lse_addr_q <= lse_addr_q + LSE_STEP;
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
    job_d             = '0;
    job_d.cmd         = slot_q;
    job_d.pass        = pass_q;
    job_d.part        = part_q;
    job_d.lpage       = lpage_q;
    job_d.lpage_end   = last_page_q;
    job_d.ppage       = use_inline ? inline_page_q[inline_q[1:0]] : '0;
    job_d.ppage_ok    = use_inline;
    job_d.tok_lo      = (win_on_q && (win_page_q == PAGE_CMP_W'(lpage_q))) ? win_tok_q : 4'd0;
    job_d.tok_hi      = (lpage_q == last_page_q) ? tok_last_q : 4'd15;
    job_d.cmd_first   = cmd_first_q;
    job_d.part_first  = part_first_q;
    job_d.part_last   = part_end;
    job_d.pass_last   = pass_end;
    job_d.cmd_last    = cmd_end;
    job_d.high        = high_q;
    job_d.dcode       = dcode_q;
    job_d.fp8         = fp8_q;
    job_d.rows        = pass_rows;
    job_d.bt_base     = bt_base_q;
    job_d.k_base      = k_base_q;
    job_d.v_base      = v_base_q;
    job_d.scale_base  = scale_base_q;
    job_d.page_shift  = page_shift_q;
    job_d.scale_shift = scale_shift_q;
    job_d.o_addr      = o_addr_q;
    job_d.lse_addr    = lse_addr_q;
    job_d.err         = EW_ST_OK;
    job_d.err_detail  = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_o <= 1'b0;
    end else if (job_emit) begin
      job_valid_o <= 1'b1;
    end else if (job_ready_i) begin
      job_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_emit) begin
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
  a_cmd_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_take |-> (state_q == SCHED_IDLE));
  a_job_in_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_emit |-> (pass_open_q || pass_start));
  a_page_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SCHED_RUN) |-> (lpage_q <= last_page_q));
  a_rows_left : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SCHED_RUN) |-> (rows_left_q != '0));
  a_inline_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    inline_q <= INLINE_N);
  a_part_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state_q == SCHED_RUN) && (part_size_q != '0)) |-> (part_page_q < part_size_q));
  a_part_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SCHED_RUN) |-> (part_first_q == (part_page_q == '0)));
`endif
  // verilog_format: on

endmodule
