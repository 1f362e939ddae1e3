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

  logic                   cmd_valid;
  logic                   cmd_ready;
  ew_cmd_t                cmd;
  logic                   pass_valid;
  logic                   pass_ready;
  ew_pass_t               pass;
  logic                   sj_valid;
  logic                   sj_ready;
  ew_job_t                sj;
  logic                   wj_valid;
  logic                   wj_ready;
  ew_job_t                wj;
  logic                   rq_valid;
  logic                   rq_ready;
  ew_rd_req_t             rq;
  logic       [      1:0] rs_valid;
  ew_rd_rsp_t [      1:0] rs;
  logic       [SLOTS-1:0] abort_walk;
  logic       [SLOTS-1:0] abort_fetch;

  ew_sched #(
      .CFG   (CFG),
      .cmd_t (ew_cmd_t),
      .pass_t(ew_pass_t),
      .job_t (ew_job_t)
  ) u_sched (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .part_default_i(PART_DEFAULT),
      .pass_valid_o  (pass_valid),
      .pass_ready_i  (pass_ready),
      .pass_o        (pass),
      .job_valid_o   (sj_valid),
      .job_ready_i   (sj_ready),
      .job_o         (sj),
      .abort_i       (abort_walk | abort_fetch)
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
      .abort_i       (abort_fetch),
      .abort_o       (abort_walk)
  );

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
    ew_job_t           jobs        [$];
    ew_pass_t          passes      [$];
    int                fault_idx;
    int                abort_after;
    longint            abort_edge;
    int                out_count;
    int                pass_count;
    int                final_pass;
    bit                done;
    bit                err_seen;
    ew_status_e        err_code;
    logic       [31:0] err_detail;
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

  ew_cmd_t cmd_q        [$];
  int      abort_plan_q [$];
  exp_cmd  all_q        [$];
  int      job_cmd_idx;
  int      pass_cmd_idx;
  int      accepted;
  int      finished;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        exp_cmd c;
        c             = new();
        c.cmd         = cmd;
        c.abort_after = abort_plan_q.pop_front();
        c.abort_edge  = -1;
        c.out_count   = 0;
        c.pass_count  = 0;
        c.final_pass  = -1;
        c.done        = 1'b0;
        c.err_seen    = 1'b0;
        build_expect(c);
        all_q.push_back(c);
        accepted++;
      end
      if (!cmd_valid || cmd_ready) begin
        if (cmd_q.size() > 0 && $urandom_range(99) >= cmd_gap_pct) begin
          cmd       <= cmd_q.pop_front();
          cmd_valid <= 1'b1;
        end else begin
          cmd_valid <= 1'b0;
        end
      end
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
  int   pres_cmd;
  int   pres_pass;
  int   sched_cmd;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_ready <= 1'b0;
      pass_hold  <= 1'b0;
    end else begin
      if (pass_valid && !pass_hold) begin
        if (pass.pass == 0) begin
          pres_cmd++;
          pres_pass = 0;
        end else begin
          pres_pass = int'(pass.pass);
        end
      end
      if (pass_valid && pass_ready) begin
        exp_cmd c;
        if (pass.pass == 0) pass_cmd_idx++;
        if (pass_cmd_idx < 1 || pass_cmd_idx > all_q.size()) begin
          $display("ERROR %0d: pass request for no accepted command", cycle);
          errors++;
        end else begin
          c = all_q[pass_cmd_idx-1];
          if (int'(pass.pass) != c.pass_count || c.pass_count >= c.passes.size()) begin
            $display("ERROR %0d: pass %0d out of order (expected %0d)", cycle, pass.pass,
                     c.pass_count);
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
      if (sj_valid && sj_ready) begin
        if (sj.cmd_first) sched_cmd++;
        if (!(pres_cmd > sched_cmd || (pres_cmd == sched_cmd && pres_pass >= int'(sj.pass)))) begin
          $display("ERROR %0d: job of pass %0d before its pass request", cycle, sj.pass);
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
    $display("      o %h lse %h err %0d detail %h", j.o_addr, j.lse_addr, j.err, j.err_detail);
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
        && a.cmd_first == e.cmd_first && a.part_first == e.part_first && a.high == e.high
        && a.dcode == e.dcode && a.fp8 == e.fp8 && a.rows == e.rows && a.bt_base == e.bt_base
        && a.k_base == e.k_base && a.v_base == e.v_base && a.scale_base == e.scale_base
        && a.page_shift == e.page_shift && a.scale_shift == e.scale_shift
        && a.o_addr == e.o_addr && a.lse_addr == e.lse_addr;
  endfunction

  int n_pagefault;
  int n_lineerr;
  int n_abort;
  int n_early;

  task automatic check_job(ew_job_t a, longint seen);
    exp_cmd  c;
    ew_job_t e;
    int      j;
    if (job_cmd_idx >= all_q.size()) begin
      job_error("job with no accepted command", a, a);
      return;
    end
    c = all_q[job_cmd_idx];
    j = c.out_count;
    if (j >= c.jobs.size()) begin
      job_error("job beyond the command's last page", a, a);
      return;
    end
    e = c.jobs[j];
    if (!core_match(a, e)) job_error("job fields", a, e);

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
    end else if (c.abort_edge >= 0 && seen >= c.abort_edge + 2) begin
      if (a.err != EW_ST_RDERR || a.err_detail != 0 || a.ppage_ok) begin
        job_error("fetch abort not applied", a, e);
      end
      c.err_seen   = 1'b1;
      c.err_code   = EW_ST_RDERR;
      c.err_detail = '0;
      n_abort++;
    end else if (j == c.fault_idx) begin
      if (a.err != e.err || a.err_detail != e.err_detail || a.ppage_ok) begin
        job_error("fault", a, e);
      end
      c.err_seen   = 1'b1;
      c.err_code   = e.err;
      c.err_detail = e.err_detail;
      if (e.err == EW_ST_PAGEFAULT) n_pagefault++;
      else n_lineerr++;
    end else if (a.err != EW_ST_OK || !a.ppage_ok || a.ppage != e.ppage) begin
      job_error("translation", a, e);
    end

    c.out_count++;
    if (a.cmd_last) begin
      if (!e.cmd_last) n_early++;
      c.final_pass = int'(a.pass);
      c.done       = 1'b1;
      job_cmd_idx++;
      finished++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      wj_ready    <= 1'b0;
      wj_hold     <= 1'b0;
      abort_fetch <= '0;
    end else begin
      abort_fetch <= '0;
      if (wj_valid && !wj_hold) wj_seen = cycle;
      if (wj_valid && wj_ready) begin
        exp_cmd c;
        c = (job_cmd_idx < all_q.size()) ? all_q[job_cmd_idx] : null;
        check_job(wj, wj_seen);
        jobs_out++;
        last_progress = cycle;

        // Fetch-side abort a few cycles after a planned number of jobs of the command
        if (c != null && !c.done && c.abort_after > 0 && c.out_count == c.abort_after) begin
          abort_cmd   = c;
          abort_delay = $urandom_range(6);
        end
      end
      if (abort_cmd != null) begin
        if (abort_cmd.done) begin
          abort_cmd = null;
        end else if (abort_delay == 0) begin
          abort_fetch[abort_cmd.cmd.slot] <= 1'b1;
          abort_cmd.abort_edge = cycle;
          abort_cmd            = null;
        end else begin
          abort_delay--;
        end
      end
      wj_hold  <= wj_valid && !wj_ready;
      wj_ready <= ($urandom_range(99) < job_ready_pct);
    end
  end

  // ===========================================================================
  // Reset behaviour
  // ===========================================================================

  always @(posedge clk) begin
    if ($test$plusargs("trace")) begin
      if (rq_valid && rq_ready) $display("%0d RQ addr %h tag %h", cycle, rq.addr, rq.tag);
      for (int k = 0; k < 2; k++)
      if (rs_valid[k]) $display("%0d RS%0d tag %h", cycle, k, rs[k].tag);
      if (sj_valid && sj_ready)
        $display(
            "%0d SJ cmd %0d pass %0d lpage %0d ok %0d f%0d l%0d",
            cycle,
            sj.cmd,
            sj.pass,
            sj.lpage,
            sj.ppage_ok,
            sj.cmd_first,
            sj.cmd_last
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
    cmd_q.push_back(c);
    abort_plan_q.push_back(abort_after);
  endtask

  task automatic wait_idle(string phase);
    longint start;
    start         = cycle;
    last_progress = cycle;
    while (cmd_q.size() != 0 || cmd_valid || finished != accepted
           || pass_cmd_idx != accepted || !all_passes_in()) begin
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
    cmd_q.delete();
    abort_plan_q.delete();
    job_cmd_idx  = 0;
    pass_cmd_idx = 0;
    accepted     = 0;
    finished     = 0;
    sched_cmd    = 0;
    pres_cmd     = 0;
    pres_pass    = 0;
  endtask

  task automatic do_reset(int hold);
    rst_n <= 1'b0;
    repeat (hold) @(posedge clk);
    flush_board();
    rst_n <= 1'b1;
  endtask

  // Random command of a given kind: 0 plain, 1 page fault, 2 line error, 3 fetch abort
  task automatic random_cmd(int slot, int kind);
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
    push_cmd(c, abort_after);
  endtask

  task automatic set_knobs(int job_pct, int pass_pct, int rd_pct, int lmin, int lmax, int rsp,
                           int gap);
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
    int      slot;
    ew_cmd_t c;
    longint  base;
    longint  t0;
    int      jobs0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    errors      = 0;
    n_pagefault = 0;
    n_lineerr   = 0;
    n_abort     = 0;
    n_early     = 0;
    cycle       = 0;
    line_reads  = 0;
    jobs_out    = 0;
    table_count = 0;
    wj_seen     = 0;
    slot        = 0;
    flush_board();
    set_knobs(80, 60, 70, 4, 40, 80, 30);

    // Start high so that the assertion is an edge whatever the initial state
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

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
    set_knobs(100, 100, 100, 10, 10, 100, 0);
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
    set_knobs(100, 100, 100, 10, 10, 100, 0);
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

    $display("covered: %0d page faults, %0d line errors, %0d fetch aborts, %0d early ends",
             n_pagefault, n_lineerr, n_abort, n_early);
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
