// =============================================================================
// ew_sched_fv.sv
// Formal wrapper and task properties for ew_sched
// =============================================================================

module ew_sched_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                cmd_valid_i,
    input logic [EW_CMD_W-1:0] cmd_slot_i,
    input logic                cmd_high_i,

    // Command shape
    input logic [5:0] len_i,
    input logic       groups_i,
    input logic [2:0] tokens_i,
    input logic [1:0] part_i,
    input logic [1:0] first_i,
    input logic [1:0] base_i,
    input logic [1:0] shift_i,
    input logic [1:0] inline_i,

    input logic       pass_ready_i,
    input logic       job_ready_i,
    input logic [3:0] abort_i,
    input logic [1:0] app_abort_i,
    input logic       marker_fail_i,

    // Abstract output array and suspend store
    input logic       consume_i,
    input logic       open_i,
    input logic       save_done_i,
    input logic [1:0] save_slot_i,
    input logic       save_bank_i,
    input logic [1:0] save_bank_slot_i,

    // The fetch planner passing on a high command's first job
    input logic first_pass_i,
    input logic first_pass_slot_i,

    input logic        hoist_ready_i,
    input logic [31:0] starve_limit_i,
    input logic [15:0] starve_pages_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned DEPTH = 2;

  // Shapes are free within 1 to 48 tokens (three pages at most), G of 1 or 2
  // and T of 1 to 8 (two passes at most), partitions of 0 to 3 pages and a
  // first page of 0 to 3. The key base and page shift are free within the
  // check's alignment rules. The class is free and the slot is one of two, as
  // in EW_CFG_SMALL. The starvation limits are kept small.
  ew_cmd_t cmd_i;

  always_comb begin
    cmd_i                 = '0;
    cmd_i.slot            = EW_CMD_W'(cmd_slot_i[0]);
    cmd_i.high            = cmd_high_i;
    cmd_i.desc.len        = 32'(len_i);
    cmd_i.desc.groups     = 4'(groups_i) + 4'd1;
    cmd_i.desc.tokens     = 4'(tokens_i) + 4'd1;
    cmd_i.desc.part_pages = 16'(part_i);
    cmd_i.desc.first_page = 16'(first_i);
    cmd_i.desc.page_shift = 6'd9 + 6'(shift_i);
    cmd_i.desc.k_base     = EW_ADDR_W'({base_i, 9'h000});
    cmd_i.desc.inline_page[0] = 32'(inline_i);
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
      .app_abort_i     ({2'b00, app_abort_i}),
      .marker_fail_i   (marker_fail_i),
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
  // dropped there. The cut follows the output array's rule: the page
  // finishing in the same cycle, else the same cut again for a resumed task
  // that has finished no page since its resume, else the open page, else the
  // last page finished, else none.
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
    if (done_now && (head.cmd == susp_cmd) && !head.high) begin
      cut_new = page_record(head);
    end else if (kept_q[susp_cmd]) begin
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
        // Unlike ew_out_array, the model also drops a slot's kept record at its
        // last page, so a later command in the slot never takes a cut from it
        if (!cut_q.valid || head.cmd_last) begin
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

  // A slot is live from its command's acceptance to the end of its last page.
  // Its first page, last page and last pass are taken from the descriptor at
  // acceptance, so the order checks below do not trust the scheduler's own
  // page fields.
  logic [SLOTS-1:0]                 slot_live_q;
  logic [SLOTS-1:0]                 slot_high_q;
  logic [SLOTS-1:0][           1:0] exp_first_q;
  logic [SLOTS-1:0][           1:0] exp_last_q;
  logic [SLOTS-1:0]                 exp_pass_q;
  logic [SLOTS-1:0]                 aborted_q;
  logic                             high_live;
  logic [           1:0]            shape_last;
  logic [           1:0]            shape_first;
  logic [           4:0]            shape_rows;

  assign high_live   = (slot_live_q & slot_high_q) != '0;
  assign shape_last  = 2'((len_i - 6'd1) >> 4);
  assign shape_first = ({first_i, 4'h0} >= len_i) ? shape_last : first_i;
  assign shape_rows  = 5'(cmd_i.desc.groups * cmd_i.desc.tokens);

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

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      exp_first_q[cmd_i.slot] <= shape_first;
      exp_last_q[cmd_i.slot]  <= shape_last;
      exp_pass_q[cmd_i.slot]  <= shape_rows > 5'd8;
    end
  end

  // A command is aborted by a page or append abort of its slot, or by a
  // failed marker while it is suspended. Its end job may then come early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (cmd_take && (cmd_i.slot == EW_CMD_W'(s))) begin
          aborted_q[s] <= 1'b0;
        end else if (abort_i[s] || ((s < 2) && app_abort_i[s % 2]) ||
                     (marker_done_q && marker_fail_i && (susp_cmd == EW_CMD_W'(s)))) begin
          aborted_q[s] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Slot order at the fetch engine
  // ===========================================================================

  // Slot order at the fetch engine, in the terms of ew_kv_hoist_fv: per
  // slot the request (presented, taken) and the first job (taken here, passed
  // on by the fetch planner). The planner's pass is free once the job has
  // been taken, and the output array finishes the job only after it.
  logic [SLOTS-1:0] shown_q;
  logic [SLOTS-1:0] taken_q;
  logic [SLOTS-1:0] entered_q;
  logic [SLOTS-1:0] passed_q;
  logic [SLOTS-1:0] restart;
  logic [SLOTS-1:0] passed_now;
  logic [SLOTS-1:0] first_gone_q;
  logic             hoist_take;
  logic             first_in;
  logic             slot_request;
  logic             slot_first;
  logic [EW_CMD_W-1:0] pass_slot;

  assign pass_slot  = EW_CMD_W'(first_pass_slot_i);
  assign hoist_take = hoist_valid && hoist_ready_i;
  assign first_in   = job_take && job.cmd_first && job.high;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      restart[c]    = taken_q[c] && passed_q[c];
      passed_now[c] = (passed_q[c] && !restart[c]) ||
                      (first_pass_i && (pass_slot == EW_CMD_W'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q   <= '0;
      taken_q   <= '0;
      entered_q <= '0;
      passed_q  <= '0;
    end else begin
      for (int c = 0; c < SLOTS; c++) begin
        shown_q[c]   <= (shown_q[c] && !restart[c]) ||
                        (hoist_valid && (hoist.cmd == EW_CMD_W'(c)));
        taken_q[c]   <= (taken_q[c] && !restart[c]) ||
                        (hoist_take && (hoist.cmd == EW_CMD_W'(c)));
        entered_q[c] <= (entered_q[c] && !restart[c]) ||
                        (first_in && (job.cmd == EW_CMD_W'(c)));
        passed_q[c]  <= passed_now[c];
      end
    end
  end

  // The first job of the slot's high command has passed the planner, kept
  // after the phase ends until the next first job is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_gone_q <= '0;
    end else begin
      for (int c = 0; c < SLOTS; c++) begin
        if (first_pass_i && (pass_slot == EW_CMD_W'(c))) begin
          first_gone_q[c] <= 1'b1;
        end else if (first_in && (job.cmd == EW_CMD_W'(c))) begin
          first_gone_q[c] <= 1'b0;
        end
      end
    end
  end

  // One request per high command of a slot, and its first job only after the
  // request, once
  assign slot_request = !hoist_valid || !taken_q[hoist.cmd] || passed_q[hoist.cmd];
  assign slot_first   = !(job_valid && job.cmd_first && job.high) ||
                        (shown_q[job.cmd] && !entered_q[job.cmd]);

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic cmd_legal;
  logic shape_legal;
  logic flow_legal;
  logic save_legal;
  logic pass_legal;

  // An offer is held until taken, except that a high command may take the
  // place of a normal one, as the command processor offers its high queue first
  assign cmd_legal = (!(live_q && cmd_wait_q) ||
                      (cmd_valid_i && ((cmd_i == cmd_q) || (!cmd_q.high && cmd_i.high)))) &&
                     (!cmd_valid_i || !slot_live_q[cmd_i.slot]);

  assign shape_legal = (len_i != '0) && (len_i <= 6'd48);

  // The consumer takes a job only with room in the abstract pipeline, and the
  // fetch engine's first-key buffer is free while no high command is live
  assign flow_legal = (!job_ready_i || (pipe_count_q < 2'(DEPTH)) || pop) &&
                      (high_live || hoist_ready_i);

  assign save_legal = !save_done_i || cut_q.valid;

  // The planner passes on a first job once, after it was taken, and the
  // output array finishes it only after that
  assign pass_legal = (!first_pass_i ||
                       (entered_q[pass_slot] && !passed_q[pass_slot] && !restart[pass_slot])) &&
                      (!(pop && head.cmd_first && head.high) || first_gone_q[head.cmd] ||
                       (first_pass_i && (pass_slot == head.cmd)));

`ifdef FORMAL
  always_comb begin
    m_cmd_legal   : assume (cmd_legal);
    m_shape_legal : assume (shape_legal);
    m_flow_legal  : assume (flow_legal);
    m_save_legal  : assume (save_legal);
    m_pass_legal  : assume (pass_legal);
  end
`else
  m_cmd_legal : assume property (@(posedge clk_i) cmd_legal);
  m_shape_legal : assume property (@(posedge clk_i) shape_legal);
  m_flow_legal : assume property (@(posedge clk_i) flow_legal);
  m_save_legal : assume property (@(posedge clk_i) save_legal);
  m_pass_legal : assume property (@(posedge clk_i) pass_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Order: the first finished page of a command is its first page of pass 0,
  // each later page of a slot follows the last one in its pass, and a new
  // pass starts at the first page after the last page of the previous one
  logic [SLOTS-1:0]                 seen_q;
  logic [SLOTS-1:0][EW_PASS_W-1:0]  seen_pass_q;
  logic [SLOTS-1:0][EW_LPAGE_W-1:0] seen_page_q;
  logic [SLOTS-1:0]                 seen_last_q;
  logic [EW_LPAGE_W-1:0]            head_first;
  logic [EW_LPAGE_W-1:0]            head_last;
  logic                             page_order;
  logic                             page_owned;
  logic                             page_end;

  assign head_first = EW_LPAGE_W'(exp_first_q[head.cmd]);
  assign head_last  = EW_LPAGE_W'(exp_last_q[head.cmd]);

  always_comb begin
    page_order = 1'b1;
    if (done_now) begin
      if (!seen_q[head.cmd]) begin
        page_order = (head.cmd_first || head.resume) && (head.pass == '0) &&
                     (head.lpage == head_first);
      end else if (head.cmd_first) begin
        page_order = 1'b0;
      end else if (head.pass == seen_pass_q[head.cmd]) begin
        page_order = !seen_last_q[head.cmd] &&
                     (head.lpage == seen_page_q[head.cmd] + EW_LPAGE_W'(1));
      end else begin
        page_order = seen_last_q[head.cmd] &&
                     (head.pass == seen_pass_q[head.cmd] + EW_PASS_W'(1)) &&
                     (head.lpage == head_first);
      end
    end
  end

  // Ownership: a page finishes only for a live slot of its class, inside the
  // command's pages and passes. Its pass ends exactly at the last page, and
  // the command exactly at the last page of its last pass, unless aborted.
  always_comb begin
    page_owned = 1'b1;
    page_end   = 1'b1;
    if (done_now) begin
      page_owned = slot_live_q[head.cmd] && (head.high == slot_high_q[head.cmd]) &&
                   (head.lpage_end == head_last) && (head.lpage <= head_last) &&
                   (head.pass <= EW_PASS_W'(exp_pass_q[head.cmd]));
      page_end   = (!head.cmd_last || head.pass_last) &&
                   (aborted_q[head.cmd] ||
                    ((head.pass_last == (head.lpage == head_last)) &&
                     (head.cmd_last == (head.pass_last &&
                                        (head.pass == EW_PASS_W'(exp_pass_q[head.cmd]))))));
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

  // The request is held until taken, carries a 512-byte aligned address, and
  // is presented before the command's first job
  logic             hoist_wait_q;
  ew_hoist_t        hoist_q;
  logic [SLOTS-1:0] hoist_seen_q;
  logic             hoist_hold;
  logic             hoist_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hoist_wait_q <= 1'b0;
      hoist_seen_q <= '0;
    end else begin
      hoist_wait_q <= hoist_valid && !hoist_ready_i;
      for (int s = 0; s < SLOTS; s++) begin
        if (cmd_take && (cmd_i.slot == EW_CMD_W'(s))) begin
          hoist_seen_q[s] <= 1'b0;
        end else if (hoist_valid && (hoist.cmd == EW_CMD_W'(s))) begin
          hoist_seen_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hoist_q <= hoist;
  end

  assign hoist_hold  = (!hoist_wait_q || (hoist_valid && (hoist == hoist_q))) &&
                       (!hoist_valid || (hoist.addr[8:0] == '0));
  assign hoist_first = !(job_valid && job.cmd_first && job.high) || hoist_seen_q[job.cmd];

  // Jobs are held until taken, and a job that needs translation belongs to
  // the command of the last first or resumed job taken that was not stale
  ew_job_t             job_q;
  logic                job_wait_q;
  logic                start_known_q;
  logic [EW_CMD_W-1:0] start_cmd_q;
  logic [EW_ADDR_W-1:0] start_base_q;
  logic                job_start;
  logic                job_hold;
  logic                job_base;

  function automatic logic needs_walk(input ew_cut_t cut, input ew_job_t page);
    return !page.ppage_ok && (page.err == EW_ST_OK) && !job_stale(cut, page);
  endfunction

  assign job_start = job_take && !job_stale(cut_q, job) && (job.cmd_first || job.resume);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wait_q    <= 1'b0;
      start_known_q <= 1'b0;
    end else begin
      job_wait_q <= job_valid && !job_ready_i;
      if (job_start) begin
        start_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    job_q <= job;
    if (job_start) begin
      start_cmd_q  <= job.cmd;
      start_base_q <= job.bt_base;
    end
  end

  assign job_hold = !job_wait_q || (job_valid && (job == job_q));
  assign job_base = !job_take || !needs_walk(cut_q, job) || job.cmd_first || job.resume ||
                    (start_known_q && (job.cmd == start_cmd_q) && (job.bt_base == start_base_q));

  // Commands that have finished a resumed page, for the covers
  logic [SLOTS-1:0] resumed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resumed_q <= '0;
    end else if (done_now) begin
      resumed_q[head.cmd] <= head.resume || (resumed_q[head.cmd] && !head.cmd_last);
    end
  end

  logic job_live;
  logic reset_quiet;

  assign job_live    = !job_valid || job.susp || slot_live_q[job.cmd];
  assign reset_quiet = !cmd_ready && !job_valid && !pass_valid && !hoist_valid && !susp_req;

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================

  // The jobs of a slot still to be finished, in order: the pipeline, the
  // scheduler's output register and the sequencer's next page. Each one that
  // is not dropped by the cut follows the one before, from the last page
  // finished, within the command's pages and passes.
  function automatic logic follows(input logic prev, input logic [EW_PASS_W-1:0] prev_pass,
                                   input logic [EW_LPAGE_W-1:0] prev_page, input logic prev_last,
                                   input logic [EW_LPAGE_W-1:0] first,
                                   input logic [EW_PASS_W-1:0] next_pass,
                                   input logic [EW_LPAGE_W-1:0] next_page);
    if (!prev) begin
      return (next_pass == '0) && (next_page == first);
    end else if (next_pass == prev_pass) begin
      return !prev_last && (next_page == prev_page + EW_LPAGE_W'(1));
    end else begin
      return prev_last && (next_pass == prev_pass + EW_PASS_W'(1)) && (next_page == first);
    end
  endfunction

  // Shape fields of a held command agree with those taken at its acceptance
  function automatic logic shape_match(input ew_cmd_t held, input logic [1:0] first,
                                       input logic [1:0] last, input logic pass_two);
    logic [5:0] len;
    logic [1:0] last_page;
    len       = held.desc.len[5:0];
    last_page = 2'((len - 6'd1) >> 4);
    return (held.desc.len[31:6] == '0) && (len != '0) && (len <= 6'd48) &&
           (last_page == last) &&
           ((({held.desc.first_page[1:0], 4'h0} >= len) ? last_page :
             held.desc.first_page[1:0]) == first) &&
           (held.desc.first_page[15:2] == '0) &&
           ((5'(held.desc.groups * held.desc.tokens) > 5'd8) == pass_two) &&
           (held.desc.groups >= 4'd1) && (held.desc.groups <= 4'd2) &&
           (held.desc.tokens >= 4'd1) && (held.desc.tokens <= 4'd8);
  endfunction

  ew_job_t [2:0] flight;
  logic    [2:0] flight_valid;

  assign flight[0]       = pipe_q[0];
  assign flight[1]       = pipe_q[1];
  assign flight[2]       = job;
  assign flight_valid[0] = pipe_count_q != '0;
  assign flight_valid[1] = pipe_count_q == 2'd2;
  assign flight_valid[2] = job_valid;

  logic                                 chain_ok;
  logic [SLOTS-1:0]                     chain_on;
  logic [SLOTS-1:0][     EW_PASS_W-1:0] chain_pass;
  logic [SLOTS-1:0][    EW_LPAGE_W-1:0] chain_page;
  logic [SLOTS-1:0]                     chain_last;
  logic [SLOTS-1:0]                     chain_end;
  logic [SLOTS-1:0]                     chain_jobs;

  always_comb begin
    chain_ok   = 1'b1;
    chain_on   = seen_q;
    chain_pass = seen_pass_q;
    chain_page = seen_page_q;
    chain_last = seen_last_q;
    chain_end  = '0;
    chain_jobs = '0;
    for (int i = 0; i < 3; i++) begin
      if (flight_valid[i] && !flight[i].susp && !job_stale(cut_q, flight[i])) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (flight[i].cmd == EW_CMD_W'(s)) begin
            chain_ok = chain_ok && slot_live_q[s] && !chain_end[s] &&
                       (flight[i].high == slot_high_q[s]) &&
                       follows(chain_on[s], chain_pass[s], chain_page[s], chain_last[s],
                               EW_LPAGE_W'(exp_first_q[s]), flight[i].pass, flight[i].lpage) &&
                       (flight[i].cmd_first == !chain_on[s] ||
                        (!chain_on[s] && flight[i].resume)) &&
                       (!flight[i].cmd_first || !flight[i].resume) &&
                       (flight[i].lpage_end == EW_LPAGE_W'(exp_last_q[s])) &&
                       (flight[i].lpage <= EW_LPAGE_W'(exp_last_q[s])) &&
                       (flight[i].pass <= EW_PASS_W'(exp_pass_q[s])) &&
                       (!flight[i].cmd_last || flight[i].pass_last) &&
                       ((flight[i].lpage != EW_LPAGE_W'(exp_last_q[s])) || flight[i].pass_last) &&
                       (!flight[i].pass_last || flight[i].cmd_last ||
                        (flight[i].pass < EW_PASS_W'(exp_pass_q[s]))) &&
                       (aborted_q[s] ||
                        ((flight[i].pass_last ==
                          (flight[i].lpage == EW_LPAGE_W'(exp_last_q[s]))) &&
                         (flight[i].cmd_last ==
                          (flight[i].pass_last &&
                           (flight[i].pass == EW_PASS_W'(exp_pass_q[s]))))));
            chain_on[s]   = 1'b1;
            chain_pass[s] = flight[i].pass;
            chain_page[s] = flight[i].lpage;
            chain_last[s] = flight[i].pass_last;
            chain_end[s]  = flight[i].cmd_last;
            chain_jobs[s] = 1'b1;
          end
        end
      end
    end
  end

  // The sequencer's next page follows the slot's chain
  logic gen_on;
  logic gen_ok;

  assign gen_on = (u_dut.state_q == 1'b1) && !u_dut.seek_q;

  always_comb begin
    gen_ok = 1'b1;
    if (u_dut.state_q == 1'b1) begin
      gen_ok = slot_live_q[u_dut.slot_q] && (u_dut.high_q == slot_high_q[u_dut.slot_q]) &&
               (u_dut.last_page_q == EW_LPAGE_W'(exp_last_q[u_dut.slot_q])) &&
               (u_dut.first_page_q == EW_LPAGE_W'(exp_first_q[u_dut.slot_q])) &&
               (u_dut.rows_left_q != '0) && (u_dut.rows_left_q <= 7'd16) &&
               ((u_dut.rows_left_q <= 7'd8) ==
                (u_dut.pass_q == EW_PASS_W'(exp_pass_q[u_dut.slot_q]))) &&
               (u_dut.pass_q <= EW_PASS_W'(exp_pass_q[u_dut.slot_q])) &&
               (!u_dut.aborted_q || aborted_q[u_dut.slot_q]) &&
               !chain_end[u_dut.slot_q];
    end
    if (gen_on) begin
      gen_ok = gen_ok && (u_dut.lpage_q <= u_dut.last_page_q) &&
               follows(chain_on[u_dut.slot_q], chain_pass[u_dut.slot_q],
                       chain_page[u_dut.slot_q], chain_last[u_dut.slot_q],
                       u_dut.first_page_q, u_dut.pass_q, u_dut.lpage_q) &&
               (u_dut.cmd_first_q == !chain_on[u_dut.slot_q] ||
                (!chain_on[u_dut.slot_q] && u_dut.resume_q)) &&
               (!u_dut.cmd_first_q || !u_dut.resume_q);
    end
  end

  // Command records of the scheduler: the pending high command, the normal
  // task and the suspend state
  logic rec_ok;

  always_comb begin
    rec_ok = 1'b1;
    if (u_dut.high_wait_q) begin
      rec_ok = rec_ok && u_dut.high_cmd_q.high && slot_live_q[u_dut.high_cmd_q.slot] &&
               slot_high_q[u_dut.high_cmd_q.slot] && !seen_q[u_dut.high_cmd_q.slot] &&
               !chain_jobs[u_dut.high_cmd_q.slot] &&
               !((u_dut.state_q == 1'b1) && (u_dut.slot_q == u_dut.high_cmd_q.slot)) &&
               shape_match(u_dut.high_cmd_q, exp_first_q[u_dut.high_cmd_q.slot],
                           exp_last_q[u_dut.high_cmd_q.slot], exp_pass_q[u_dut.high_cmd_q.slot]);
    end
    if (u_dut.high_aborted_q) begin
      rec_ok = rec_ok && u_dut.high_wait_q && aborted_q[u_dut.high_cmd_q.slot];
    end
    if (u_dut.task_live_q) begin
      rec_ok = rec_ok && !u_dut.task_cmd_q.high && !slot_high_q[u_dut.task_cmd_q.slot] &&
               (slot_live_q[u_dut.task_cmd_q.slot] ||
                (page_done_q && page_done_job_q.cmd_last &&
                 (page_done_job_q.cmd == u_dut.task_cmd_q.slot))) &&
               shape_match(u_dut.task_cmd_q, exp_first_q[u_dut.task_cmd_q.slot],
                           exp_last_q[u_dut.task_cmd_q.slot], exp_pass_q[u_dut.task_cmd_q.slot]);
      if (u_dut.task_aborted_q) begin
        rec_ok = rec_ok && aborted_q[u_dut.task_cmd_q.slot];
      end
    end
    if ((u_dut.state_q == 1'b1) && !u_dut.high_q) begin
      rec_ok = rec_ok && u_dut.task_live_q && (u_dut.slot_q == u_dut.task_cmd_q.slot) &&
               !u_dut.susp_q && !u_dut.susp_busy_q;
    end
    if (u_dut.susp_q || u_dut.susp_busy_q) begin
      rec_ok = rec_ok && (u_dut.susp_cmd_o == u_dut.task_cmd_q.slot);
    end
    if (u_dut.susp_q && !u_dut.susp_busy_q) begin
      rec_ok = rec_ok && u_dut.task_live_q && slot_live_q[u_dut.task_cmd_q.slot] &&
               !chain_jobs[u_dut.task_cmd_q.slot] &&
               (u_dut.cut_q.none ? !seen_q[u_dut.task_cmd_q.slot] :
                (seen_q[u_dut.task_cmd_q.slot] &&
                 (u_dut.cut_q.pass == seen_pass_q[u_dut.task_cmd_q.slot]) &&
                 (u_dut.cut_q.lpage == seen_page_q[u_dut.task_cmd_q.slot]) &&
                 (u_dut.cut_q.pass_last == seen_last_q[u_dut.task_cmd_q.slot]) &&
                 !u_dut.cut_q.cmd_last));
    end
  end


  // Suspend protocol: the marker, the cut of the output array and the
  // scheduler's copy of it, and the resume point
  // One bit per group of checks, so that a failing trace names its group
  logic                proto_ok;
  logic [19:0]         proto_bit;
  logic [1:0]          markers;
  logic [EW_CMD_W-1:0] task_slot;
  logic                cut_at_chain;
  logic                cut_at_seen;

  assign task_slot = u_dut.task_cmd_q.slot;

  always_comb begin
    markers = '0;
    for (int i = 0; i < 3; i++) begin
      markers = markers + 2'(flight_valid[i] && flight[i].susp);
    end
    cut_at_chain = cut_q.none ? !chain_on[cut_q.cmd] :
                   ((chain_on[cut_q.cmd] && (chain_pass[cut_q.cmd] == cut_q.pass) &&
                     (chain_page[cut_q.cmd] == cut_q.lpage) &&
                     (chain_last[cut_q.cmd] == cut_q.pass_last) &&
                     (chain_end[cut_q.cmd] == cut_q.cmd_last)) ||
                    (cut_q.cmd_last && !chain_on[cut_q.cmd]));
    cut_at_seen  = u_dut.cut_q.none ? !seen_q[task_slot] :
                   (seen_q[task_slot] && (seen_pass_q[task_slot] == u_dut.cut_q.pass) &&
                    (seen_page_q[task_slot] == u_dut.cut_q.lpage) &&
                    (seen_last_q[task_slot] == u_dut.cut_q.pass_last) &&
                    !u_dut.cut_q.cmd_last);
  end

  always_comb begin
    proto_bit = '1;
    proto_bit[0] = (u_dut.run_q == live_q) && (markers <= 2'd1) && (!u_dut.susp_busy_q || u_dut.susp_q);
    for (int i = 0; i < 3; i++) begin
      if (flight_valid[i] && flight[i].susp) begin
        proto_bit[1] = proto_bit[1] && u_dut.susp_busy_q && !u_dut.marker_pend_q &&
                   !u_dut.marker_seen_q && !marker_done_q && (flight[i].cmd == u_dut.susp_cmd_o);
      end
    end
    if (u_dut.marker_pend_q) begin
      proto_bit[2] = proto_bit[2] && u_dut.susp_busy_q && !u_dut.marker_seen_q && !marker_done_q &&
                 (markers == '0);
    end
    if (marker_done_q || (u_dut.susp_busy_q && u_dut.marker_seen_q)) begin
      proto_bit[3] = proto_bit[3] && u_dut.susp_busy_q && !u_dut.marker_pend_q && (markers == '0) &&
                 !(marker_done_q && u_dut.marker_seen_q);
    end
    if (u_dut.susp_req_o) begin
      proto_bit[4] = proto_bit[4] && u_dut.susp_busy_q && !cut_q.valid && !u_dut.cut_got_q &&
                 !u_dut.marker_seen_q;
    end
    if (u_dut.susp_busy_q && !u_dut.susp_req_o) begin
      proto_bit[5] = proto_bit[5] && cut_q.valid;
    end
    if (cut_q.valid) begin
      proto_bit[6] = proto_bit[6] && (u_dut.susp_busy_q || u_dut.cut_clear_o) &&
                 (cut_q.cmd == u_dut.susp_cmd_o) && (!cut_q.cmd_last || cut_q.pass_last) &&
                 (slot_high_q[cut_q.cmd] ? (cut_q.none || cut_q.cmd_last) :
                  (cut_at_chain && (cut_q.none || (cut_q.cmd_last && !chain_on[cut_q.cmd]) ||
                                    slot_live_q[cut_q.cmd])));
    end
    if (u_dut.cut_clear_o) begin
      proto_bit[7] = proto_bit[7] && !u_dut.susp_busy_q && cut_q.valid;
    end
    if (u_dut.cut_got_q && u_dut.susp_busy_q) begin
      proto_bit[8] = proto_bit[8] && (u_dut.cut_q == cut_q);
    end
    if (u_dut.susp_busy_q && (u_dut.marker_seen_q || marker_done_q)) begin
      proto_bit[9] = proto_bit[9] && cut_q.valid &&
                     (slot_high_q[cut_q.cmd] || (!chain_jobs[cut_q.cmd] && cut_at_chain));
    end
    if ((u_dut.state_q == 1'b1) && (u_dut.seek_q || u_dut.resume_q)) begin
      proto_bit[10] = proto_bit[10] && (u_dut.state_q == 1'b1) && !u_dut.high_q &&
                 (u_dut.slot_q == task_slot) && u_dut.task_live_q && !u_dut.susp_q &&
                 !u_dut.susp_busy_q;
    end
    if ((u_dut.state_q == 1'b1) && u_dut.seek_q) begin
      proto_bit[11] = proto_bit[11] && !chain_jobs[task_slot] && cut_at_seen &&
                      u_dut.resume_q && !u_dut.cmd_first_q &&
                 (u_dut.pass_q <= u_dut.seek_pass) &&
                 (u_dut.seek_pass <= EW_PASS_W'(exp_pass_q[task_slot])) &&
                 (!u_dut.seek_pos_q || (u_dut.lpage_q == u_dut.seek_page));
    end
    if ((u_dut.state_q == 1'b1) && u_dut.resume_q && !u_dut.seek_q) begin
      proto_bit[12] = proto_bit[12] && !chain_jobs[task_slot];
    end

    // First key requests
    if (u_dut.high_wait_q) begin
      proto_bit[13] = proto_bit[13] && ((hoist_valid && (hoist.cmd == u_dut.high_cmd_q.slot)) ||
                              hoist_seen_q[u_dut.high_cmd_q.slot]);
    end
    if ((u_dut.state_q == 1'b1) && u_dut.high_q) begin
      proto_bit[14] = proto_bit[14] && hoist_seen_q[u_dut.slot_q];
    end
    for (int i = 0; i < 3; i++) begin
      if (flight_valid[i] && flight[i].high) begin
        proto_bit[15] = proto_bit[15] && hoist_seen_q[flight[i].cmd];
      end
    end
    if (high_take_q) begin
      proto_bit[17] = proto_bit[17] && hoist_valid && (hoist.cmd == high_slot_q);
    end

    // Nothing of the task follows its marker, nothing of it is left once the
    // marker is through, and a dropped job still has its command's fields
    for (int i = 0; i < 3; i++) begin
      if (flight_valid[i] && !flight[i].susp) begin
        proto_bit[18] = proto_bit[18] && !(flight[i].cmd_first && flight[i].resume) &&
                        (flight[i].lpage_end == EW_LPAGE_W'(exp_last_q[flight[i].cmd])) &&
                        (flight[i].lpage <= EW_LPAGE_W'(exp_last_q[flight[i].cmd])) &&
                        (flight[i].pass <= EW_PASS_W'(exp_pass_q[flight[i].cmd])) &&
                        slot_live_q[flight[i].cmd] &&
                        (flight[i].high == slot_high_q[flight[i].cmd]);
      end
      if (flight_valid[i] && !flight[i].susp && flight[i].cmd_last) begin
        for (int j = i + 1; j < 3; j++) begin
          if (flight_valid[j] && !flight[j].susp && (flight[j].cmd == flight[i].cmd)) begin
            proto_bit[18] = 1'b0;
          end
        end
        if ((u_dut.state_q == 1'b1) && (u_dut.slot_q == flight[i].cmd)) begin
          proto_bit[18] = 1'b0;
        end
      end
      if (flight_valid[i] && !flight[i].susp && !flight[i].high &&
          (flight[i].cmd == u_dut.susp_cmd_o)) begin
        for (int j = 0; j < i; j++) begin
          if (flight_valid[j] && flight[j].susp) begin
            proto_bit[19] = 1'b0;
          end
        end
        if ((u_dut.susp_busy_q && u_dut.marker_seen_q) || marker_done_q || u_dut.cut_clear_o) begin
          proto_bit[19] = 1'b0;
        end
      end
    end
    proto_ok = &proto_bit;
  end

  // Harness records: the last page of each slot equals its last finished
  // page, and only the two slots of EW_CFG_SMALL are used
  logic last_ok;
  logic [7:0] last_bit;

  always_comb begin
    last_bit = '1;
    last_bit[0] = (pipe_count_q <= 2'd2) && (slot_live_q[SLOTS-1:2] == '0) &&
              ((u_dut.state_q == 1'b0) || (u_dut.slot_q < EW_CMD_W'(2))) &&
              (!u_dut.task_live_q || (u_dut.task_cmd_q.slot < EW_CMD_W'(2))) &&
              (!u_dut.high_wait_q || (u_dut.high_cmd_q.slot < EW_CMD_W'(2))) &&
              (u_dut.susp_cmd_o < EW_CMD_W'(2)) &&
              (!hoist_valid || (hoist.cmd < EW_CMD_W'(2)));
    for (int i = 0; i < 3; i++) begin
      if (flight_valid[i] && ((flight[i].cmd >= EW_CMD_W'(2)) ||
                              (flight[i].high && (flight[i].resume || flight[i].susp)))) begin
        last_bit[1] = 1'b0;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_live_q[s] && (seen_q[s] || chain_jobs[s])) begin
        last_bit[2] = 1'b0;
      end
      if (slot_live_q[s] && (exp_first_q[s] > exp_last_q[s])) begin
        last_bit[3] = 1'b0;
      end
      if (seen_q[s] && ((seen_page_q[s] < EW_LPAGE_W'(exp_first_q[s])) ||
                        (seen_page_q[s] > EW_LPAGE_W'(exp_last_q[s])) ||
                        (seen_pass_q[s] > EW_PASS_W'(exp_pass_q[s])) ||
                        (seen_last_q[s] && (seen_pass_q[s] >= EW_PASS_W'(exp_pass_q[s]))) ||
                        (!seen_last_q[s] && (seen_page_q[s] == EW_LPAGE_W'(exp_last_q[s]))) ||
                        (!aborted_q[s] &&
                         (seen_last_q[s] != (seen_page_q[s] == EW_LPAGE_W'(exp_last_q[s])))))) begin
        last_bit[4] = 1'b0;
      end
      if (kept_q[s] && (!slot_live_q[s] || slot_high_q[s] ||
                        (!seen_q[s] && !(cut_q.valid && (cut_q.cmd == EW_CMD_W'(s)) && chain_on[s])))) begin
        last_bit[5] = 1'b0;
      end
      if (last_q[s].valid != seen_q[s]) begin
        last_bit[6] = 1'b0;
      end
      if (seen_q[s] && ((last_q[s].pass != seen_pass_q[s]) || (last_q[s].lpage != seen_page_q[s]) ||
                        (last_q[s].pass_last != seen_last_q[s]) || last_q[s].cmd_last ||
                        last_q[s].none || last_q[s].kept || (last_q[s].cmd != EW_CMD_W'(s)))) begin
        last_bit[7] = 1'b0;
      end
    end
    last_ok = &last_bit;
  end

  // Slot phases against the slot's command. A high command's first job is
  // the first of its jobs taken, its phase may end while it runs, and a slot
  // without a live high command is idle or still presents its old request.
  logic slot_ok;

  always_comb begin
    slot_ok = 1'b1;
    for (int c = 0; c < SLOTS; c++) begin
      logic pend;
      logic taken_first;
      pend        = hoist_valid && (hoist.cmd == EW_CMD_W'(c));
      taken_first = seen_q[c];
      for (int i = 0; i < 2; i++) begin
        if (flight_valid[i] && !flight[i].susp && (flight[i].cmd == EW_CMD_W'(c))) begin
          taken_first = 1'b1;
        end
      end
      if ((passed_q[c] && !entered_q[c]) || (entered_q[c] && !shown_q[c]) ||
          (taken_q[c] && !shown_q[c]) || (shown_q[c] && !taken_q[c] && !pend)) begin
        slot_ok = 1'b0;
      end
      if (!restart[c]) begin
        if (slot_live_q[c] && slot_high_q[c]) begin
          if (!(((entered_q[c] == taken_first) && (shown_q[c] == hoist_seen_q[c]) &&
                 !(taken_q[c] && pend) && (!taken_first || (passed_q[c] == first_gone_q[c]))) ||
                (!shown_q[c] && !taken_q[c] && !entered_q[c] && !passed_q[c] &&
                 taken_first && first_gone_q[c] && hoist_seen_q[c] && !pend))) begin
            slot_ok = 1'b0;
          end
          if (seen_q[c] && !first_gone_q[c]) begin
            slot_ok = 1'b0;
          end
        end else if (!((!shown_q[c] && !taken_q[c] && !entered_q[c] && !passed_q[c] && !pend) ||
                       (shown_q[c] && !taken_q[c] && entered_q[c] && passed_q[c] && pend))) begin
          slot_ok = 1'b0;
        end
      end
    end
  end

  // The base of the job at the output and of the sequencer's next page
  logic                 base_ok;
  ew_job_t              next_page;
  logic                 next_known;
  logic [EW_CMD_W-1:0]  next_cmd;
  logic [EW_ADDR_W-1:0] next_base;

  always_comb begin
    next_page       = '0;
    next_page.cmd   = u_dut.slot_q;
    next_page.high  = u_dut.high_q;
    next_page.pass  = u_dut.pass_q;
    next_page.lpage = u_dut.lpage_q;
    if (job_valid && !job_stale(cut_q, job) && (job.cmd_first || job.resume)) begin
      next_known = 1'b1;
      next_cmd   = job.cmd;
      next_base  = job.bt_base;
    end else begin
      next_known = start_known_q;
      next_cmd   = start_cmd_q;
      next_base  = start_base_q;
    end
    base_ok = 1'b1;
    if (job_valid && needs_walk(cut_q, job) && !job.cmd_first && !job.resume &&
        !(start_known_q && (job.cmd == start_cmd_q) && (job.bt_base == start_base_q))) begin
      base_ok = 1'b0;
    end
    if ((u_dut.state_q == 1'b1) && !u_dut.seek_q && !u_dut.cmd_first_q && !u_dut.resume_q &&
        !job_stale(cut_q, next_page) &&
        !(next_known && (next_cmd == u_dut.slot_q) && (next_base == u_dut.bt_base_q))) begin
      base_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_page_order : assert (page_order);
      f_page_owned : assert (page_owned);
      f_page_end   : assert (page_end);
      f_job_live   : assert (job_live);
      f_high_ready : assert (high_ready);
      f_hoist_next : assert (hoist_next);
      f_hoist_hold : assert (hoist_hold);
      f_hoist_first: assert (hoist_first);
      f_slot_request: assert (slot_request);
      f_slot_first : assert (slot_first);
      f_chain_ok   : assert (chain_ok);
      f_gen_ok     : assert (gen_ok);
      f_rec_ok     : assert (rec_ok);
      f_last_ok    : assert (last_ok);
      f_proto_ok   : assert (proto_ok);
      f_slot_ok    : assert (slot_ok);
      f_job_hold   : assert (job_hold);
      f_job_base   : assert (job_base);
      f_base_ok    : assert (base_ok);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_resume_done  : cover (done_now && head.resume);
      c_resume_last  : cover (done_now && !head.resume && head.cmd_last && resumed_q[head.cmd]);
      c_resume_fail  : cover (done_now && head.resume && head.cmd_last &&
                              (head.err != EW_ST_OK));
      c_stale_drop   : cover (pop && head_stale && !head.susp);
      c_two_pass     : cover (done_now && head.cmd_last && (head.pass == 3'd1) &&
                              !aborted_q[head.cmd]);
      c_high_hoist   : cover (hoist_valid && (slot_live_q != slot_high_q));
      c_slot_late    : cover (hoist_take && passed_q[hoist.cmd]);
      c_slot_ended   : cover (pop && head.cmd_first && head.high && !entered_q[head.cmd]);
      c_slot_again   : cover (hoist_valid && restart[hoist.cmd]);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_page_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_order);
  a_page_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_owned);
  a_page_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_end);
  a_job_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_live);
  a_high_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) high_ready);
  a_hoist_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmd_take && cmd_i.high) |=> hoist_valid && (hoist.cmd == $past(cmd_i.slot)));
  a_hoist_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hoist_valid && !hoist_ready_i) |=> hoist_valid && $stable(hoist));
  a_hoist_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hoist_valid |-> (hoist.addr[8:0] == '0));
  a_hoist_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hoist_first);
  a_slot_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_request);
  a_slot_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_first);
  a_chain_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_ok);
  a_gen_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_ok);
  a_rec_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_ok);
  a_last_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_ok);
  a_proto_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) proto_ok);
  a_slot_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok);
  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_hold);
  a_job_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_base);
  a_base_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) base_ok);
`endif

endmodule
