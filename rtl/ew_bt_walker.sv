// =============================================================================
// ew_bt_walker.sv
// Block-table walker with a prefetching line cache
// =============================================================================

module ew_bt_walker
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
    parameter type     job_t    = ew_job_t,
    parameter type     rd_req_t = ew_rd_req_t,
    parameter type     rd_rsp_t = ew_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,

    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output rd_req_t       rd_req_o,
    input  logic    [1:0] rd_rsp_valid_i,
    // Only the tag, response code and data of a line beat are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_rsp_t [1:0] rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // A command abort applies to the jobs of its pass and later passes, which
    // carry a read error with its response code
    input  logic [(1<<EW_CMD_W)-1:0]                abort_i,
    input  logic [(1<<EW_CMD_W)-1:0][EW_PASS_W-1:0] abort_pass_i,
    input  logic [(1<<EW_CMD_W)-1:0][          1:0] abort_resp_i,
    output logic [(1<<EW_CMD_W)-1:0]                abort_o,

    // Commands accepted by the scheduler, whose aborts are kept from then on
    input logic [(1<<EW_CMD_W)-1:0] accept_i,

    input ew_cut_t cut_i
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int SLOTS = 1 << EW_CMD_W;
  localparam int LINES = int'(CFG.bt_lines);
  localparam int CSLOT_W = (LINES > 1) ? $clog2(LINES) : 1;
  localparam int GEN_W = EW_TAG_W - CSLOT_W;
  localparam int ENTRIES = 16;
  localparam int ENTRY_W = 32;
  localparam int LINE_W = EW_LPAGE_W - 4;  // line number within the table
  localparam int REQ_W = LINE_W + 1;  // one spare bit for the next-line count
  localparam int unsigned AHEAD = (LINES > 2) ? 2 : LINES - 1;

  localparam logic [ENTRY_W-1:0] ENTRY_INVALID = '1;
  localparam logic [EW_LPAGE_W:0] INLINE_PAGES = (EW_LPAGE_W + 1)'(4);

  typedef logic [ENTRIES-1:0][ENTRY_W-1:0] line_t;

  // ===========================================================================
  // State
  // ===========================================================================

  logic                                   run_q;

  // Lookup stage
  logic                                   head_valid_q;
  job_t                                   head_q;

  // Output buffer, the skid entry is never presented
  logic                                   out_valid_q;
  job_t                                   out_q;
  logic                                   skid_valid_q;
  job_t                                   skid_q;

  // Line cache, one line per cache slot by line number
  logic       [    LINES-1:0]             line_valid_q;
  logic       [    LINES-1:0]             line_pend_q;
  logic       [    LINES-1:0]             line_busy_q;
  logic       [    LINES-1:0]             line_err_q;
  logic       [    LINES-1:0][       1:0] line_resp_q;
  logic       [    LINES-1:0][LINE_W-1:0] line_tag_q;
  line_t      [    LINES-1:0]             line_data_q;
  logic       [    GEN_W-1:0]             gen_q;
  logic       [EW_ADDR_W-1:0]             bt_base_q;

  // Line read range
  logic                                   fetch_on_q;
  logic       [    REQ_W-1:0]             next_line_q;
  logic       [    REQ_W-1:0]             limit_line_q;

  // Line read request
  logic                                   req_valid_q;
  rd_req_t                                req_q;

  // Command slots, with the first pass that a slot's error applies to
  logic       [    SLOTS-1:0]                open_q;
  ew_status_e [    SLOTS-1:0]                err_q;
  logic       [    SLOTS-1:0][         31:0] detail_q;
  logic       [    SLOTS-1:0][EW_PASS_W-1:0] err_pass_q;
  logic       [    SLOTS-1:0]                abort_q;
  logic       [    SLOTS-1:0]                armed_q;

  // ===========================================================================
  // Lookup
  // ===========================================================================

  logic       [ EW_CMD_W-1:0]             head_slot;
  logic       [   LINE_W-1:0]             head_line;
  logic       [  CSLOT_W-1:0]             head_cslot;
  logic       [          3:0]             head_entry;
  logic       [  ENTRY_W-1:0]             head_value;
  logic                                   head_hit;
  ew_status_e                             slot_err;
  logic       [         31:0]             slot_detail;
  logic                                   slot_hit;
  logic                                   head_stale;
  logic                                   head_bypass;
  logic                                   head_go;
  logic                                   head_fault;
  logic                                   out_free;
  job_t                                   head_out;

  assign head_slot  = head_q.cmd;
  assign head_line  = head_q.lpage[EW_LPAGE_W-1:4];
  assign head_cslot = CSLOT_W'(head_line);
  assign head_entry = head_q.lpage[3:0];
  assign head_value = line_data_q[head_cslot][head_entry];
  assign head_hit   = line_valid_q[head_cslot] && (line_tag_q[head_cslot] == head_line);

  // The suspended task's aborts are dropped while its cut is held. One raised
  // before the cut may come from a page after it, which is read again after
  // the resume, and the scheduler stops a task that failed up to its cut.
  logic [SLOTS-1:0] cut_hold;
  logic [SLOTS-1:0] abort_live;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cut_hold[s] = cut_i.valid && !cut_i.cmd_last && (cut_i.cmd == EW_CMD_W'(s));
    end
  end

  assign abort_live = abort_i & ~cut_hold;

  // An abort in this cycle marks the job in the lookup stage but does not let
  // it pass early, which keeps abort_i off the path to job_ready_o. A job of
  // a pass before the abort's pass goes on as if there were none.
  assign slot_hit = (err_q[head_slot] != EW_ST_OK) && (head_q.pass >= err_pass_q[head_slot]);

  always_comb begin
    slot_err    = EW_ST_OK;
    slot_detail = '0;
    if (slot_hit) begin
      slot_err    = err_q[head_slot];
      slot_detail = detail_q[head_slot];
    end else if (abort_live[head_slot] && (head_q.pass >= abort_pass_i[head_slot])) begin
      slot_err    = EW_ST_RDERR;
      slot_detail = 32'(abort_resp_i[head_slot]);
    end
  end

  // A stale job or the marker goes on untranslated, with no line read and no fault
  assign head_stale = job_stale(cut_i, head_q);
  assign head_bypass = head_q.ppage_ok || (head_q.err != EW_ST_OK) || slot_hit || head_stale;
  assign out_free = !skid_valid_q;
  assign head_go = head_valid_q && out_free && (head_bypass || head_hit);

  always_comb begin
    head_out   = head_q;
    head_fault = 1'b0;
    if (head_stale) begin
      head_out = head_q;
    end else if (head_q.err != EW_ST_OK) begin
      head_out.ppage_ok = 1'b0;
    end else if (slot_err != EW_ST_OK) begin
      head_out.err        = slot_err;
      head_out.err_detail = slot_detail;
      head_out.ppage_ok   = 1'b0;
    end else if (!head_q.ppage_ok) begin
      if (line_err_q[head_cslot]) begin
        head_out.err        = EW_ST_RDERR;
        head_out.err_detail = 32'(line_resp_q[head_cslot]);
        head_fault          = 1'b1;
      end else if (head_value == ENTRY_INVALID) begin
        head_out.err        = EW_ST_PAGEFAULT;
        head_out.err_detail = 32'(head_q.lpage);
        head_fault          = 1'b1;
      end else begin
        head_out.ppage    = head_value;
        head_out.ppage_ok = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Job flow
  // ===========================================================================

  logic job_take;
  logic job_in_stale;
  logic cmd_start;
  logic pass_start;

  // A resumed task starts its read-ahead like a new command, because the
  // lines of the commands that ran in between have replaced its own.
  assign job_ready_o = run_q && (!head_valid_q || head_go);
  assign job_take = job_valid_i && job_ready_o;
  assign job_in_stale = job_stale(cut_i, job_i);
  assign cmd_start = job_take && !job_in_stale && (job_i.cmd_first || job_i.resume);
  assign pass_start   = job_take && !job_in_stale
                     && ((job_i.part_first && (job_i.part == '0)) || job_i.resume);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      head_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (job_take) begin
        head_valid_q <= 1'b1;
      end else if (head_go) begin
        head_valid_q <= 1'b0;
      end
      if (!out_valid_q || job_ready_i) begin
        out_valid_q  <= skid_valid_q || head_go;
        skid_valid_q <= 1'b0;
      end else if (head_go) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // A job held in the skid entry takes an abort, the presented job cannot
  function automatic job_t mark_abort(input job_t job, input logic [SLOTS-1:0] abort,
                                      input logic [SLOTS-1:0][EW_PASS_W-1:0] pass,
                                      input logic [SLOTS-1:0][1:0] resp);
    job_t marked;
    marked = job;
    if (abort[job.cmd] && (job.pass >= pass[job.cmd]) && (job.err == EW_ST_OK)) begin
      marked.err        = EW_ST_RDERR;
      marked.err_detail = 32'(resp[job.cmd]);
      marked.ppage_ok   = 1'b0;
    end
    return marked;
  endfunction

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      head_q <= job_i;
    end
    if (!out_valid_q || job_ready_i) begin
      out_q <= skid_valid_q ? mark_abort(skid_q, abort_live, abort_pass_i, abort_resp_i)
                            : head_out;
    end else if (skid_valid_q) begin
      skid_q <= mark_abort(skid_q, abort_live, abort_pass_i, abort_resp_i);
    end else if (head_go) begin
      skid_q <= head_out;
    end
  end

  assign job_valid_o = out_valid_q;
  assign job_o       = out_q;

  // ===========================================================================
  // Command slots and faults
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        err_q[s] <= EW_ST_OK;
      end
      detail_q   <= '0;
      err_pass_q <= '0;
      abort_q    <= '0;
      armed_q    <= '0;
    end else begin
      abort_q <= '0;

      // A command's first job can wait behind other commands' jobs long after
      // its acceptance, so an abort is kept from the acceptance on. An abort
      // of a slot that has neither is a late one of the slot's last command.
      for (int s = 0; s < SLOTS; s++) begin
        if (accept_i[s]) begin
          armed_q[s]    <= 1'b1;
          err_q[s]      <= EW_ST_OK;
          detail_q[s]   <= '0;
          err_pass_q[s] <= '0;
        end
      end

      // An abort from an earlier pass replaces the one held
      for (int s = 0; s < SLOTS; s++) begin
        if ((open_q[s] || armed_q[s]) && abort_live[s]
            && ((err_q[s] == EW_ST_OK) || (abort_pass_i[s] < err_pass_q[s]))) begin
          err_q[s]      <= EW_ST_RDERR;
          detail_q[s]   <= 32'(abort_resp_i[s]);
          err_pass_q[s] <= abort_pass_i[s];
        end
      end

      // Every job after a fault is later in page order, whatever its pass
      if (head_go && head_fault) begin
        err_q[head_slot]      <= head_out.err;
        detail_q[head_slot]   <= head_out.err_detail;
        err_pass_q[head_slot] <= '0;
        abort_q[head_slot]    <= 1'b1;
      end

      // A held cut clears the task's error, including one taken from a page
      // after the cut just before the cut was registered
      for (int s = 0; s < SLOTS; s++) begin
        if (cut_hold[s]) begin
          err_q[s]      <= EW_ST_OK;
          detail_q[s]   <= '0;
          err_pass_q[s] <= '0;
        end
      end

      // A stale last job leaves the slot open for the resumed jobs
      if (head_go && head_q.cmd_last && !head_stale) begin
        open_q[head_slot]     <= 1'b0;
        err_q[head_slot]      <= EW_ST_OK;
        detail_q[head_slot]   <= '0;
        err_pass_q[head_slot] <= '0;
      end

      // A resumed task keeps an error taken after its cut was cleared
      if (cmd_start) begin
        open_q[job_i.cmd] <= 1'b1;
        if (job_i.cmd_first) begin
          armed_q[job_i.cmd] <= 1'b0;
        end
        if (job_i.cmd_first && !armed_q[job_i.cmd]) begin
          err_q[job_i.cmd]      <= EW_ST_OK;
          detail_q[job_i.cmd]   <= '0;
          err_pass_q[job_i.cmd] <= '0;
        end
      end
    end
  end

  assign abort_o = abort_q;

  // ===========================================================================
  // Line read range
  // ===========================================================================

  // A pass starts on inline pages, so its first line read is for page lpage + 4.
  // A task resumed past its inline pages reads from its own first page.
  logic [EW_LPAGE_W:0] start_page;
  logic [   REQ_W-1:0] start_line;
  logic [   REQ_W-1:0] start_end_line;
  logic [   REQ_W-1:0] head_end_line;
  logic [   REQ_W-1:0] head_line_w;
  logic                head_wants;
  logic                head_behind;
  logic                head_held;

  assign start_page = {1'b0, job_i.lpage} + ((job_i.resume && !job_i.ppage_ok) ? '0 : INLINE_PAGES);
  assign start_line = start_page[EW_LPAGE_W:4];
  assign start_end_line = REQ_W'(job_i.lpage_end[EW_LPAGE_W-1:4]);
  assign head_end_line = REQ_W'(head_q.lpage_end[EW_LPAGE_W-1:4]);
  assign head_line_w = REQ_W'(head_line);
  assign head_wants = head_valid_q && !head_bypass;
  // The range also moves back when the head's own line was passed over while
  // a dropped fill kept its cache slot busy.
  assign head_held = (line_valid_q[head_cslot] || line_pend_q[head_cslot])
                  && (line_tag_q[head_cslot] == head_line);
  assign head_behind = (next_line_q < head_line_w) || (next_line_q > head_line_w + REQ_W'(AHEAD))
                    || ((next_line_q > head_line_w) && !head_held);

  function automatic logic [REQ_W-1:0] ahead_limit(input logic [REQ_W-1:0] line,
                                                   input logic [REQ_W-1:0] end_line);
    logic [REQ_W-1:0] reach;
    reach = line + REQ_W'(AHEAD);
    return (reach > end_line) ? end_line : reach;
  endfunction

  // ===========================================================================
  // Line reads
  // ===========================================================================

  logic [CSLOT_W-1:0] next_cslot;
  logic               next_held;
  logic               want_line;
  logic               skip_line;
  logic               issue_line;
  logic               req_free;

  assign next_cslot = CSLOT_W'(next_line_q);
  assign next_held  = (line_valid_q[next_cslot] || line_pend_q[next_cslot])
                   && (line_tag_q[next_cslot] == next_line_q[LINE_W-1:0]);
  assign req_free = !req_valid_q || rd_req_ready_i;
  assign want_line = fetch_on_q && (next_line_q <= limit_line_q) && !cmd_start;
  assign skip_line = want_line && next_held;
  assign issue_line = want_line && !next_held && !line_busy_q[next_cslot] && req_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_on_q   <= 1'b0;
      next_line_q  <= '0;
      limit_line_q <= '0;
      req_valid_q  <= 1'b0;
    end else begin
      if (issue_line) begin
        req_valid_q <= 1'b1;
      end else if (rd_req_ready_i) begin
        req_valid_q <= 1'b0;
      end

      if (skip_line || issue_line) begin
        next_line_q <= next_line_q + 1'b1;
      end

      // The lookup stage pulls the range up to its own line
      if (head_wants) begin
        fetch_on_q   <= 1'b1;
        limit_line_q <= ahead_limit(head_line_w, head_end_line);
        if (head_behind) begin
          next_line_q <= head_line_w;
        end
      end

      if (head_go && head_fault) begin
        fetch_on_q <= 1'b0;
      end

      // A new pass reads ahead from its first page after the inline ones
      if (pass_start) begin
        fetch_on_q   <= (start_page <= {1'b0, job_i.lpage_end});
        next_line_q  <= start_line;
        limit_line_q <= ahead_limit(start_line, start_end_line);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start) begin
      bt_base_q <= job_i.bt_base;
    end
    if (issue_line) begin
      req_q      <= '0;
      req_q.addr <= bt_base_q + {{(EW_ADDR_W - REQ_W - 6) {1'b0}}, next_line_q, 6'b0};
      req_q.len  <= 2'd0;
      req_q.tag  <= {gen_q, next_cslot};
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  // ===========================================================================
  // Line fills
  // ===========================================================================

  logic [1:0][CSLOT_W-1:0] rsp_cslot;
  logic [1:0][  GEN_W-1:0] rsp_gen;
  logic [1:0]              rsp_keep;

  for (genvar k = 0; k < 2; k++) begin : g_lane
    assign rsp_cslot[k] = rd_rsp_i[k].tag[CSLOT_W-1:0];
    assign rsp_gen[k] = rd_rsp_i[k].tag[EW_TAG_W-1:CSLOT_W];
    assign rsp_keep[k]  = rd_rsp_valid_i[k] && line_pend_q[rsp_cslot[k]]
                       && (rsp_gen[k] == gen_q) && !cmd_start;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_pend_q  <= '0;
      line_busy_q  <= '0;
      line_err_q   <= '0;
      line_resp_q  <= '0;
      line_tag_q   <= '0;
      gen_q        <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (rd_rsp_valid_i[k]) begin
          line_busy_q[rsp_cslot[k]] <= 1'b0;
        end
        if (rsp_keep[k]) begin
          line_valid_q[rsp_cslot[k]] <= 1'b1;
          line_pend_q[rsp_cslot[k]]  <= 1'b0;
          line_err_q[rsp_cslot[k]]   <= (rd_rsp_i[k].resp != EW_RESP_OKAY);
          line_resp_q[rsp_cslot[k]]  <= rd_rsp_i[k].resp;
        end
      end

      if (issue_line) begin
        line_valid_q[next_cslot] <= 1'b0;
        line_pend_q[next_cslot]  <= 1'b1;
        line_busy_q[next_cslot]  <= 1'b1;
        line_tag_q[next_cslot]   <= next_line_q[LINE_W-1:0];
      end

      // Fills still in flight land later and are dropped by their generation
      if (cmd_start) begin
        line_valid_q <= '0;
        line_pend_q  <= '0;
        gen_q        <= gen_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (rsp_keep[k]) begin
        line_data_q[rsp_cslot[k]] <= line_t'(rd_rsp_i[k].data);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_job_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_valid_o && !job_ready_i) |=> (job_valid_o && $stable(job_o)));
  a_req_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(rd_req_o)));
  a_err_untranslated : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_valid_o && (job_o.err != EW_ST_OK)) |-> !job_o.ppage_ok);
  a_ok_translated : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_valid_o && (job_o.err == EW_ST_OK) && !job_stale(cut_i, job_o)) |-> job_o.ppage_ok);
  a_stale_no_fault : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_go && head_stale) |-> !head_fault);
  a_stale_no_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_valid_q && head_stale) |-> !head_wants);

  // A stale job leaves its slot's state as it was
  logic                stale_went_q;
  logic [EW_CMD_W-1:0] stale_slot_q;
  logic                stale_open_q;
  ew_status_e          stale_err_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_went_q <= 1'b0;
    end else begin
      stale_went_q <= head_go && head_stale && !abort_live[head_slot]
                      && !(cut_hold[head_slot] && (err_q[head_slot] != EW_ST_OK));
    end
  end
  always_ff @(posedge clk_i) begin
    stale_slot_q <= head_slot;
    stale_open_q <= open_q[head_slot];
    stale_err_q  <= err_q[head_slot];
  end
  a_stale_keeps_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stale_went_q |-> (open_q[stale_slot_q] == stale_open_q)
                     && (err_q[stale_slot_q] == stale_err_q));
  a_marker_untouched : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_go && head_q.susp) |-> (head_out == head_q));
  a_abort_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(abort_o));
  a_fill_owned0 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i[0] |-> line_busy_q[rsp_cslot[0]]);
  a_fill_owned1 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i[1] |-> line_busy_q[rsp_cslot[1]]);
  a_fill_lanes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&rd_rsp_valid_i) |-> (rsp_cslot[0] != rsp_cslot[1]));
  a_pend_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (line_pend_q & ~line_busy_q) == '0);
  a_pend_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (line_pend_q & line_valid_q) == '0);
  a_issue_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_line |-> !line_busy_q[next_cslot]);
  a_head_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_valid_q && !head_go) |=> (head_valid_q && $stable(head_q)));
`endif
  // verilog_format: on

endmodule
