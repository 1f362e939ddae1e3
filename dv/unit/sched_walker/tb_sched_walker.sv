// =============================================================================
// tb_sched_walker.sv
// Scheduler and block-table walker unit testbench
// =============================================================================

module tb_sched_walker;
  import ew_pkg::*;

`ifdef EW_TB_SMALL
  localparam ew_cfg_t CFG = EW_CFG_SMALL;
`else
  localparam ew_cfg_t CFG = EW_CFG_DEFAULT;
`endif
  localparam int SLOTS = 1 << EW_CMD_W;
  localparam longint MAX_CYCLE = 400000;
  localparam int STALL_MAX = 4000;
  localparam logic [15:0] PART_DEFAULT = 16'd64;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  int     job_ready_pct;
  int     pass_ready_pct;
  int     rd_ready_pct;
  int     lat_min;
  int     lat_max;
  int     rsp_pct;
  int     cmd_gap_pct;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic                      cmd_valid;
  logic                      cmd_ready;
  ew_cmd_t                   cmd;
  logic                      pass_valid;
  logic                      pass_ready;
  ew_pass_t                  pass;
  logic                      sj_valid;
  logic                      sj_ready;
  ew_job_t                   sj;
  logic                      wj_valid;
  logic                      wj_ready;
  ew_job_t                   wj;
  logic                      rq_valid;
  logic                      rq_ready;
  ew_rd_req_t                rq;
  logic       [         1:0] rs_valid;
  ew_rd_rsp_t [         1:0] rs;
  logic       [   SLOTS-1:0] abort_walk;
  logic       [   SLOTS-1:0] abort_fetch;
  logic       [   SLOTS-1:0]                abort_query;
  logic       [   SLOTS-1:0][EW_PASS_W-1:0] query_pass;
  logic       [   SLOTS-1:0][          1:0] query_resp;
  logic       [   SLOTS-1:0]                accept;
  logic       [   SLOTS-1:0]                walk_abort;
  logic       [   SLOTS-1:0][EW_PASS_W-1:0] walk_pass;
  logic       [   SLOTS-1:0][          1:0] walk_resp;

  // Preemption side, driven by the output array model below
  logic       [        31:0] starve_limit;
  logic       [        15:0] starve_pages;
  logic                      susp_req;
  logic       [EW_CMD_W-1:0] susp_cmd;
  ew_cut_t                   cut;
  logic                      cut_clear;
  logic                      marker_done;
  logic                      marker_fail;
  logic                      fail_bit;
  logic       [   SLOTS-1:0] app_abort;
  logic                      page_done;
  ew_job_t                   page_done_job;
  logic                      save_done;
  logic       [         1:0] save_slot;
  logic                      save_bank;
  logic       [         1:0] save_bank_slot;
  logic                      hoist_valid;
  logic                      hoist_ready;
  ew_hoist_t                 hoist;
  logic                      stat_preempt;
  logic                      stat_resume;

  ew_sched #(
      .CFG   (CFG),
      .cmd_t (ew_cmd_t),
      .pass_t(ew_pass_t),
      .job_t (ew_job_t)
  ) u_sched (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .part_default_i  (PART_DEFAULT),
      .pass_valid_o    (pass_valid),
      .pass_ready_i    (pass_ready),
      .pass_o          (pass),
      .job_valid_o     (sj_valid),
      .job_ready_i     (sj_ready),
      .job_o           (sj),
      .abort_i         (abort_walk | abort_fetch | abort_query),
      .app_abort_i     (app_abort),
      .starve_limit_i  (starve_limit),
      .starve_pages_i  (starve_pages),
      .susp_req_o      (susp_req),
      .susp_cmd_o      (susp_cmd),
      .cut_i           (cut),
      .cut_clear_o     (cut_clear),
      .marker_done_i   (marker_done),
      .marker_fail_i   (marker_fail),
      .page_done_i     (page_done),
      .page_done_job_i (page_done_job),
      .save_done_i     (save_done),
      .save_slot_i     (save_slot),
      .save_bank_i     (save_bank),
      .save_bank_slot_i(save_bank_slot),
      .hoist_valid_o   (hoist_valid),
      .hoist_ready_i   (hoist_ready),
      .hoist_o         (hoist),
      .stat_preempt_o  (stat_preempt),
      .stat_resume_o   (stat_resume)
  );

  ew_bt_walker #(
      .CFG     (CFG),
      .job_t   (ew_job_t),
      .rd_req_t(ew_rd_req_t),
      .rd_rsp_t(ew_rd_rsp_t)
  ) u_bt_walker (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_valid_i   (sj_valid),
      .job_ready_o   (sj_ready),
      .job_i         (sj),
      .job_valid_o   (wj_valid),
      .job_ready_i   (wj_ready),
      .job_o         (wj),
      .rd_req_valid_o(rq_valid),
      .rd_req_ready_i(rq_ready),
      .rd_req_o      (rq),
      .rd_rsp_valid_i(rs_valid),
      .rd_rsp_i      (rs),
      .abort_i       (walk_abort),
      .abort_pass_i  (walk_pass),
      .abort_resp_i  (walk_resp),
      .abort_o       (abort_walk),
      .accept_i      (accept),
      .cut_i         (cut)
  );

  // Acceptance by the scheduler, as the top forms it
  always_comb begin
    accept = '0;
    if (cmd_valid && cmd_ready) accept[cmd.slot] = 1'b1;
  end

  // The walker's aborts as the top combines them. An append or fetch abort
  // stops the whole command, a query abort its pass and later passes.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      walk_abort[s] = abort_fetch[s] || app_abort[s] || abort_query[s];
      walk_pass[s]  = (abort_fetch[s] || app_abort[s]) ? '0 : query_pass[s];
      walk_resp[s]  = (abort_fetch[s] || app_abort[s]) ? EW_RESP_OKAY : query_resp[s];
    end
  end

  // ===========================================================================
  // Block-table memory
  // ===========================================================================

  logic [31:0] bt_mem  [longint];
  logic [ 1:0] line_err[longint];

  function automatic logic [31:0] entry_at(longint addr);
    if (bt_mem.exists(addr)) begin
      return bt_mem[addr];
    end
    return {16'hA5A5, addr[17:2]};
  endfunction

  typedef struct {
    longint              addr;
    logic [EW_TAG_W-1:0] tag;
    longint              due;
  } pend_t;

  pend_t pend_q     [$];
  int    line_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_q.delete();
      rq_ready <= 1'b0;
      rs_valid <= '0;
    end else begin
      if (rq_valid && rq_ready) begin
        pend_t p;
        if (rq.addr[5:0] != 0 || rq.len != 0) begin
          $display("ERROR %0d: bad line read addr %h len %0d", cycle, rq.addr, rq.len);
          errors++;
        end
        p.addr = longint'(rq.addr);
        p.tag  = rq.tag;
        p.due  = cycle + longint'($urandom_range(lat_max, lat_min));
        pend_q.push_back(p);
        line_reads++;
      end
      rq_ready <= ($urandom_range(99) < rd_ready_pct);

      // Up to two lines return per cycle, any due one, so out of order
      begin
        logic       [1:0] v;
        ew_rd_rsp_t [1:0] r;
        v = '0;
        r = '0;
        for (int lane = 0; lane < 2; lane++) begin
          int due_idx[$];
          due_idx.delete();
          for (int i = 0; i < pend_q.size(); i++) begin
            if (pend_q[i].due <= cycle) due_idx.push_back(i);
          end
          if (due_idx.size() > 0 && $urandom_range(99) < rsp_pct) begin
            int    pick;
            pend_t p;
            pick = due_idx[$urandom_range(due_idx.size()-1)];
            p    = pend_q[pick];
            pend_q.delete(pick);
            v[lane]      = 1'b1;
            r[lane].tag  = p.tag;
            r[lane].beat = 2'd0;
            r[lane].last = 1'b1;
            r[lane].resp = line_err.exists(p.addr) ? line_err[p.addr] : EW_RESP_OKAY;
            for (int e = 0; e < 16; e++) begin
              r[lane].data[32*e+:32] = entry_at(p.addr + 4 * e);
            end
          end
        end
        rs_valid <= v;
        rs       <= r;
      end
    end
  end

  // ===========================================================================
  // Expected streams
  // ===========================================================================

  class exp_cmd;
    ew_cmd_t           cmd;
    ew_job_t           jobs                                             [$];
    ew_pass_t          passes                                           [$];
    int                fault_idx;
    int                abort_after;
    longint            abort_edge;
    int                abort_idx;  // job whose page the abort stands for
    bit                abort_app;  // the abort came from the append writer
    bit                abort_query;  // the abort came from a failed query
    int                abort_pass;  // first pass a query abort stops
    logic       [ 1:0] abort_resp;
    int                pend_idx;
    int                err_idx;  // job that first carried err_seen
    bit                failed;  // a page up to now carried an error at the output array
    int                out_count;
    int                pass_count;
    int                final_pass;
    bit                done;
    bit                err_seen;
    ew_status_e        err_code;
    logic       [31:0] err_detail;
    // Preemption bookkeeping
    int                pres_pass;
    int                done_idx;  // last job accumulated by the model
    int                cut_idx;  // job of the cut page, -1 for none
    bit                suspended;  // between the cut and the resume job
    bit                cleared;  // the cut was cleared, resume may come
    bit                resume_pass_due;
    int                resume_pass;
    bit                saved;  // the store holds images of this task
    logic       [ 1:0] slot_acc;
    bit                slot_bank;
    logic       [ 1:0] slot_bank_idx;
    int                pages_since_resume;
    bit                starve_checked;
    longint            first_susp;
    bit                starve_on;
    int                model_pages;
    bit                rtl_suspended;
    int                suspends;
    int                resumes;
    bit                last_out;  // its last job has left the walker
    longint            done_cycle;  // cycle its last page was accumulated
  endclass

  function automatic void build_expect(exp_cmd c);
    ew_desc_t d;
    int       groups;
    int       tokens;
    int       rows_all;
    int       passes;
    longint   len;
    longint   last_page;
    longint   first;
    longint   wstart;
    longint   dim;
    int       jidx;
    longint   part_size;
    longint   app_pos;
    d           = c.cmd.desc;
    part_size   = longint'(d.part_pages);
    groups      = int'(d.groups);
    tokens      = int'(d.tokens);
    rows_all    = groups * tokens;
    passes      = (rows_all + 7) / 8;
    len         = longint'(d.len);
    last_page   = (len - 1) / 16;
    first       = (longint'(d.first_page) > last_page) ? last_page : longint'(d.first_page);
    wstart      = len - longint'(tokens) - longint'(d.window) + 1;
    dim         = 64 << d.dcode;
    app_pos     = len - longint'(tokens);
    jidx        = 0;
    c.fault_idx = -1;
    c.jobs.delete();
    c.passes.delete();
    for (int p = 0; p < passes; p++) begin
      ew_pass_t ps;
      int       rows;
      rows         = (rows_all - 8 * p > 8) ? 8 : rows_all - 8 * p;
      ps           = '0;
      ps.cmd       = c.cmd.slot;
      ps.pass      = EW_PASS_W'(p);
      ps.rows      = 4'(rows);
      ps.tok0      = 3'((8 * p) / groups);
      ps.head0     = 3'((8 * p) % groups);
      ps.groups    = d.groups;
      ps.tokens    = d.tokens;
      ps.dcode     = d.dcode;
      ps.len       = EW_LEN_W'(len);
      ps.mask_mode = d.mask_mode;
      ps.window_en = d.window_en;
      ps.window    = (longint'(d.window) > 131072) ? EW_LEN_W'(131072) : EW_LEN_W'(d.window);
      ps.tree      = d.tree;
      ps.scale_c   = d.scale_c;
      ps.q_addr    = d.q_addr + EW_ADDR_W'(longint'(p) * 16 * dim);
      c.passes.push_back(ps);
      for (longint pg = first; pg <= last_page; pg++) begin
        ew_job_t e;
        longint  idx;
        idx = pg - first;
        e = '0;
        e.cmd = c.cmd.slot;
        e.pass = EW_PASS_W'(p);
        e.lpage = EW_LPAGE_W'(pg);
        e.lpage_end = EW_LPAGE_W'(last_page);
        e.tok_lo = (d.window_en && wstart > 0 && pg == wstart / 16) ? 4'(wstart % 16) : 4'd0;
        e.tok_hi = (pg == last_page) ? 4'((len - 1) % 16) : 4'd15;
        e.cmd_first = (jidx == 0);
        e.part = (part_size == 0) ? '0 : EW_LPAGE_W'(idx / part_size);
        e.part_first = (part_size == 0) ? (pg == first) : (idx % part_size == 0);
        e.part_last = (pg == last_page) || ((part_size != 0) && (idx % part_size == part_size - 1));
        e.pass_last = (pg == last_page);
        e.cmd_last = (pg == last_page) && (p == passes - 1);
        e.high = c.cmd.high;
        e.dcode = d.dcode;
        e.fp8 = d.fp8;
        e.rows = 4'(rows);
        e.bt_base = d.bt_base;
        e.k_base = d.k_base;
        e.v_base = d.v_base;
        e.scale_base = d.scale_base;
        e.page_shift = d.page_shift;
        e.scale_shift = d.scale_shift;
        e.o_addr = d.o_addr + EW_ADDR_W'(longint'(p) * 16 * dim);
        e.lse_addr = d.lse_addr + EW_ADDR_W'(32 * p);
        e.err = EW_ST_OK;
        if (d.append && pg >= app_pos / 16) begin
          e.app_here = 1'b1;
          e.app_tok  = (pg == app_pos / 16) ? 4'(app_pos % 16) : 4'd0;
          e.app_row  = (pg == app_pos / 16) ? 3'd0 : 3'(16 - app_pos % 16);
        end
        if (idx < 4) begin
          e.ppage    = d.inline_page[idx];
          e.ppage_ok = 1'b1;
        end else begin
          longint        laddr;
          logic   [31:0] ent;
          laddr = longint'(d.bt_base) + 64 * (pg / 16);
          ent   = entry_at(longint'(d.bt_base) + 4 * pg);
          if (line_err.exists(laddr)) begin
            e.err        = EW_ST_RDERR;
            e.err_detail = 32'(line_err[laddr]);
          end else if (ent == '1) begin
            e.err        = EW_ST_PAGEFAULT;
            e.err_detail = 32'(pg);
          end else begin
            e.ppage    = ent;
            e.ppage_ok = 1'b1;
          end
          if (e.err != EW_ST_OK && c.fault_idx < 0) c.fault_idx = jidx;
        end
        c.jobs.push_back(e);
        jidx++;
      end
    end
  endfunction

  // ===========================================================================
  // Command driver
  // ===========================================================================

  // Commands wait by class, and a queued high command is offered ahead of a
  // normal one, replacing it while it waits, as the command processor does.
  typedef struct {
    ew_cmd_t cmd;
    int      abort_after;
  } pend_cmd_t;

  pend_cmd_t norm_q     [    $];
  pend_cmd_t high_q     [    $];
  pend_cmd_t offered;
  exp_cmd    by_slot    [SLOTS];
  exp_cmd    all_q      [    $];
  int        accepted;
  int        finished;
  int        high_takes;
  ew_hoist_t hoist_exp_q[    $];

  // A slot is reused only once its last pass request has been taken too
  // A STARVE_PAGES of 0 guarantees one page
  function automatic int starve_need();
    return (starve_pages == '0) ? 1 : int'(starve_pages);
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < SLOTS; s++) begin
      if (by_slot[s] == null) return s;
      // A finished task still under its suspend keeps its slot, as the
      // completion record would hold it
      if (by_slot[s].done && by_slot[s].pass_count == by_slot[s].final_pass + 1
          && (cycle - by_slot[s].done_cycle > 8) && !(susp_open && susp_task == by_slot[s])) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic int queued();
    return norm_q.size() + high_q.size();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      bit offer_new;
      offer_new = 1'b0;
      if (cmd_valid && cmd_ready) begin
        exp_cmd c;
        c               = new();
        c.cmd           = cmd;
        c.abort_after   = offered.abort_after;
        c.abort_edge    = -1;
        c.abort_idx     = -1;
        c.abort_query   = 1'b0;
        c.abort_pass    = 0;
        c.abort_resp    = EW_RESP_OKAY;
        c.pend_idx      = -1;
        c.err_idx       = -1;
        c.failed        = 1'b0;
        c.out_count     = 0;
        c.pass_count    = 0;
        c.final_pass    = -1;
        c.done          = 1'b0;
        c.done_cycle    = -1;
        c.err_seen      = 1'b0;
        c.pres_pass     = -1;
        c.done_idx      = -1;
        c.cut_idx       = -1;
        c.suspended     = 1'b0;
        c.cleared       = 1'b0;
        c.saved         = 1'b0;
        c.starve_on     = 1'b0;
        c.model_pages   = 0;
        c.rtl_suspended = 1'b0;
        c.suspends      = 0;
        c.resumes       = 0;
        build_expect(c);
        all_q.push_back(c);
        by_slot[cmd.slot] = c;
        accepted++;
        if (cmd.high) begin
          ew_hoist_t h;
          h.cmd  = cmd.slot;
          h.addr = cmd.desc.k_base + (EW_ADDR_W'(cmd.desc.inline_page[0]) << cmd.desc.page_shift);
          hoist_exp_q.push_back(h);
          high_takes++;
        end
        offer_new = 1'b1;
      end else if (!cmd_valid) begin
        offer_new = 1'b1;
      end else if (!cmd.high && high_q.size() > 0) begin
        // The waiting normal command goes back to the head of its queue
        norm_q.push_front(offered);
        offer_new = 1'b1;
      end
      if (offer_new) begin
        int s;
        s = free_slot();
        if (s >= 0 && queued() > 0 && ($urandom_range(
                99
            ) >= cmd_gap_pct || high_q.size() > 0)) begin
          offered = (high_q.size() > 0) ? high_q.pop_front() : norm_q.pop_front();
          offered.cmd.slot = EW_CMD_W'(s);
          cmd       <= offered.cmd;
          cmd_valid <= 1'b1;
        end else begin
          cmd_valid <= 1'b0;
        end
      end
    end
  end

  // First key requests, one per high command in acceptance order
  always @(posedge clk) begin
    if (!rst_n) begin
      hoist_ready <= 1'b0;
    end else begin
      if (hoist_valid && hoist_ready) begin
        if (hoist_exp_q.size() == 0) begin
          $display("ERROR %0d: first key request with no high command", cycle);
          errors++;
        end else begin
          ew_hoist_t h;
          h = hoist_exp_q.pop_front();
          if (hoist != h) begin
            $display("ERROR %0d: first key request cmd %0d addr %h, expected cmd %0d addr %h",
                     cycle, hoist.cmd, hoist.addr, h.cmd, h.addr);
            errors++;
          end
        end
      end
      hoist_ready <= ($urandom_range(99) < hoist_pct);
    end
  end

  // ===========================================================================
  // Pass monitor
  // ===========================================================================

  function automatic void show_pass(string tag, ew_pass_t p);
    $display("  %s cmd %0d pass %0d rows %0d tok0 %0d head0 %0d G %0d T %0d d %0d len %0d mask %0d",
             tag, p.cmd, p.pass, p.rows, p.tok0, p.head0, p.groups, p.tokens, p.dcode, p.len,
             p.mask_mode);
    $display("      win %0d/%0d tree %h c %h q %h", p.window_en, p.window, p.tree, p.scale_c,
             p.q_addr);
  endfunction

  logic pass_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_ready <= 1'b0;
      pass_hold  <= 1'b0;
    end else begin
      if (pass_valid && !pass_hold) begin
        exp_cmd c;
        c = by_slot[pass.cmd];
        if (c != null) c.pres_pass = int'(pass.pass);
      end
      if (pass_valid && pass_ready) begin
        exp_cmd c;
        c = by_slot[pass.cmd];
        if (c == null) begin
          $display("ERROR %0d: pass request for no accepted command", cycle);
          errors++;
        end else begin
          if (c.resume_pass_due && int'(pass.pass) == c.resume_pass) begin
            c.pass_count      = c.resume_pass;
            c.resume_pass_due = 1'b0;
          end
          if (int'(pass.pass) != c.pass_count || c.pass_count >= c.passes.size()) begin
            $display("ERROR %0d: cmd %0d pass %0d out of order (expected %0d)", cycle, pass.cmd,
                     pass.pass, c.pass_count);
            errors++;
          end else if (pass != c.passes[c.pass_count]) begin
            $display("ERROR %0d: pass %0d fields", cycle, pass.pass);
            show_pass("got", pass);
            show_pass("exp", c.passes[c.pass_count]);
            errors++;
          end
          c.pass_count++;
        end
      end
      pass_hold  <= pass_valid && !pass_ready;
      pass_ready <= ($urandom_range(99) < pass_ready_pct);

      // A job leaves the scheduler only after its pass request was presented
      if (sj_valid && sj_ready && !sj.susp) begin
        exp_cmd c;
        c = by_slot[sj.cmd];
        if (c == null || c.pres_pass < int'(sj.pass)) begin
          $display("ERROR %0d: job of cmd %0d pass %0d before its pass request", cycle, sj.cmd,
                   sj.pass);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Translated job monitor
  // ===========================================================================

  logic   wj_hold;
  longint wj_seen;
  event   jobs_checked;
  exp_cmd abort_cmd;
  int     abort_delay;
  longint last_progress;
  int     jobs_out;

  function automatic void show_job(string tag, ew_job_t j);
    $display("  %s cmd %0d pass %0d part %0d lpage %0d end %0d ppage %h ok %0d tok %0d-%0d", tag,
             j.cmd, j.pass, j.part, j.lpage, j.lpage_end, j.ppage, j.ppage_ok, j.tok_lo, j.tok_hi);
    $display("      first %0d pf %0d pl %0d passl %0d last %0d high %0d d %0d fp8 %0d rows %0d",
             j.cmd_first, j.part_first, j.part_last, j.pass_last, j.cmd_last, j.high, j.dcode,
             j.fp8, j.rows);
    $display("      o %h lse %h err %0d detail %h susp %0d resume %0d slots %0d %0d/%0d", j.o_addr,
             j.lse_addr, j.err, j.err_detail, j.susp, j.resume, j.susp_slot, j.susp_bank,
             j.susp_bank_slot);
    $display("      append %0d tok %0d row %0d", j.app_here, j.app_tok, j.app_row);
  endfunction

  task automatic job_error(string what, ew_job_t got, ew_job_t exp_job);
    $display("ERROR %0d: %s", cycle, what);
    show_job("got", got);
    show_job("exp", exp_job);
    errors++;
  endtask

  function automatic bit core_match(ew_job_t a, ew_job_t e);
    return a.cmd == e.cmd && a.pass == e.pass && a.part == e.part && a.lpage == e.lpage
        && a.lpage_end == e.lpage_end && a.tok_lo == e.tok_lo && a.tok_hi == e.tok_hi
        && a.part_first == e.part_first && a.high == e.high
        && a.dcode == e.dcode && a.fp8 == e.fp8 && a.rows == e.rows && a.bt_base == e.bt_base
        && a.k_base == e.k_base && a.v_base == e.v_base && a.scale_base == e.scale_base
        && a.page_shift == e.page_shift && a.scale_shift == e.scale_shift
        && a.o_addr == e.o_addr && a.lse_addr == e.lse_addr
        && a.app_here == e.app_here && a.app_tok == e.app_tok && a.app_row == e.app_row;
  endfunction

  int n_pagefault;
  int n_app_first;
  int n_app_second;
  int n_lineerr;
  int n_abort;
  int n_abort_first;
  int n_queued_high;
  int n_queued_normal;
  int n_early;
  int n_stale;
  int n_marker;
  int n_resume;
  int n_kept;
  int n_none;
  int n_guard;

  // Output array model: the cut, the marker and the page completions
  typedef struct {
    ew_job_t job;
    int      idx;
  } oa_ent_t;

  oa_ent_t oa_q          [$];
  int      oa_pct;
  int      hoist_pct;
  int      save_delay;
  int      marker_delay;
  bit      susp_open;
  exp_cmd  susp_task;
  exp_cmd  last_susp;
  bit      marker_at_oa;
  bit      save_pending;
  int      n_susp_req;
  int      n_preempt;
  int      n_guard_zero;
  int      susp_abort_pct;
  int      n_susp_abort;
  int      n_susp_abort_late;
  int      n_resume_stat;
  int      n_clear;
  bit      marker_sent;
  time     marker_time;
  int      n_window_early;
  int      n_abort_failed;
  int      n_abort_forgot;
  int      n_fault_forgot;
  int      n_fail_resume;
  int      app_abort_pct;
  bit      abort_is_app;
  int      n_app_abort;
  int      n_app_abort_susp;
  bit      last_hold;
  int      n_guard_marker;
  bit      last_held;
  int      hold_left;
  int      hold_wait;
  int      n_last_cut;
  int      query_abort_pct;
  bit      query_at_pass;
  bit      abort_is_query;
  int      n_query_abort;
  int      n_query_before;
  int      sched_pass   [SLOTS];

  assign marker_fail = marker_done && fail_bit;

  // An abort that the scheduler drops in a suspend: a page up to the cut has
  // failed in the task's streams, a page after it is read again on resume
  function automatic void window_abort(exp_cmd c);
    if (c.abort_idx <= c.cut_idx) begin
      c.failed = 1'b1;
      fail_bit = 1'b1;
      n_abort_failed++;
    end else begin
      c.abort_edge = -1;
      n_abort_forgot++;
    end
  endfunction

  // Returns 1 when the job is the marker or lies after the cut
  task automatic check_job(ew_job_t a, longint seen, output int idx, output bit stale);
    exp_cmd  c;
    ew_job_t e;
    int      j;
    idx   = -1;
    stale = job_stale(cut, a);
    c     = by_slot[a.cmd];
    if (c == null) begin
      job_error("job with no accepted command", a, a);
      return;
    end
    if (a.susp) begin
      if (!stale || a.high || a.ppage_ok || a.cmd_first || a.part_last || a.cmd_last
          || a.resume || susp_task != c || a.app_here || a.app_tok != 0 || a.app_row != 0) begin
        job_error("marker fields", a, a);
      end
      return;
    end
    // A resume job that a new cut has made stale already is checked as stale
    if (a.resume) begin
      if (!stale) begin
        if (!c.cleared) job_error("resume before the cut was cleared", a, a);
        c.cleared            = 1'b0;
        c.suspended          = 1'b0;
        c.pages_since_resume = 0;
        n_resume++;
        if (c.failed) begin
          c.err_seen   = 1'b1;
          c.err_code   = EW_ST_RDERR;
          c.err_detail = '0;
          c.err_idx    = c.cut_idx + 1;
          n_fail_resume++;
        end
        if (c.saved && (a.susp_slot != c.slot_acc || a.susp_bank != c.slot_bank
            || (c.slot_bank && a.susp_bank_slot != c.slot_bank_idx))) begin
          job_error("resume slots", a, a);
        end else if (!c.saved && a.susp_bank) begin
          job_error("resume with a bank image that was not saved", a, a);
        end
      end
      c.out_count = c.cut_idx + 1;
    end else if (c.suspended && !stale) begin
      job_error("job of a suspended task before its resume", a, a);
    end
    j   = c.out_count;
    idx = j;
    if (j >= c.jobs.size()) begin
      job_error("job beyond the command's last page", a, a);
      return;
    end
    e = c.jobs[j];
    if (!core_match(a, e) || (a.cmd_first != (e.cmd_first && !a.resume))) begin
      job_error("job fields", a, e);
    end
    if (a.app_here && a.app_row == 0) n_app_first++;
    if (a.app_here && a.app_row != 0) n_app_second++;
    // A fault taken in the cycle before the cut was registered is forgotten,
    // and the same page faults again after the resume
    if (stale) begin
      n_stale++;
      c.out_count++;
      return;
    end

    // Pass and command ends
    if (a.cmd_last) begin
      if (!a.pass_last || !a.part_last) job_error("cmd_last without pass_last", a, e);
      if (!e.cmd_last && !c.err_seen && !(c.abort_edge >= 0 && seen >= c.abort_edge + 2)
          && !(j == c.fault_idx)) begin
        job_error("command ended early without an error", a, e);
      end
    end else if (a.pass_last != e.pass_last || a.part_last != e.part_last || e.cmd_last) begin
      job_error("pass end flags", a, e);
    end

    // Translation and errors
    if (c.err_seen) begin
      if (a.err != c.err_code || a.err_detail != c.err_detail || a.ppage_ok) begin
        job_error("error not carried to a later job", a, e);
      end
    end else if (c.abort_edge >= 0 && seen >= c.abort_edge + 2
                 && (!c.abort_query || int'(a.pass) >= c.abort_pass)) begin
      if (a.err != EW_ST_RDERR || a.err_detail != 32'(c.abort_resp) || a.ppage_ok) begin
        job_error(c.abort_query ? "query abort not applied" : "fetch abort not applied", a, e);
      end
      c.err_seen   = 1'b1;
      c.err_code   = EW_ST_RDERR;
      c.err_detail = 32'(c.abort_resp);
      c.err_idx    = j;
      n_abort++;
      if (a.cmd_first) n_abort_first++;
    end else if (j == c.fault_idx) begin
      if (c.abort_query && c.abort_edge >= 0 && seen >= c.abort_edge + 2) n_query_before++;
      if (a.err != e.err || a.err_detail != e.err_detail || a.ppage_ok) begin
        job_error("fault", a, e);
      end
      c.err_seen   = 1'b1;
      c.err_code   = e.err;
      c.err_detail = e.err_detail;
      c.err_idx    = j;
      if (e.err == EW_ST_PAGEFAULT) n_pagefault++;
      else n_lineerr++;
    end else if (a.err != EW_ST_OK || !a.ppage_ok || a.ppage != e.ppage) begin
      job_error("translation", a, e);
    end else if (c.abort_query && c.abort_edge >= 0 && seen >= c.abort_edge + 2) begin
      n_query_before++;
    end

    c.out_count++;
    if (a.cmd_last) begin
      if (!e.cmd_last) n_early++;
      c.final_pass = int'(a.pass);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      wj_ready    <= 1'b0;
      wj_hold     <= 1'b0;
      abort_fetch <= '0;
      app_abort   <= '0;
      abort_query <= '0;
      query_pass  <= '0;
      query_resp  <= '0;
    end else begin
      abort_fetch <= '0;
      app_abort   <= '0;
      abort_query <= '0;
      // A query abort as a later pass starts, while the pass before may
      // still be in the walker
      if (query_at_pass && sj_valid && sj_ready && !sj.susp && !sj.high && (sj.pass != 0)
          && (int'(sj.pass) != sched_pass[sj.cmd]) && abort_cmd == null && !susp_open
          && by_slot[sj.cmd] != null && !by_slot[sj.cmd].done && by_slot[sj.cmd].abort_edge < 0
          && $urandom_range(1) == 1) begin
        abort_cmd          = by_slot[sj.cmd];
        abort_delay        = $urandom_range(2);
        abort_is_app       = 1'b0;
        abort_is_query     = 1'b1;
        abort_cmd.pend_idx = abort_cmd.out_count;
      end
      if (sj_valid && sj_ready && !sj.susp) sched_pass[sj.cmd] = int'(sj.pass);
      if (wj_valid && !wj_hold) wj_seen = cycle;
      if (wj_valid && wj_ready) begin
        exp_cmd  c;
        oa_ent_t ent;
        int      idx;
        bit      stale;
        c = by_slot[wj.cmd];
        check_job(wj, wj_seen, idx, stale);
        if (c != null && wj.cmd_last && !wj.susp) c.last_out = 1'b1;
        jobs_out++;
        last_progress = cycle;
        ent.job = wj;
        ent.idx = idx;
        if (!stale || wj.susp) oa_q.push_back(ent);

        // Fetch-side abort a few cycles after a planned number of jobs of the command
        if (c != null && !c.done && !stale && c.abort_after > 0 && c.out_count == c.abort_after)
        begin
          abort_cmd    = c;
          abort_delay  = $urandom_range(6);
          abort_is_app = ($urandom_range(99) < app_abort_pct);
          abort_is_query = (query_abort_pct != 0) && !abort_is_app
                           && ($urandom_range(99) < query_abort_pct);
          c.pend_idx   = idx;
        end
      end
      if (abort_cmd != null) begin
        if (abort_cmd.done) begin
          abort_cmd = null;
        end else if (abort_delay == 0) begin
          abort_cmd.abort_edge = cycle;
          abort_cmd.abort_idx  = abort_cmd.pend_idx;
          abort_cmd.abort_app  = abort_is_app;
          // A query abort names the pass the scheduler is in, as the query
          // loader reads a pass's rows once the pass has started. Around a
          // suspend it is left to the fetch abort's cases.
          if (query_abort_pct == 0 || susp_open) abort_is_query = 1'b0;
          // The scheduler drops a page abort of the task up to the marker's
          // report, and only a page up to the cut makes the task fail. An
          // append abort is never dropped.
          if (abort_is_query) begin
            abort_cmd.abort_query = 1'b1;
            abort_cmd.abort_pass  = sched_pass[abort_cmd.cmd.slot];
            abort_cmd.abort_resp  = $urandom_range(1) ? EW_RESP_SLVERR : EW_RESP_DECERR;
            abort_query[abort_cmd.cmd.slot] <= 1'b1;
            query_pass[abort_cmd.cmd.slot]  <= EW_PASS_W'(abort_cmd.abort_pass);
            query_resp[abort_cmd.cmd.slot]  <= abort_cmd.abort_resp;
            n_query_abort++;
          end else if (abort_is_app) begin
            app_abort[abort_cmd.cmd.slot] <= 1'b1;
            n_app_abort++;
            if (susp_open && susp_task == abort_cmd) n_app_abort_susp++;
          end else begin
            abort_fetch[abort_cmd.cmd.slot] <= 1'b1;
            if (susp_open && susp_task == abort_cmd && (!marker_sent || marker_time == $time)) begin
              window_abort(abort_cmd);
            end
          end
          abort_cmd = null;
        end else begin
          abort_delay--;
        end
      end
      wj_hold  <= wj_valid && !wj_ready;
      wj_ready <= ($urandom_range(99) < job_ready_pct);
    end
    -> jobs_checked;
  end

  // ===========================================================================
  // Output array and suspend store model
  // ===========================================================================

  // Pages are accumulated in job order after a random delay. The cut is the
  // last page of the task accumulated when the request arrives.
  // The model runs after the job monitor in every cycle, so that a job taken
  // in the cycle of a suspend request or a resume is seen before the request
  always @(jobs_checked) begin
    if (!rst_n) begin
      cut            <= '0;
      marker_done    <= 1'b0;
      page_done      <= 1'b0;
      page_done_job  <= '0;
      save_done      <= 1'b0;
      save_slot      <= '0;
      save_bank      <= 1'b0;
      save_bank_slot <= '0;
      oa_q.delete();
      marker_sent  = 1'b0;
      fail_bit     = 1'b0;
      susp_open    = 1'b0;
      susp_task    = null;
      marker_at_oa = 1'b0;
      save_pending = 1'b0;
      hold_left    = -1;
      hold_wait    = 0;
    end else begin
      bit held;
      marker_done <= 1'b0;
      page_done   <= 1'b0;
      save_done   <= 1'b0;

      if (stat_preempt) n_preempt++;
      if (stat_resume) n_resume_stat++;

      // Accumulate one page
      // With last_hold set, the last page of a normal task waits for a high
      // command and is then accumulated zero to two cycles after its handshake,
      // around the suspend request that the command causes
      if (last_hold && cmd_valid && cmd_ready && cmd.high && hold_left < 0) begin
        hold_left = $urandom_range(2);
      end
      held = 1'b0;
      if (last_hold && oa_q.size() > 0 && hold_left != 0 && hold_wait < 400) begin
        held = oa_q[0].job.cmd_last && !oa_q[0].job.high && !oa_q[0].job.susp
               && !job_stale(cut, oa_q[0].job);
      end
      last_held = held;
      if (u_sched.marker_emit && (u_sched.slot_q != u_sched.task_cmd_q.slot)) begin
        n_guard_marker++;
      end
      if (held) hold_wait++;
      if (hold_left > 0) hold_left--;
      if (oa_q.size() > 0 && !held && (hold_left == 0 || $urandom_range(99) < oa_pct)) begin
        oa_ent_t ent;
        exp_cmd  c;
        ent = oa_q.pop_front();
        c   = by_slot[ent.job.cmd];
        if (ent.job.susp) begin
          n_marker++;
          marker_at_oa = 1'b1;
          marker_delay = $urandom_range(5);
        end else if (!job_stale(cut, ent.job) && c != null) begin
          page_done     <= 1'b1;
          page_done_job <= ent.job;
          c.done_idx = ent.idx;
          if (ent.job.err != EW_ST_OK) c.failed = 1'b1;
          c.pages_since_resume++;
          if (ent.job.cmd_last) begin
            c.done = 1'b1;
            c.done_cycle = cycle;
            if (!ent.job.high) begin
              hold_left = -1;
              hold_wait = 0;
            end
            finished++;
          end
        end
      end

      // Suspend request: the cut follows in the next cycle
      if (susp_req) begin
        exp_cmd  c;
        ew_cut_t k;
        n_susp_req++;
        c = by_slot[susp_cmd];
        if (susp_open || c == null || c.cmd.high) begin
          $display("ERROR %0d: suspend request for cmd %0d while one is open or for no task",
                   cycle, susp_cmd);
          errors++;
        end else begin
          if (c.starve_on && (cycle - 1 - c.first_susp > longint'(starve_limit) + 2)
              && c.model_pages < starve_need()) begin
            $display("ERROR %0d: starved task suspended after %0d of %0d guaranteed pages", cycle,
                     c.model_pages, starve_need(), " (timer from %0d)", c.first_susp);
            errors++;
          end
          k       = '0;
          k.valid = 1'b1;
          k.cmd   = susp_cmd;
          // The output array forgets a command's last page in the cycle after
          // it finishes, so a later request finds no page
          if (c.done && c.done_cycle != cycle) n_last_cut++;
          if (c.done_idx < 0 || (c.done && c.done_cycle != cycle)) begin
            k.none = 1'b1;
            n_none++;
          end else begin
            ew_job_t d;
            d           = c.jobs[c.done_idx];
            k.pass      = d.pass;
            k.lpage     = d.lpage;
            k.part      = d.part;
            k.part_last = d.part_last;
            k.pass_last = d.pass_last;
            k.cmd_last  = d.cmd_last;
            k.kept      = c.saved && (c.done_idx == c.cut_idx);
            if (k.kept) n_kept++;
          end
          cut <= k;
          c.cut_idx   = c.done_idx;
          marker_sent = 1'b0;
          fail_bit    = c.failed;
          if (c.abort_edge >= 0 && !c.abort_app) begin
            n_window_early++;
            window_abort(c);
          end
          if (c.err_seen && c.err_idx > c.cut_idx) begin
            c.err_seen = 1'b0;
            n_fault_forgot++;
          end
          c.suspended = 1'b1;
          c.cleared   = 1'b0;
          c.suspends++;
          if (!c.starve_on) begin
            c.starve_on  = 1'b1;
            c.first_susp = cycle - 1;
          end
          c.rtl_suspended = 1'b1;
          susp_open    = 1'b1;
          susp_task    = c;
          last_susp    = c;
          marker_at_oa = 1'b0;
          save_pending = !(k.none || k.kept || k.pass_last || k.cmd_last);
          if (!k.kept) c.saved = save_pending;
          if (save_pending) begin
            c.slot_acc      = 2'($urandom_range(2));
            c.slot_bank     = (k.part != 0) || k.part_last;
            c.slot_bank_idx = 2'((int'(c.slot_acc) + 1 + $urandom_range(1)) % 3);
          end
          save_delay = $urandom_range(40, 2);

          // Fetch abort of the cut page while the cut is held, or of the page
          // after it, which the task reads again after its resume
          if (!k.cmd_last && abort_cmd == null && $urandom_range(99) < susp_abort_pct) begin
            abort_cmd    = c;
            abort_delay  = 1;
            abort_is_app = ($urandom_range(99) < app_abort_pct);
            c.pend_idx   = c.cut_idx;
            if ((c.cut_idx + 1 < c.jobs.size()) && $urandom_range(1) == 1) begin
              c.pend_idx = c.cut_idx + 1;
              if (c.abort_after <= c.cut_idx + 1) c.abort_after = c.cut_idx + 2;
            end
            n_susp_abort++;
            if (c.last_out) n_susp_abort_late++;
          end
          if (c.cut_idx + 1 < c.jobs.size()) c.resume_pass = int'(c.jobs[c.cut_idx+1].pass);
        end
      end

      // Marker and save reports
      if (susp_open && marker_at_oa) begin
        if (marker_delay == 0) begin
          marker_done <= 1'b1;
          marker_at_oa = 1'b0;
          marker_sent  = 1'b1;
          marker_time  = $time;
        end else begin
          marker_delay--;
        end
      end
      if (susp_open && save_pending) begin
        if (save_delay == 0) begin
          save_done      <= 1'b1;
          save_slot      <= susp_task.slot_acc;
          save_bank      <= susp_task.slot_bank;
          save_bank_slot <= susp_task.slot_bank_idx;
          save_pending = 1'b0;
        end else begin
          save_delay--;
        end
      end

      // The scheduler ends the suspend
      if (cut_clear) begin
        n_clear++;
        if (!susp_open || save_pending || marker_at_oa || (n_marker != n_clear)) begin
          $display("ERROR %0d: cut cleared before the marker and the save were reported", cycle);
          errors++;
        end
        cut <= '0;
        susp_open = 1'b0;
        if (susp_task != null) begin
          exp_cmd c;
          c = susp_task;
          if (c.done || (c.cut_idx >= 0 && c.jobs[c.cut_idx].cmd_last)) begin
            c.suspended = 1'b0;
          end else begin
            c.cleared         = 1'b1;
            c.resume_pass_due = 1'b1;
            c.pres_pass       = -1;
          end
        end
        susp_task = null;
      end

      // The starvation timer of the model, cleared after guaranteed pages
      if (page_done && !page_done_job.high && by_slot[page_done_job.cmd] != null) begin
        by_slot[page_done_job.cmd].model_pages++;
      end
      if (stat_resume && last_susp != null) begin
        if (last_susp.starve_on && (cycle - 1 - last_susp.first_susp > longint'(starve_limit))) begin
          n_guard++;
        end
        last_susp.model_pages   = 0;
        last_susp.rtl_suspended = 1'b0;
      end
      foreach (by_slot[s]) begin
        if (by_slot[s] != null && by_slot[s].starve_on && !by_slot[s].rtl_suspended
            && by_slot[s].model_pages >= starve_need()) begin
          by_slot[s].starve_on = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Reset behaviour
  // ===========================================================================

  always @(posedge clk) begin
    if ($test$plusargs("trace")) begin
      if (rq_valid && rq_ready) $display("%0d RQ addr %h tag %h", cycle, rq.addr, rq.tag);
      if (cmd_valid && cmd_ready) $display("%0d CMD slot %0d high %0d", cycle, cmd.slot, cmd.high);
      if (pass_valid && pass_ready)
        $display("%0d PASS cmd %0d pass %0d", cycle, pass.cmd, pass.pass);
      if (susp_req) $display("%0d SUSP cmd %0d", cycle, susp_cmd);
      if (cut.valid)
        $display(
            "%0d CUT none %0d kept %0d pass %0d lpage %0d",
            cycle,
            cut.none,
            cut.kept,
            cut.pass,
            cut.lpage
        );
      if (marker_done) $display("%0d MARKER_DONE", cycle);
      if (save_done) $display("%0d SAVE_DONE", cycle);
      if (cut_clear) $display("%0d CUT_CLEAR", cycle);
      if (page_done)
        $display(
            "%0d PAGE_DONE cmd %0d pass %0d lpage %0d last %0d",
            cycle,
            page_done_job.cmd,
            page_done_job.pass,
            page_done_job.lpage,
            page_done_job.cmd_last
        );
      for (int k = 0; k < 2; k++)
      if (rs_valid[k]) $display("%0d RS%0d tag %h", cycle, k, rs[k].tag);
      if (sj_valid && sj_ready)
        $display(
            "%0d SJ cmd %0d pass %0d lpage %0d ok %0d f%0d l%0d h%0d s%0d r%0d",
            cycle,
            sj.cmd,
            sj.pass,
            sj.lpage,
            sj.ppage_ok,
            sj.cmd_first,
            sj.cmd_last,
            sj.high,
            sj.susp,
            sj.resume
        );
      if (wj_valid && wj_ready)
        $display(
            "%0d WJ cmd %0d pass %0d lpage %0d ok %0d err %0d",
            cycle,
            wj.cmd,
            wj.pass,
            wj.lpage,
            wj.ppage_ok,
            wj.err
        );
    end
    if (!rst_n) begin
      if (cmd_ready || pass_valid || sj_valid || sj_ready || wj_valid || rq_valid
          || (abort_walk != '0)) begin
        $display("ERROR %0d: valid or ready high in reset", cycle);
        errors++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int     table_count;
  longint pf_cycles;

  function automatic longint new_table();
    table_count++;
    return 64'h0100_0000 + longint'(table_count) * 64'h1_0000;
  endfunction

  function automatic ew_cmd_t base_cmd(int slot, int groups, int tokens, longint len,
                                       longint bt_base);
    ew_cmd_t c;
    c                  = '0;
    c.slot             = EW_CMD_W'(slot);
    c.high             = 1'($urandom_range(1));
    c.desc.tag         = 16'($urandom);
    c.desc.opcode      = EW_OP_ATTEND;
    c.desc.fp8         = 1'($urandom_range(1));
    c.desc.mask_mode   = ew_mask_mode_e'($urandom_range(2));
    c.desc.dcode       = 2'($urandom_range(2));
    c.desc.groups      = 4'(groups);
    c.desc.tokens      = 4'(tokens);
    c.desc.len         = 32'(len);
    c.desc.bt_base     = EW_ADDR_W'(bt_base);
    c.desc.k_base      = EW_ADDR_W'({$urandom, $urandom}) & 48'hFFFF_FFFF_F000;
    c.desc.v_base      = EW_ADDR_W'({$urandom, $urandom}) & 48'hFFFF_FFFF_F000;
    c.desc.scale_base  = EW_ADDR_W'({$urandom, $urandom}) & 48'hFFFF_FFFF_FFF8;
    c.desc.q_addr      = EW_ADDR_W'({$urandom, $urandom}) & 48'h7FFF_FFFF_FFC0;
    c.desc.o_addr      = EW_ADDR_W'({$urandom, $urandom}) & 48'h7FFF_FFFF_FFC0;
    c.desc.lse_addr    = EW_ADDR_W'({$urandom, $urandom}) & 48'h7FFF_FFFF_FFC0;
    c.desc.page_shift  = 6'($urandom_range(14, 11));
    c.desc.scale_shift = 6'($urandom_range(5, 3));
    c.desc.scale_c     = $urandom;
    c.desc.tree        = {$urandom, $urandom};
    c.desc.append      = 1'($urandom_range(1));
    return c;
  endfunction

  // Fills the table for the fetched pages and sets the inline pages from it
  function automatic void fill_table(ref ew_cmd_t c);
    longint len;
    longint first;
    longint last_page;
    len       = longint'(c.desc.len);
    first     = longint'(c.desc.first_page);
    last_page = (len - 1) / 16;
    for (longint pg = first; pg <= last_page; pg++) begin
      bt_mem[longint'(c.desc.bt_base)+4*pg] = $urandom & 32'h0FFF_FFFF;
    end
    for (int i = 0; i < 4; i++) begin
      c.desc.inline_page[i] = entry_at(longint'(c.desc.bt_base) + 4 * (first + longint'(i)));
    end
  endfunction

  function automatic void set_window(ref ew_cmd_t c, input longint window);
    longint wstart;
    c.desc.window_en  = 1'b1;
    c.desc.window     = 32'(window);
    wstart            = longint'(c.desc.len) - longint'(c.desc.tokens) - window + 1;
    c.desc.first_page = (wstart > 0) ? 16'(wstart / 16) : 16'd0;
  endfunction

  task automatic push_cmd(ew_cmd_t c, int abort_after);
    pend_cmd_t p;
    p.cmd         = c;
    p.abort_after = abort_after;
    if (c.high) high_q.push_back(p);
    else norm_q.push_back(p);
  endtask

  task automatic wait_idle(string phase);
    longint start;
    start         = cycle;
    last_progress = cycle;
    while (queued() != 0 || cmd_valid || finished != accepted || !all_passes_in()) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(STALL_MAX)) begin
        $display("ERROR %0d: no job for %0d cycles in %s (accepted %0d finished %0d)", cycle,
                 STALL_MAX, phase, accepted, finished);
        $display("TEST FAILED");
        $fatal(1);
      end
      if (cycle > MAX_CYCLE) begin
        $display("ERROR: cycle limit in %s", phase);
        $display("TEST FAILED");
        $fatal(1);
      end
    end
    repeat (20) @(posedge clk);
    $display("%s: %0d commands, %0d jobs, %0d line reads, cycle %0d", phase, accepted, jobs_out,
             line_reads, cycle);
  endtask

  function automatic bit all_passes_in();
    foreach (all_q[i]) begin
      if (all_q[i].done && all_q[i].pass_count != all_q[i].final_pass + 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_passes(string phase);
    foreach (all_q[i]) begin
      if (!all_q[i].done || all_q[i].pass_count != all_q[i].final_pass + 1) begin
        $display("ERROR: %s command %0d: %0d passes requested, last job in pass %0d", phase, i,
                 all_q[i].pass_count, all_q[i].final_pass);
        errors++;
      end
    end
  endtask

  task automatic flush_board();
    abort_cmd = null;
    all_q.delete();
    norm_q.delete();
    high_q.delete();
    hoist_exp_q.delete();
    foreach (by_slot[s]) by_slot[s] = null;
    accepted = 0;
    finished = 0;
  endtask

  task automatic do_reset(int hold);
    rst_n <= 1'b0;
    repeat (hold) @(posedge clk);
    flush_board();
    rst_n <= 1'b1;
  endtask

  // Random command of a given kind: 0 plain, 1 page fault, 2 line error, 3 fetch abort
  // Class: -1 random, 0 normal, 1 high
  task automatic random_cmd(int slot, int kind, int cls = -1);
    ew_cmd_t c;
    int      groups;
    int      tokens;
    longint  len;
    longint  base;
    longint  first;
    longint  last_page;
    int      abort_after;
    int      pick;
    groups = ($urandom_range(3) == 0) ? 1 : $urandom_range(8, 1);
    tokens = ($urandom_range(2) == 0) ? 1 : $urandom_range(8, 1);
    pick   = $urandom_range(99);
    if (pick < 25) len = longint'($urandom_range(40, 1));
    else if (pick < 90) len = longint'($urandom_range(1200, 1));
    else len = longint'($urandom_range(6000, 1200));
    if (len < longint'(tokens)) len = longint'(tokens);
    base = new_table();
    c    = base_cmd(slot, groups, tokens, len, base);
    if ($urandom_range(99) < 35) begin
      if ($urandom_range(9) == 0) set_window(c, 64'hFFFF_0000);
      else set_window(c, longint'($urandom_range(int'(len) + 40, 1)));
    end
    pick = $urandom_range(99);
    if (pick < 10) c.desc.part_pages = 16'd1;
    else if (pick < 20) c.desc.part_pages = 16'($urandom_range(5, 2));
    else if (pick < 30) c.desc.part_pages = 16'($urandom_range(40, 6));
    else if (pick < 60) c.desc.part_pages = PART_DEFAULT;
    fill_table(c);
    first       = longint'(c.desc.first_page);
    last_page   = (len - 1) / 16;
    abort_after = 0;
    if (kind == 1 && last_page >= first + 4) begin
      bt_mem[base+4*longint'($urandom_range(int'(last_page), int'(first+4)))] = '1;
    end else if (kind == 2 && last_page >= first + 4) begin
      longint pg;
      pg                        = longint'($urandom_range(int'(last_page), int'(first + 4)));
      line_err[base+64*(pg/16)] = ($urandom_range(1) == 1) ? EW_RESP_SLVERR : EW_RESP_DECERR;
    end else if (kind == 3) begin
      abort_after = $urandom_range(int'((last_page - first + 1) * ((groups * tokens + 7) / 8)), 1);
      if (abort_after > 1) abort_after--;
    end
    if (cls >= 0) c.high = 1'(cls);
    push_cmd(c, abort_after);
  endtask

  // Long normal task of several passes and partitions
  task automatic long_normal(int kind);
    ew_cmd_t c;
    longint  base;
    longint  len;
    int      pick;
    base = new_table();
    len  = longint'($urandom_range(2400, 200));
    c    = base_cmd(0, $urandom_range(8, 1), $urandom_range(8, 1), len, base);
    c.high = 1'b0;
    pick = $urandom_range(3);
    if (pick == 0) c.desc.part_pages = 16'd1;
    else if (pick == 1) c.desc.part_pages = 16'($urandom_range(7, 2));
    else if (pick == 2) c.desc.part_pages = 16'($urandom_range(40, 8));
    if ($urandom_range(3) == 0) set_window(c, longint'($urandom_range(int'(len), 1)));
    fill_table(c);
    if (kind == 1 && (len - 1) / 16 >= longint'(c.desc.first_page) + 4) begin
      bt_mem[base+4*longint'($urandom_range(int'((len-1)/16), int'(c.desc.first_page)+4))] = '1;
    end
    push_cmd(c, (kind == 3) ? $urandom_range(40, 2) : 0);
  endtask

  // Short normal task of two to eight pages in one pass
  task automatic short_normal();
    ew_cmd_t c;
    longint  base;
    base = new_table();
    c    = base_cmd(0, $urandom_range(8, 1), 1, longint'($urandom_range(128, 17)), base);
    c.high = 1'b0;
    fill_table(c);
    push_cmd(c, 0);
  endtask

  // Short high command of one to three pages
  task automatic short_high();
    ew_cmd_t c;
    longint  base;
    base = new_table();
    c    = base_cmd(0, $urandom_range(4, 1), 1, longint'($urandom_range(48, 1)), base);
    c.high = 1'b1;
    fill_table(c);
    push_cmd(c, 0);
  endtask

  // High commands arrive at random times while the normal ones run
  task automatic high_stream(int count, int gap_min, int gap_max);
    for (int i = 0; i < count; i++) begin
      repeat ($urandom_range(gap_max, gap_min)) @(posedge clk);
      short_high();
    end
  endtask

  // An append abort of a command that the scheduler has accepted but not yet
  // started in the walker: a high command waiting behind another high
  // command, and a normal command whose first job waits at the walker's input
  task automatic queued_aborts(int rounds);
    ew_cmd_t a;
    ew_cmd_t b;
    exp_cmd  target;
    longint  t_wait;
    for (int i = 0; i < rounds; i++) begin
      // High command waiting in the scheduler
      set_knobs(60, 100, 100, 2, 10, 100, 0, 80, 100);
      a      = base_cmd(0, 1, 1, 16 * 100, new_table());
      a.high = 1'b1;
      fill_table(a);
      push_cmd(a, 0);
      b      = base_cmd(0, $urandom_range(8, 1), $urandom_range(3, 1),
                        longint'($urandom_range(200, 20)), new_table());
      b.high = 1'b1;
      fill_table(b);
      push_cmd(b, 0);
      t_wait = cycle;
      while (!(u_sched.high_wait_q && accepted == finished + 2) && cycle - t_wait < 2000) begin
        @(posedge clk);
      end
      if (!u_sched.high_wait_q) begin
        $display("ERROR %0d: second high command did not wait in the scheduler", cycle);
        errors++;
      end
      target         = all_q[all_q.size()-1];
      abort_cmd      = target;
      abort_delay    = 0;
      abort_is_app   = 1'b1;
      abort_is_query = 1'b0;
      target.pend_idx = -1;
      n_queued_high++;
      wait_idle("append abort of a waiting high command");

      // Normal command whose first job waits behind a full walker
      set_knobs(0, 100, 100, 2, 10, 100, 0, 80, 100);
      a      = base_cmd(0, 1, 1, 16 * 3, new_table());
      a.high = 1'b0;
      fill_table(a);
      push_cmd(a, 0);
      t_wait = cycle;
      while (!(u_bt_walker.head_valid_q && u_bt_walker.skid_valid_q && u_sched.state_q == 1'b0)
             && cycle - t_wait < 2000) begin
        @(posedge clk);
      end
      b      = base_cmd(0, $urandom_range(8, 1), 1, longint'($urandom_range(200, 20)), new_table());
      b.high = 1'b0;
      fill_table(b);
      push_cmd(b, 0);
      t_wait = cycle;
      while (!(sj_valid && sj.cmd_first && !sj_ready && accepted == finished + 2)
             && cycle - t_wait < 2000) begin
        @(posedge clk);
      end
      if (!(sj_valid && sj.cmd_first)) begin
        $display("ERROR %0d: first job of the normal command did not wait at the walker", cycle);
        errors++;
      end
      target         = all_q[all_q.size()-1];
      abort_cmd      = target;
      abort_delay    = 0;
      abort_is_app   = 1'b1;
      abort_is_query = 1'b0;
      target.pend_idx = -1;
      n_queued_normal++;
      repeat (4 + $urandom_range(6)) @(posedge clk);
      set_knobs(80, 100, 100, 2, 10, 100, 0, 80, 100);
      wait_idle("append abort of a normal command not yet in the walker");
      check_passes("queued aborts");
      flush_board();
    end
  endtask

  task automatic set_knobs(int job_pct, int pass_pct, int rd_pct, int lmin, int lmax, int rsp,
                           int gap, int oa = 70, int hst = 60);
    oa_pct         = oa;
    hoist_pct      = hst;
    job_ready_pct  = job_pct;
    pass_ready_pct = pass_pct;
    rd_ready_pct   = rd_pct;
    lat_min        = lmin;
    lat_max        = lmax;
    rsp_pct        = rsp;
    cmd_gap_pct    = gap;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int      seed;
    string   test_name;
    int      slot;
    ew_cmd_t c;
    longint  base;
    longint  t0;
    int      jobs0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "main";
    void'($urandom(seed));
    $display("seed %0d test %s", seed, test_name);

    errors      = 0;
    n_pagefault = 0;
    n_app_first = 0;
    n_app_second = 0;
    n_lineerr   = 0;
    n_abort     = 0;
    n_abort_first   = 0;
    n_queued_high   = 0;
    n_queued_normal = 0;
    n_early     = 0;
    cycle       = 0;
    line_reads  = 0;
    jobs_out    = 0;
    table_count = 0;
    wj_seen     = 0;
    slot        = 0;
    flush_board();
    set_knobs(80, 60, 70, 4, 40, 80, 30);
    starve_limit  = 32'd10000;
    starve_pages  = 16'd16;
    n_stale       = 0;
    n_marker      = 0;
    n_resume      = 0;
    n_kept        = 0;
    n_none        = 0;
    n_guard       = 0;
    susp_abort_pct    = 0;
    n_susp_abort      = 0;
    n_susp_abort_late = 0;
    n_window_early    = 0;
    n_abort_failed    = 0;
    n_abort_forgot    = 0;
    n_fault_forgot    = 0;
    n_fail_resume     = 0;
    app_abort_pct     = 0;
    n_app_abort       = 0;
    last_hold         = 1'b0;
    last_held         = 1'b0;
    n_guard_marker    = 0;
    n_last_cut        = 0;
    n_app_abort_susp  = 0;
    query_abort_pct   = 0;
    query_at_pass     = 1'b0;
    n_query_abort     = 0;
    n_query_before    = 0;
    foreach (sched_pass[s]) sched_pass[s] = 0;
    n_susp_req    = 0;
    n_preempt     = 0;
    n_resume_stat = 0;
    n_clear       = 0;
    high_takes    = 0;

    // Start high so that the assertion is an edge whatever the initial state
    rst_n         = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test_name == "queued") begin
      queued_aborts(12);
      $display("covered: %0d waiting high and %0d waiting normal commands aborted, %0d first jobs failed",
               n_queued_high, n_queued_normal, n_abort_first);
      if (n_abort_first != n_queued_high + n_queued_normal) begin
        $display("ERROR: %0d aborted commands, %0d of them stopped at their first job",
                 n_queued_high + n_queued_normal, n_abort_first);
        errors++;
      end
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED (%0d errors)", errors);
        $fatal(1);
      end
    end

    // Stale line after a table change
    base = new_table();
    c    = base_cmd(0, 2, 3, 320, base);
    fill_table(c);
    bt_mem[base+4*20] = '1;
    push_cmd(c, 0);
    wait_idle("invalidate A");
    bt_mem[base+4*20]     = 32'h0000_BEEF;
    c                     = base_cmd(1, 2, 3, 321, base);
    c.desc.inline_page[0] = entry_at(base);
    c.desc.inline_page[1] = entry_at(base + 4);
    c.desc.inline_page[2] = entry_at(base + 8);
    c.desc.inline_page[3] = entry_at(base + 12);
    push_cmd(c, 0);
    wait_idle("invalidate B");
    check_passes("invalidate");
    if (all_q[1].jobs[20].ppage != 32'h0000_BEEF || all_q[1].fault_idx != -1) begin
      $display("ERROR: invalidation case not set up as intended");
      errors++;
    end

    // Page fault mid-sequence, one pass and several passes
    base = new_table();
    c    = base_cmd(2, 1, 1, 16 * 40, base);
    fill_table(c);
    bt_mem[base+4*23] = '1;
    push_cmd(c, 0);
    base = new_table();
    c    = base_cmd(3, 4, 5, 16 * 30 + 5, base);
    fill_table(c);
    bt_mem[base+4*9] = '1;
    push_cmd(c, 0);
    base = new_table();
    c    = base_cmd(0, 8, 8, 100, base);
    fill_table(c);
    c.desc.first_page = 16'd1000;
    push_cmd(c, 0);
    wait_idle("page fault");
    check_passes("page fault");
    flush_board();

    // Throughput on hits, one translation per cycle
    set_knobs(100, 100, 100, 10, 10, 100, 0, 100);
    base = new_table();
    c    = base_cmd(0, 1, 1, 16 * 400, base);
    fill_table(c);
    push_cmd(c, 0);
    t0    = cycle;
    jobs0 = jobs_out;
    wait_idle("throughput");
    check_passes("throughput");
    begin
      longint spent;
      spent = cycle - t0 - 20;
      $display("throughput: %0d jobs in %0d cycles", jobs_out - jobs0, spent);
      if (spent > 400 + 30) begin
        $display("ERROR: walker below one job per cycle on hits");
        errors++;
      end
    end
    flush_board();

    // Read-ahead across passes: every pass restarts at the first page, so the
    // walker must move its read-ahead back instead of missing on every line
    set_knobs(100, 100, 100, 10, 10, 100, 0, 100);
    base = new_table();
    c    = base_cmd(0, 8, 3, 16 * 200, base);
    fill_table(c);
    push_cmd(c, 0);
    t0    = cycle;
    jobs0 = jobs_out;
    wait_idle("pass throughput");
    check_passes("pass throughput");
    begin
      longint spent;
      spent = cycle - t0 - 20;
      $display("pass throughput: %0d jobs in %0d cycles", jobs_out - jobs0, spent);
      if (spent > 600 + 3 * 40) begin
        $display("ERROR: walker read-ahead lost at a pass start");
        errors++;
      end
    end
    flush_board();

    // Random traffic
    set_knobs(75, 50, 70, 2, 80, 70, 40);
    for (int i = 0; i < 70; i++) begin
      int pick;
      pick = $urandom_range(9);
      random_cmd(slot, (pick < 4) ? 0 : (pick < 6) ? 1 : (pick < 8) ? 2 : 3);
      slot = (slot + 1) % SLOTS;
    end
    wait_idle("random");
    check_passes("random");
    flush_board();

    // Fetch aborts while the walker output is mostly stalled
    set_knobs(30, 50, 70, 2, 40, 70, 20);
    for (int i = 0; i < 30; i++) begin
      random_cmd(slot, 3);
      slot = (slot + 1) % SLOTS;
    end
    wait_idle("abort");
    check_passes("abort");
    flush_board();


    // Longest context, every line of the table
    set_knobs(90, 90, 80, 2, 30, 90, 0);
    base = new_table();
    c    = base_cmd(slot, 1, 1, 131072, base);
    fill_table(c);
    push_cmd(c, 0);
    slot = (slot + 1) % SLOTS;
    wait_idle("longest");
    check_passes("longest");
    flush_board();

    // Preemption of long normal tasks by short high commands
    set_knobs(70, 60, 70, 2, 40, 70, 10, 40, 50);
    fork
      for (int i = 0; i < 16; i++) long_normal(0);
      high_stream(60, 20, 400);
    join
    wait_idle("preempt");
    check_passes("preempt");
    flush_board();

    // The same with faults, line errors and fetch aborts on the normal tasks
    set_knobs(60, 60, 70, 2, 60, 60, 10, 30, 30);
    fork
      for (int i = 0; i < 16; i++) long_normal(i % 4);
      high_stream(50, 10, 300);
    join
    wait_idle("preempt errors");
    check_passes("preempt errors");
    flush_board();

    // Back-to-back high commands against a short starvation limit
    set_knobs(80, 80, 80, 2, 20, 80, 0, 50, 80);
    starve_limit = 32'd150;
    starve_pages = 16'd3;
    fork
      for (int i = 0; i < 4; i++) long_normal(0);
      high_stream(150, 1, 30);
    join
    wait_idle("starve");
    check_passes("starve");
    starve_limit = 32'd10000;
    starve_pages = 16'd16;
    flush_board();

    // Fetch aborts of the cut page while the cut is held, mostly after the
    // task's last job has left the walker
    set_knobs(80, 80, 80, 2, 20, 80, 0, 4, 80);
    susp_abort_pct = 100;
    fork
      for (int i = 0; i < 96; i++) short_normal();
      high_stream(200, 20, 120);
    join
    wait_idle("abort in suspend");
    check_passes("abort in suspend");
    flush_board();

    // The same with the aborts from the append writer
    app_abort_pct = 100;
    fork
      for (int i = 0; i < 48; i++) short_normal();
      high_stream(100, 20, 120);
    join
    wait_idle("append abort in suspend");
    check_passes("append abort in suspend");
    susp_abort_pct = 0;
    app_abort_pct  = 0;
    flush_board();

    // Suspend requests around the last page of the task: each high command
    // is pushed once the task's last page waits at the output array
    set_knobs(80, 80, 80, 2, 20, 80, 0, 80, 80);
    last_hold = 1'b1;
    for (int i = 0; i < 12; i++) begin
      longint t_hold;
      short_normal();
      t_hold = cycle;
      while (!last_held && cycle - t_hold < 2000) @(posedge clk);
      short_high();
      wait_idle("suspend at the last page");
    end
    check_passes("suspend at the last page");
    last_hold = 1'b0;
    flush_board();

    // A high command loaded while the task's starvation guard holds off its
    // suspend, then a second one that suspends the task once the guard ends,
    // with the first one's slot still in the sequencer
    set_knobs(90, 90, 90, 2, 10, 90, 0, 6, 100);
    starve_limit = 32'd5;
    starve_pages = 16'd2;
    for (int i = 0; i < 8; i++) begin
      longint  t_wait;
      ew_cmd_t a;
      base = new_table();
      a    = base_cmd(0, 1, 1, 16 * 10, base);
      a.high = 1'b0;
      fill_table(a);
      push_cmd(a, 0);
      repeat (20 + 4 * i) @(posedge clk);
      short_high();
      t_wait = cycle;
      while (!stat_resume && cycle - t_wait < 3000) @(posedge clk);
      t_wait = cycle;
      while ((u_sched.state_q != 1'b0 || !u_sched.guard_q) && cycle - t_wait < 3000) begin
        @(posedge clk);
      end
      short_high();
      t_wait = cycle;
      while (u_sched.guard_q && cycle - t_wait < 3000) @(posedge clk);
      short_high();
      wait_idle("high command under the guard");
    end
    check_passes("high command under the guard");
    starve_limit = 32'd10000;
    starve_pages = 16'd16;
    flush_board();

    // The same with a STARVE_PAGES of 0
    n_guard_zero = n_guard;
    set_knobs(80, 80, 80, 2, 20, 80, 0, 50, 80);
    starve_limit = 32'd150;
    starve_pages = 16'd0;
    fork
      for (int i = 0; i < 4; i++) long_normal(0);
      high_stream(150, 1, 30);
    join
    wait_idle("starve zero");
    check_passes("starve zero");
    n_guard_zero = n_guard - n_guard_zero;
    starve_limit = 32'd10000;
    starve_pages = 16'd16;
    flush_board();

    // Reset in mid-traffic, then a command in the first cycle after reset
    set_knobs(70, 60, 70, 2, 60, 70, 0);
    for (int i = 0; i < 6; i++) begin
      random_cmd(slot, i % 4);
      slot = (slot + 1) % SLOTS;
    end
    repeat (300) @(posedge clk);
    do_reset(4);
    for (int i = 0; i < 12; i++) begin
      random_cmd(slot, i % 4);
      slot = (slot + 1) % SLOTS;
    end
    wait_idle("after reset");
    check_passes("after reset");

    // Read-ahead order with the line read port stalled half the time. Every
    // pass of a command with 16 table lines per pass misses on all of them in
    // the 8-line cache, so it reads each line once, in line order, and the
    // three lines wanted at a pass start must not overtake one another.
    for (int n = 0; n < 6; n++) begin
      longint read_addr[$];
      bit     log_on;
      int     lines;
      int     passes;
      flush_board();
      set_knobs(100, 100, 50, 2, 30, 80, 0);
      base   = new_table();
      c      = base_cmd(slot, 8, 8, 16 * 16 * 16, base);
      c.high = 1'b0;
      fill_table(c);
      slot   = (slot + 1) % SLOTS;
      lines  = 16;
      passes = 8;
      read_addr.delete();
      log_on = 1'b1;
      fork
        while (log_on) begin
          @(posedge clk);
          if (log_on && rq_valid && rq_ready) read_addr.push_back(longint'(rq.addr));
        end
      join_none
      push_cmd(c, 0);
      wait_idle("read order");
      check_passes("read order");
      log_on = 1'b0;
      @(posedge clk);
      $display("read order: %0d line reads for %0d passes of %0d lines", read_addr.size(), passes,
               lines);
      if (read_addr.size() != passes * lines) begin
        $display("ERROR: read order: %0d line reads, expected %0d", read_addr.size(),
                 passes * lines);
        errors++;
      end
      foreach (read_addr[k]) begin
        int     line;
        longint line_addr;
        line      = k % lines;
        line_addr = base + 64 * longint'(line);
        if (read_addr[k] != line_addr) begin
          $display("ERROR: read order: read %0d at %h, expected line %0d at %h", k, read_addr[k],
                   line, line_addr);
          errors++;
          break;
        end
      end
    end
    flush_board();

    // Query aborts of the pass being emitted, with the walker output mostly
    // stalled, so that jobs of the pass before may still wait in the walker
    set_knobs(30, 50, 70, 2, 40, 70, 20);
    query_abort_pct = 100;
    for (int i = 0; i < 40; i++) begin
      random_cmd(slot, 3);
      slot = (slot + 1) % SLOTS;
    end
    wait_idle("query abort");
    check_passes("query abort");
    flush_board();
    query_at_pass = 1'b1;
    for (int i = 0; i < 40; i++) begin
      random_cmd(slot, 0, 0);
      slot = (slot + 1) % SLOTS;
    end
    wait_idle("query abort at a pass start");
    check_passes("query abort at a pass start");
    query_abort_pct = 0;
    query_at_pass   = 1'b0;
    flush_board();

    $display("covered: %0d page faults, %0d line errors, %0d fetch aborts, %0d early ends",
             n_pagefault, n_lineerr, n_abort, n_early);
    $display(
        "covered: %0d suspends, %0d markers, %0d stale jobs, %0d resumes, %0d kept, %0d none, %0d guarded",
        n_susp_req, n_marker, n_stale, n_resume, n_kept, n_none, n_guard);
    if (n_preempt != n_susp_req || n_resume_stat < n_resume || n_marker != n_susp_req) begin
      $display(
          "ERROR: %0d preempt pulses, %0d resume pulses, %0d markers for %0d suspends and %0d resume jobs",
          n_preempt, n_resume_stat, n_marker, n_susp_req, n_resume);
      errors++;
    end
    $display("covered: %0d guarded resumes with STARVE_PAGES = 0", n_guard_zero);
    $display("covered: %0d aborts in a suspend, %0d of them after the last job", n_susp_abort,
             n_susp_abort_late);
    $display(
        "covered: %0d aborts before the cut, %0d failing the task, %0d forgotten, %0d faults forgotten, %0d failed resumes",
        n_window_early, n_abort_failed, n_abort_forgot, n_fault_forgot, n_fail_resume);
    $display("covered: %0d append aborts, %0d of them in a suspend", n_app_abort, n_app_abort_susp);
    $display("covered: %0d suspend requests after the task's last page", n_last_cut);
    $display("covered: %0d markers with another command in the sequencer", n_guard_marker);
    if (n_guard_marker < 1) begin
      $display("ERROR: no marker with another command in the sequencer reached");
      errors++;
    end
    if (n_last_cut < 3) begin
      $display("ERROR: too few suspend requests after the last page reached");
      errors++;
    end
    $display("covered: %0d query aborts, %0d jobs of an earlier pass translated after one",
             n_query_abort, n_query_before);
    if (n_query_abort < 20 || n_query_before < 3) begin
      $display("ERROR: too few query aborts reached");
      errors++;
    end
    if (n_abort_failed < 3 || n_abort_forgot < 3 || n_fail_resume < 3 || n_app_abort_susp < 3) begin
      $display("ERROR: too few aborts in a suspend reached");
      errors++;
    end
    if (n_susp_req < 20 || n_stale < 5 || n_resume < 10 || n_guard < 1 || n_none < 1
        || n_guard_zero < 1 || n_susp_abort_late < 3) begin
      $display("ERROR: too few preemption cases reached");
      errors++;
    end
    $display("covered: %0d jobs with appended tokens from the first position, %0d on a second page",
             n_app_first, n_app_second);
    if (n_app_first < 20 || n_app_second < 5) begin
      $display("ERROR: too few append tail pages reached");
      errors++;
    end
    if (n_pagefault < 5 || n_lineerr < 5 || n_abort < 5 || n_early < 5) begin
      $display("ERROR: too few error cases reached");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

  initial begin
    #(64'd10 * MAX_CYCLE + 1000);
    $display("ERROR: watchdog");
    $display("TEST FAILED");
    $fatal(1);
  end

endmodule
