// =============================================================================
// ew_bt_order_fv.sv
// Formal wrapper for walker job order and translation
// =============================================================================

module ew_bt_order_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    job_valid_i,
    input ew_job_t job_i,
    input logic    job_ready_i,
    input logic    mark_i,

    input logic                rd_req_ready_i,
    input logic    [1:0]       rd_rsp_valid_i,
    input ew_rd_rsp_t [1:0]    rd_rsp_i,

    input logic [(1<<EW_CMD_W)-1:0]                abort_i,
    input logic [(1<<EW_CMD_W)-1:0][EW_PASS_W-1:0] abort_pass_i,
    input logic [(1<<EW_CMD_W)-1:0][          1:0] abort_resp_i,
    input logic [(1<<EW_CMD_W)-1:0]                accept_i,

    input ew_cut_t cut_i,

    // First-key requests and the fetch planner passing on first jobs
    input logic                hoist_valid_i,
    input logic [EW_CMD_W-1:0] hoist_cmd_i,
    input logic                hoist_ready_i,
    input logic                first_pass_i,
    input logic [EW_CMD_W-1:0] first_pass_slot_i,

    // One block-table entry, fixed for the run
    input logic [EW_ADDR_W-1:0] watch_addr_i,
    input logic [         31:0] watch_value_i
);

  localparam int LINES = int'(CFG.bt_lines);
  localparam int CSLOT_W = (LINES > 1) ? $clog2(LINES) : 1;
  localparam logic [31:0] ENTRY_INVALID = '1;

  // ===========================================================================
  // Walker under test
  // ===========================================================================

  logic                           job_ready;
  logic                           job_valid;
  ew_job_t                        job;
  logic                           rd_req_valid;
  ew_rd_req_t                     rd_req;
  logic       [(1<<EW_CMD_W)-1:0] abort;

  // Fields that the walker neither reads nor writes only pass through its
  // registers, so they are tied off to keep the proof small
  ew_job_t job_in;

  always_comb begin
    job_in                = job_i;
    job_in.tok_lo         = '0;
    job_in.tok_hi         = '0;
    job_in.dcode          = '0;
    job_in.fp8            = 1'b0;
    job_in.rows           = '0;
    job_in.k_base         = '0;
    job_in.v_base         = '0;
    job_in.scale_base     = '0;
    job_in.page_shift     = '0;
    job_in.scale_shift    = '0;
    job_in.o_addr         = '0;
    job_in.lse_addr       = '0;
    job_in.susp_slot      = '0;
    job_in.susp_bank      = 1'b0;
    job_in.susp_bank_slot = '0;
    job_in.app_here       = 1'b0;
    job_in.app_tok        = '0;
    job_in.app_row        = '0;
  end

  ew_bt_walker #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid_i),
      .job_ready_o   (job_ready),
      .job_i         (job_in),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready_i),
      .job_o         (job),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .abort_i       (abort_i),
      .abort_pass_i  (abort_pass_i),
      .abort_resp_i  (abort_resp_i),
      .abort_o       (abort),
      .cut_i         (cut_i),
      .accept_i      (accept_i)
  );

  // ===========================================================================
  // Reset and history
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  logic                 live_q;
  logic                 job_wait_q;
  ew_job_t              job_in_q;
  ew_cut_t              cut_q;
  logic [EW_ADDR_W-1:0] watch_addr_q;
  logic [         31:0] watch_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      job_wait_q <= 1'b0;
    end else begin
      live_q     <= 1'b1;
      job_wait_q <= job_valid_i && !job_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    job_in_q      <= job_in;
    cut_q         <= cut_i;
    watch_addr_q  <= watch_addr_i;
    watch_value_q <= watch_value_i;
  end

  // ===========================================================================
  // Jobs in flight and the marked job
  // ===========================================================================

  logic          job_take;
  logic          job_out;
  logic          job_start;
  logic    [1:0] occupancy_q;
  logic          base_known_q;
  logic    [EW_ADDR_W-1:0] base_q;

  assign job_take  = job_valid_i && job_ready;
  assign job_out   = job_valid && job_ready_i;
  assign job_start = job_take && !job_stale(cut_i, job_in) && (job_in.cmd_first || job_in.resume);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q  <= '0;
      base_known_q <= 1'b0;
      base_q       <= '0;
    end else begin
      occupancy_q <= occupancy_q + 2'(job_take) - 2'(job_out);
      if (job_start) begin
        base_known_q <= 1'b1;
        base_q       <= job_in.bt_base;
      end
    end
  end

  // One taken job, picked by mark_i, is followed to the output
  logic    track_q;
  logic    [1:0] track_ahead_q;
  ew_job_t track_job_q;
  logic    track_out;

  assign track_out = track_q && job_out && (track_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      track_ahead_q <= '0;
    end else if (!track_q) begin
      if (job_take && mark_i) begin
        track_q       <= 1'b1;
        track_ahead_q <= occupancy_q - 2'(job_out);
      end
    end else if (job_out) begin
      if (track_ahead_q == '0) begin
        track_q <= 1'b0;
      end else begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!track_q && job_take && mark_i) begin
      track_job_q <= job_in;
    end
  end

  // ===========================================================================
  // Line reads
  // ===========================================================================

  // One record per cache slot of the line read handed to the fetch engine
  logic       [LINES-1:0]                line_out_q;
  logic       [LINES-1:0][EW_ADDR_W-1:0] line_addr_q;
  logic       [LINES-1:0][ EW_TAG_W-1:0] line_tag_q;
  logic                                  req_take;
  logic       [CSLOT_W-1:0]              req_cslot;
  logic       [      1:0][CSLOT_W-1:0]   rsp_cslot;

  assign req_take  = rd_req_valid && rd_req_ready_i;
  assign req_cslot = rd_req.tag[CSLOT_W-1:0];

  for (genvar k = 0; k < 2; k++) begin : g_lane
    assign rsp_cslot[k] = rd_rsp_i[k].tag[CSLOT_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_out_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (rd_rsp_valid_i[k]) begin
          line_out_q[rsp_cslot[k]] <= 1'b0;
        end
      end
      if (req_take) begin
        line_out_q[req_cslot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      line_addr_q[req_cslot] <= rd_req.addr;
      line_tag_q[req_cslot]  <= rd_req.tag;
    end
  end

  // ===========================================================================
  // Slot order at the fetch engine
  // ===========================================================================

  // The per-slot phases of ew_kv_hoist_fv, with the first job counted both
  // where the walker takes it and where it leaves
  localparam int SLOTS = 1 << EW_CMD_W;

  logic [SLOTS-1:0] shown_q;
  logic [SLOTS-1:0] taken_q;
  logic [SLOTS-1:0] entered_in_q;
  logic [SLOTS-1:0] entered_q;
  logic [SLOTS-1:0] passed_q;
  logic [SLOTS-1:0] restart;
  logic [SLOTS-1:0] passed_now;
  logic             hoist_take;
  logic             first_take;
  logic             first_in;

  assign hoist_take = hoist_valid_i && hoist_ready_i;
  assign first_take = job_valid_i && job_ready && job_in.cmd_first && job_in.high;
  assign first_in   = job_valid && job_ready_i && job.cmd_first && job.high;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      restart[c]    = taken_q[c] && passed_q[c];
      passed_now[c] = (passed_q[c] && !restart[c]) ||
                      (first_pass_i && (first_pass_slot_i == EW_CMD_W'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q      <= '0;
      taken_q      <= '0;
      entered_in_q <= '0;
      entered_q    <= '0;
      passed_q     <= '0;
    end else begin
      for (int c = 0; c < SLOTS; c++) begin
        shown_q[c]      <= (shown_q[c] && !restart[c]) ||
                           (hoist_valid_i && (hoist_cmd_i == EW_CMD_W'(c)));
        taken_q[c]      <= (taken_q[c] && !restart[c]) ||
                           (hoist_take && (hoist_cmd_i == EW_CMD_W'(c)));
        entered_in_q[c] <= (entered_in_q[c] && !restart[c]) ||
                           (first_take && (job_in.cmd == EW_CMD_W'(c)));
        entered_q[c]    <= (entered_q[c] && !restart[c]) ||
                           (first_in && (job.cmd == EW_CMD_W'(c)));
        passed_q[c]     <= passed_now[c];
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic                 job_hold;
  logic                 job_base;
  logic                 cut_hold;
  logic                 watch_fixed;
  logic [          1:0] rsp_legal;
  logic [EW_ADDR_W-1:0] rsp_offset0;
  logic [EW_ADDR_W-1:0] rsp_offset1;
  logic [          1:0] rsp_watch;

  // A job that needs translation belongs to the command of the last first or
  // resumed job, whose block-table base the walker keeps
  assign job_hold = !(live_q && job_wait_q) || (job_valid_i && (job_in == job_in_q));
  assign job_base = !job_take || job_in.ppage_ok || (job_in.err != EW_ST_OK)
                 || job_stale(cut_i, job_in)
                 || (job_in.cmd_first || job_in.resume)
                 || (base_known_q && (job_in.bt_base == base_q));

  // The cut is held until it is cleared, and clears only with the walker
  // empty, because it waits for the marker that follows every stale job
  assign cut_hold = !live_q || !cut_q.valid || (cut_i == cut_q)
                 || (!cut_i.valid && (occupancy_q == '0));

  assign watch_fixed = !live_q || ((watch_addr_i == watch_addr_q)
                                   && (watch_value_i == watch_value_q));

  assign rsp_offset0 = watch_addr_i - line_addr_q[rsp_cslot[0]];
  assign rsp_offset1 = watch_addr_i - line_addr_q[rsp_cslot[1]];
  assign rsp_watch[0] = (rsp_offset0 < EW_ADDR_W'(64)) && (rsp_offset0[1:0] == 2'd0);
  assign rsp_watch[1] = (rsp_offset1 < EW_ADDR_W'(64)) && (rsp_offset1[1:0] == 2'd0);

  // A line beat answers its own outstanding read and carries the watched entry
  assign rsp_legal[0] = !rd_rsp_valid_i[0]
                     || (line_out_q[rsp_cslot[0]] && (rd_rsp_i[0].tag == line_tag_q[rsp_cslot[0]])
                         && (!rsp_watch[0]
                             || (rd_rsp_i[0].data[32*rsp_offset0[5:2]+:32] == watch_value_i)));
  assign rsp_legal[1] = !rd_rsp_valid_i[1]
                     || (line_out_q[rsp_cslot[1]] && (rd_rsp_i[1].tag == line_tag_q[rsp_cslot[1]])
                         && (!rsp_watch[1]
                             || (rd_rsp_i[1].data[32*rsp_offset1[5:2]+:32] == watch_value_i)))
                        && (!rd_rsp_valid_i[0] || (rsp_cslot[0] != rsp_cslot[1]));

  // The scheduler's slot order (ew_sched_fv slot_request and slot_first),
  // and the planner passing on a first job once, after it has left
  logic slot_legal;

  assign slot_legal = (!hoist_valid_i || !taken_q[hoist_cmd_i] || passed_q[hoist_cmd_i]) &&
                      (!(job_valid_i && job_in.cmd_first && job_in.high) ||
                       (shown_q[job_in.cmd] && !entered_in_q[job_in.cmd])) &&
                      (!first_pass_i ||
                       (entered_q[first_pass_slot_i] && !passed_q[first_pass_slot_i]));

`ifdef FORMAL
  always_comb begin
    m_slot_legal  : assume (slot_legal);
    m_job_hold    : assume (job_hold);
    m_job_base    : assume (job_base);
    m_cut_hold    : assume (cut_hold);
    m_watch_fixed : assume (watch_fixed);
    m_rsp_legal   : assume (&rsp_legal);
  end
`else
  m_slot_legal : assume property (@(posedge clk_i) slot_legal);
  m_job_hold : assume property (@(posedge clk_i) job_hold);
  m_job_base : assume property (@(posedge clk_i) job_base);
  m_cut_hold : assume property (@(posedge clk_i) cut_hold);
  m_watch_fixed : assume property (@(posedge clk_i) watch_fixed);
  m_rsp_legal : assume property (@(posedge clk_i) &rsp_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic                 reset_quiet;
  logic                 in_flight;
  logic                 one_read;
  logic                 same_job;
  logic                 keeps_error;
  logic                 keeps_page;
  logic                 walked;
  logic [EW_ADDR_W-1:0] entry_addr;
  logic                 entry_right;
  ew_job_t              job_masked;
  ew_job_t              track_masked;

  // Every field but the translation and the error passes unchanged
  always_comb begin
    job_masked            = job;
    job_masked.ppage      = '0;
    job_masked.ppage_ok   = 1'b0;
    job_masked.err        = EW_ST_OK;
    job_masked.err_detail = '0;
    track_masked          = track_job_q;
    track_masked.ppage      = '0;
    track_masked.ppage_ok   = 1'b0;
    track_masked.err        = EW_ST_OK;
    track_masked.err_detail = '0;
  end

  // An output job is held until taken
  logic    out_wait_q;
  ew_job_t out_q;
  logic    out_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wait_q <= 1'b0;
    end else begin
      out_wait_q <= job_valid && !job_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= job;
  end

  assign out_hold = !out_wait_q || (job_valid && (job == out_q));

  // A high command's first job leaves only after its request was presented,
  // once per slot phase, as ew_kv_hoist_fv assumes
  logic slot_first;

  assign slot_first = !(job_valid && job.cmd_first && job.high) ||
                      (shown_q[job.cmd] && !entered_q[job.cmd]);

  assign reset_quiet = !job_ready && !job_valid && !rd_req_valid && (abort == '0);
  assign in_flight = occupancy_q == 2'(u_dut.head_valid_q) + 2'(u_dut.out_valid_q)
                                    + 2'(u_dut.skid_valid_q);
  assign one_read = !req_take || !line_out_q[req_cslot];
  assign same_job = !track_out || (job_masked == track_masked);
  assign keeps_error = !track_out || (track_job_q.err == EW_ST_OK)
                    || ((job.err == track_job_q.err) && (job.err_detail == track_job_q.err_detail));
  assign walked = !track_job_q.ppage_ok && job.ppage_ok;
  assign keeps_page = !track_out || !track_job_q.ppage_ok || (job.ppage == track_job_q.ppage);
  assign entry_addr = track_job_q.bt_base + {{(EW_ADDR_W - EW_LPAGE_W - 2) {1'b0}},
                                             track_job_q.lpage, 2'b00};
  assign entry_right = !track_out || !walked
                    || ((job.err == EW_ST_OK)
                        && ((entry_addr != watch_addr_i)
                            || ((job.ppage == watch_value_i) && (watch_value_i != ENTRY_INVALID))));

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_in_flight   : assert (in_flight);
      f_track_held  : assert (!track_q || (track_ahead_q < occupancy_q));
      f_one_read    : assert (one_read);
      f_same_job    : assert (same_job);
      f_keeps_error : assert (keeps_error);
      f_keeps_page  : assert (keeps_page);
      f_entry_right : assert (entry_right);
      f_slot_first  : assert (slot_first);
      f_out_hold    : assert (out_hold);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight);
  a_track_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_q |-> track_ahead_q < occupancy_q);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_read);
  a_same_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_job);
  a_keeps_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keeps_error);
  a_keeps_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keeps_page);
  a_entry_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_right);
  a_slot_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_first);
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_hold);
`endif

  // ===========================================================================
  // Strengthening for the induction
  // ===========================================================================

  localparam int LINE_W = EW_LPAGE_W - 4;

  // The marked job's place in the walker, oldest first: output, skid, lookup
  logic    at_out;
  logic    at_skid;
  logic    at_head;
  ew_job_t held_job;
  ew_job_t held_masked;
  logic    held_walked;
  logic    head_needs;
  logic    held_ok;
  logic    base_ok;
  logic    head_base_ok;
  logic    lines_ok;

  assign at_out  = track_q && u_dut.out_valid_q && (track_ahead_q == '0);
  assign at_skid = track_q && u_dut.skid_valid_q && (track_ahead_q == 2'd1);
  assign at_head = track_q && !at_out && !at_skid;

  always_comb begin
    held_job = at_out ? u_dut.out_q : at_skid ? u_dut.skid_q : u_dut.head_q;
    held_masked            = held_job;
    held_masked.ppage      = '0;
    held_masked.ppage_ok   = 1'b0;
    held_masked.err        = EW_ST_OK;
    held_masked.err_detail = '0;
  end

  assign held_walked = !track_job_q.ppage_ok && held_job.ppage_ok;

  assign held_ok = !track_q
      || ((!u_dut.skid_valid_q || u_dut.out_valid_q)
          && (!at_head || (u_dut.head_valid_q && (u_dut.head_q == track_job_q)))
          && (held_masked == track_masked)
          && ((track_job_q.err == EW_ST_OK)
              || ((held_job.err == track_job_q.err)
                  && (held_job.err_detail == track_job_q.err_detail)))
          && (!track_job_q.ppage_ok || (held_job.ppage == track_job_q.ppage))
          && (at_head || !held_walked
              || ((held_job.err == EW_ST_OK)
                  && ((entry_addr != watch_addr_i)
                      || ((held_job.ppage == watch_value_i)
                          && (watch_value_i != ENTRY_INVALID))))));

  assign base_ok = !base_known_q || (u_dut.bt_base_q == base_q);

  // The first jobs inside the walker are those taken and not yet out, each
  // after its slot's request
  logic slot_ok;

  always_comb begin
    slot_ok = 1'b1;
    for (int c = 0; c < SLOTS; c++) begin
      logic [1:0] held;
      held = 2'(u_dut.head_valid_q && u_dut.head_q.cmd_first && u_dut.head_q.high &&
                  (u_dut.head_q.cmd == EW_CMD_W'(c))) +
               2'(u_dut.out_valid_q && u_dut.out_q.cmd_first && u_dut.out_q.high &&
                  (u_dut.out_q.cmd == EW_CMD_W'(c))) +
               2'(u_dut.skid_valid_q && u_dut.skid_q.cmd_first && u_dut.skid_q.high &&
                  (u_dut.skid_q.cmd == EW_CMD_W'(c)));
      if ((held != 2'(entered_in_q[c] && !entered_q[c])) ||
          (entered_q[c] && !entered_in_q[c]) || (entered_in_q[c] && !shown_q[c]) ||
          (passed_q[c] && !entered_q[c])) begin
        slot_ok = 1'b0;
      end
    end
  end

  // A job in the lookup stage that needs translation uses the kept base
  assign head_needs = u_dut.head_valid_q && !u_dut.head_q.ppage_ok
                   && (u_dut.head_q.err == EW_ST_OK) && !job_stale(cut_i, u_dut.head_q);
  assign head_base_ok = !head_needs || (base_known_q && (u_dut.head_q.bt_base == base_q));

  // Every kept or awaited line of the present generation holds the table, and
  // the read range stays inside the table's lines
  always_comb begin
    lines_ok = (u_dut.limit_line_q[LINE_W] == 1'b0);
    for (int c = 0; c < LINES; c++) begin
      logic [EW_ADDR_W-1:0] line_addr;
      logic [EW_ADDR_W-1:0] offset;
      logic                 req_here;
      line_addr = u_dut.bt_base_q + {{(EW_ADDR_W - LINE_W - 6) {1'b0}}, u_dut.line_tag_q[c], 6'b0};
      offset    = watch_addr_i - line_addr;
      req_here  = u_dut.req_valid_q && (u_dut.req_q.tag[CSLOT_W-1:0] == CSLOT_W'(c));
      if (u_dut.line_busy_q[c] != (line_out_q[c] || req_here)) begin
        lines_ok = 1'b0;
      end
      if (line_out_q[c] && req_here) begin
        lines_ok = 1'b0;
      end
      if (u_dut.line_pend_q[c]
          && (!u_dut.line_busy_q[c] || u_dut.line_valid_q[c]
              || (line_out_q[c]
                  && ((line_addr_q[c] != line_addr)
                      || (line_tag_q[c] != {u_dut.gen_q, CSLOT_W'(c)})))
              || (req_here
                  && ((u_dut.req_q.addr != line_addr)
                      || (u_dut.req_q.tag != {u_dut.gen_q, CSLOT_W'(c)}))))) begin
        lines_ok = 1'b0;
      end
      if (u_dut.line_valid_q[c] && !u_dut.line_err_q[c]
          && (offset < EW_ADDR_W'(64)) && (offset[1:0] == 2'd0)
          && (u_dut.line_data_q[c][offset[5:2]] != watch_value_i)) begin
        lines_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_held_ok      : assert (held_ok);
      f_base_ok      : assert (base_ok);
      f_head_base_ok : assert (head_base_ok);
      f_lines_ok     : assert (lines_ok);
      f_slot_ok      : assert (slot_ok);
    end
  end
`else
  a_held_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) held_ok);
  a_base_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) base_ok);
  a_head_base_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) head_base_ok);
  a_lines_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) lines_ok);
  a_slot_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok);
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic cover_walked;
  logic cover_fault;
  logic cover_full;

  assign cover_walked = track_out && walked && (entry_addr == watch_addr_i);
  assign cover_fault  = track_out && (track_job_q.err == EW_ST_OK) && (job.err == EW_ST_PAGEFAULT)
                     && (entry_addr == watch_addr_i);
  assign cover_full   = occupancy_q == 2'd3;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_walked : cover (cover_walked);
      c_fault  : cover (cover_fault);
      c_full   : cover (cover_full);
      c_first  : cover (first_in && passed_q[job.cmd ^ EW_CMD_W'(1)]);
    end
  end
`else
  c_walked : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_walked);
  c_fault : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_fault);
  c_full : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_full);
  c_first : cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_in && passed_q[job.cmd ^ EW_CMD_W'(1)]);
`endif

endmodule
