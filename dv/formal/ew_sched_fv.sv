// =============================================================================
// ew_sched_fv.sv
// Formal wrapper and task properties for ew_sched
// =============================================================================

module ew_sched_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t     CFG    = EW_CFG_SMALL,
    parameter int unsigned LEN    = 40,
    parameter int unsigned GROUPS = 2,
    parameter int unsigned TOKENS = 8,
    parameter int unsigned PART   = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                cmd_valid_i,
    input logic [EW_CMD_W-1:0] cmd_slot_i,
    input logic                cmd_high_i,

    input logic       pass_ready_i,
    input logic       job_ready_i,
    input logic [3:0] abort_i,

    // Abstract output array and suspend store
    input logic       consume_i,
    input logic       open_i,
    input logic       save_done_i,
    input logic [1:0] save_slot_i,
    input logic       save_bank_i,
    input logic [1:0] save_bank_slot_i,

    input logic        hoist_ready_i,
    input logic [31:0] starve_limit_i,
    input logic [15:0] starve_pages_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned DEPTH = 2;

  // Every command has the same shape, so the page arithmetic folds to
  // constants. The class is free and the slot is one of two, as in
  // EW_CFG_SMALL. The starvation limits are kept small.
  ew_cmd_t cmd_i;

  always_comb begin
    cmd_i                 = '0;
    cmd_i.slot            = EW_CMD_W'(cmd_slot_i[0]);
    cmd_i.high            = cmd_high_i;
    cmd_i.desc.len        = 32'(LEN);
    cmd_i.desc.groups     = 4'(GROUPS);
    cmd_i.desc.tokens     = 4'(TOKENS);
    cmd_i.desc.part_pages = 16'(PART);
    cmd_i.desc.page_shift = 6'd12;
  end

  // ===========================================================================
  // Scheduler under test
  // ===========================================================================

  logic          cmd_ready;
  logic          pass_valid;
  ew_pass_t      pass;
  logic          job_valid;
  ew_job_t       job;
  logic          susp_req;
  logic [EW_CMD_W-1:0] susp_cmd;
  ew_cut_t       cut_q;
  logic          cut_clear;
  logic          marker_done_q;
  logic          page_done_q;
  ew_job_t       page_done_job_q;
  logic          hoist_valid;
  ew_hoist_t     hoist;
  logic          stat_preempt;
  logic          stat_resume;

  ew_sched #(
      .CFG   (CFG),
      .cmd_t (ew_cmd_t),
      .pass_t(ew_pass_t),
      .job_t (ew_job_t)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd_i),
      .part_default_i  (16'd1),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready_i),
      .pass_o          (pass),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready_i),
      .job_o           (job),
      .abort_i         ({2'b00, abort_i[1:0]}),
      .app_abort_i     ('0),
      .marker_fail_i   (1'b0),
      .starve_limit_i  (32'(starve_limit_i[3:0])),
      .starve_pages_i  (16'(starve_pages_i[1:0])),
      .susp_req_o      (susp_req),
      .susp_cmd_o      (susp_cmd),
      .cut_i           (cut_q),
      .cut_clear_o     (cut_clear),
      .marker_done_i   (marker_done_q),
      .page_done_i     (page_done_q),
      .page_done_job_i (page_done_job_q),
      .save_done_i     (save_done_i),
      .save_slot_i     (save_slot_i),
      .save_bank_i     (save_bank_i),
      .save_bank_slot_i(save_bank_slot_i),
      .hoist_valid_o   (hoist_valid),
      .hoist_ready_i   (hoist_ready_i),
      .hoist_o         (hoist),
      .stat_preempt_o  (stat_preempt),
      .stat_resume_o   (stat_resume)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  logic    live_q;
  logic    cmd_wait_q;
  ew_cmd_t cmd_q;
  logic    cmd_take;
  logic    job_take;

  assign cmd_take = cmd_valid_i && cmd_ready;
  assign job_take = job_valid && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      cmd_wait_q <= 1'b0;
    end else begin
      live_q     <= 1'b1;
      cmd_wait_q <= cmd_valid_i && !cmd_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_q <= cmd_i;
  end

  // ===========================================================================
  // Abstract pipeline and output array
  // ===========================================================================

  // Jobs taken by the scheduler's consumer reach the output array in order.
  // The head is finished when consume_i is high, and a job after the cut is
  // dropped there. The cut follows the output array's rule: the open page,
  // else the last page finished, else none, and the same cut again for a
  // resumed task that has finished no page since its resume.
  ew_job_t [DEPTH-1:0] pipe_q;
  logic    [      1:0] pipe_count_q;
  ew_job_t             head;
  logic                pop;
  logic                head_stale;

  assign head       = pipe_q[0];
  assign pop        = consume_i && (pipe_count_q != '0);
  assign head_stale = job_stale(cut_q, head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_count_q <= '0;
    end else begin
      pipe_count_q <= pipe_count_q + 2'(job_take) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      pipe_q[0] <= pipe_q[1];
    end
    if (job_take) begin
      pipe_q[pipe_count_q - 2'(pop)] <= job;
    end
  end

  function automatic ew_cut_t page_record(input ew_job_t page);
    ew_cut_t record;
    record           = '0;
    record.valid     = 1'b1;
    record.cmd       = page.cmd;
    record.pass      = page.pass;
    record.part      = page.part;
    record.lpage     = page.lpage;
    record.part_last = page.part_last;
    record.pass_last = page.pass_last;
    record.cmd_last  = page.cmd_last;
    return record;
  endfunction

  ew_cut_t [SLOTS-1:0] last_q;
  logic    [SLOTS-1:0] kept_q;
  ew_cut_t             cut_new;
  logic                done_now;
  logic                open_c;

  assign done_now = pop && !head_stale && !head.susp;
  assign open_c   = open_i && (pipe_count_q != '0) && !head.susp && !head.high &&
                    (head.cmd == susp_cmd) && !head_stale;

  always_comb begin
    cut_new       = '0;
    cut_new.valid = 1'b1;
    cut_new.cmd   = susp_cmd;
    if (kept_q[susp_cmd]) begin
      cut_new      = last_q[susp_cmd];
      cut_new.kept = 1'b1;
    end else if (open_c) begin
      cut_new = page_record(head);
    end else if (last_q[susp_cmd].valid) begin
      cut_new = last_q[susp_cmd];
    end else begin
      cut_new.none = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q         <= '0;
      last_q        <= '0;
      kept_q        <= '0;
      page_done_q   <= 1'b0;
      marker_done_q <= 1'b0;
    end else begin
      page_done_q   <= done_now;
      marker_done_q <= pop && head.susp;
      if (done_now) begin
        last_q[head.cmd] <= page_record(head);
        if (head.cmd_last) begin
          last_q[head.cmd].valid <= 1'b0;
        end
        if (!cut_q.valid) begin
          kept_q[head.cmd] <= 1'b0;
        end
      end
      if (susp_req) begin
        cut_q            <= cut_new;
        kept_q[susp_cmd] <= !(cut_new.none || cut_new.pass_last || cut_new.cmd_last) ||
                            cut_new.kept;
      end else if (cut_clear) begin
        cut_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_now) begin
      page_done_job_q <= head;
    end
  end

  // ===========================================================================
  // Command slots
  // ===========================================================================

  // A slot is live from its command's acceptance to the end of its last page
  logic [SLOTS-1:0] slot_live_q;
  logic [SLOTS-1:0] slot_high_q;
  logic             high_live;

  assign high_live = (slot_live_q & slot_high_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_live_q <= '0;
      slot_high_q <= '0;
    end else begin
      if (cmd_take) begin
        slot_live_q[cmd_i.slot] <= 1'b1;
        slot_high_q[cmd_i.slot] <= cmd_i.high;
      end
      if (done_now && head.cmd_last) begin
        slot_live_q[head.cmd] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic cmd_legal;
  logic flow_legal;
  logic save_legal;

  assign cmd_legal = (!(live_q && cmd_wait_q) || (cmd_valid_i && (cmd_i == cmd_q))) &&
                     (!cmd_valid_i || !slot_live_q[cmd_i.slot]);

  // The consumer takes a job only with room in the abstract pipeline, and the
  // fetch engine's first-key buffer is free while no high command is live
  assign flow_legal = (!job_ready_i || (pipe_count_q < 2'(DEPTH)) || pop) &&
                      (high_live || hoist_ready_i);

  assign save_legal = !save_done_i || cut_q.valid;

`ifdef FORMAL
  always_comb begin
    m_cmd_legal  : assume (cmd_legal);
    m_flow_legal : assume (flow_legal);
    m_save_legal : assume (save_legal);
  end
`else
  m_cmd_legal  : assume property (@(posedge clk_i) cmd_legal);
  m_flow_legal : assume property (@(posedge clk_i) flow_legal);
  m_save_legal : assume property (@(posedge clk_i) save_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Order: each finished page of a slot follows the last one in its pass, a
  // new pass starts after the last page of the previous one, and nothing of a
  // slot is finished after its last page
  logic [SLOTS-1:0]                 seen_q;
  logic [SLOTS-1:0][EW_PASS_W-1:0]  seen_pass_q;
  logic [SLOTS-1:0][EW_LPAGE_W-1:0] seen_page_q;
  logic [SLOTS-1:0]                 seen_last_q;
  logic                             page_order;
  logic                             page_owned;

  always_comb begin
    page_order = 1'b1;
    page_owned = 1'b1;
    if (done_now) begin
      page_owned = slot_live_q[head.cmd] && (head.lpage <= head.lpage_end);
      if (head.cmd_first) begin
        page_order = !seen_q[head.cmd] && (head.pass == '0);
      end else if (!seen_q[head.cmd]) begin
        page_order = 1'b0;
      end else if (head.pass == seen_pass_q[head.cmd]) begin
        page_order = !seen_last_q[head.cmd] &&
                     (head.lpage == seen_page_q[head.cmd] + EW_LPAGE_W'(1));
      end else begin
        page_order = seen_last_q[head.cmd] &&
                     (head.pass == seen_pass_q[head.cmd] + EW_PASS_W'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (done_now) begin
      seen_q[head.cmd] <= !head.cmd_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_now) begin
      seen_pass_q[head.cmd] <= head.pass;
      seen_page_q[head.cmd] <= head.lpage;
      seen_last_q[head.cmd] <= head.pass_last;
    end
  end

  // First key request: a high command offered while no other high command is
  // live is taken at once, and its request follows in the next cycle
  logic                high_take_q;
  logic [EW_CMD_W-1:0] high_slot_q;
  logic                high_ready;
  logic                hoist_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_take_q <= 1'b0;
    end else begin
      high_take_q <= cmd_take && cmd_i.high;
    end
  end

  always_ff @(posedge clk_i) begin
    high_slot_q <= cmd_i.slot;
  end

  assign high_ready = !(live_q && cmd_valid_i && cmd_i.high && !high_live) || cmd_ready;
  assign hoist_next = !high_take_q || (hoist_valid && (hoist.cmd == high_slot_q));

  logic job_live;
  logic reset_quiet;

  assign job_live    = !job_valid || job.susp || slot_live_q[job.cmd];
  assign reset_quiet = !cmd_ready && !job_valid && !pass_valid && !hoist_valid && !susp_req;

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_page_order : assert (page_order);
      f_page_owned : assert (page_owned);
      f_job_live   : assert (job_live);
      f_high_ready : assert (high_ready);
      f_hoist_next : assert (hoist_next);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_resume_done : cover (done_now && head.resume);
      c_stale_drop  : cover (pop && head_stale && !head.susp);
      if (GROUPS * TOKENS > 8) begin
        c_two_pass : cover (done_now && head.cmd_last && (head.pass == 3'd1));
      end
      c_high_hoist  : cover (hoist_valid && (slot_live_q != slot_high_q));
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_page_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_order);
  a_page_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_owned);
  a_job_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_live);
  a_high_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) high_ready);
  a_hoist_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmd_take && cmd_i.high) |=> hoist_valid && (hoist.cmd == $past(cmd_i.slot)));
`endif

endmodule
