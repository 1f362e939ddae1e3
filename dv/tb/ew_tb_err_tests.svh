// =============================================================================
// ew_tb_err_tests.svh
// Error path and preemption corner tests
// =============================================================================

class ew_tb_err_tests extends ew_tb_ver_tests;

  // Key error on a later pass's first page. The value block of the previous
  // pass's last page comes back this late, so it is in flight at the error.
  localparam int unsigned LEAD_LEN = 320;
  localparam int unsigned LEAD_DELAY = 400;
  localparam int unsigned LEAD_FAR_PAGE = 10;

  // Append failing behind a long command. The normal one holds every value
  // slot while its delayed values are out.
  localparam int unsigned QUEUE_NORMAL_LEN = 160;
  localparam int unsigned QUEUE_HIGH_LEN = 1024;
  localparam int unsigned QUEUE_DELAY = 1000;

  // Next command cut behind a resumed one
  localparam int unsigned BEHIND_FIRST_LEN = 192;
  localparam int unsigned BEHIND_NEXT_LEN = 160;
  localparam int unsigned BEHIND_PART = 2;
  localparam int unsigned BEHIND_CUT_PAGE = 8;
  localparam int unsigned BEHIND_NEXT_CUT = 5;
  localparam int unsigned BEHIND_LAST_DELAY = 800;
  localparam int unsigned BEHIND_IN_FLIGHT = 600;

  // Done record against the release of its stale page. The held key burst
  // is let go this many cycles after the high command's acceptance.
  localparam int unsigned RELEASE_LEN = 160;
  localparam int unsigned RELEASE_PAGE = 5;
  localparam int unsigned RELEASE_BURST = 3;
  localparam int RELEASE_FIRST = 0;
  localparam int RELEASE_LAST = 10;

  // Stale FP8 pages whose scale lines are held through the high command
  localparam int unsigned SCALE_LEN = 320;
  localparam int unsigned SCALE_HELD_PAGES = 4;
  localparam longint unsigned SCALE_WAIT = 20_000;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    case (test_name)
      "err_pass_lead":      t_pass_lead();
      "err_app_queued":     t_app_queued();
      "cut_behind_resume":  t_cut_behind();
      "stale_done_release": t_done_release();
      "stale_scale_late":   t_scale_late();
      default:              super.run(test_name);
    endcase
  endtask

  // ===========================================================================
  // Port helpers
  // ===========================================================================

  // Bursts in [lo, hi) that completed after a cycle
  function int unsigned landed_after(longint unsigned lo, longint unsigned hi,
                                     longint unsigned after);
    int unsigned count = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].done_log[i];
        if (x.addr >= lo && x.addr < hi && x.cycle > after) count++;
      end
    end
    return count;
  endfunction

  task wait_landed_after(longint unsigned lo, longint unsigned hi, longint unsigned after,
                         int unsigned count, string what);
    longint unsigned begun = env.now();
    while (landed_after(
        lo, hi, after
    ) < count) begin
      env.wait_cycles(2);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: %s never landed", what);
    end
  endtask

  // Cycle of the last completion in [lo, hi) among the first `count` ones, 0
  // while fewer have completed
  function longint unsigned nth_landing(longint unsigned lo, longint unsigned hi,
                                        int unsigned count);
    longint unsigned cycles[$];
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        if (env.rd[p].done_log[i].addr >= lo && env.rd[p].done_log[i].addr < hi) begin
          cycles.push_back(env.rd[p].done_log[i].cycle);
        end
      end
    end
    if (cycles.size() < count) return 0;
    cycles.sort();
    return cycles[count-1];
  endfunction

  // First key burst of a command after a cycle and its page, 0 when none
  function longint unsigned key_after(ew_tb_cmd c, longint unsigned after, output int page);
    kv_ar_t list[$];
    kv_reads(c, list);
    page = -1;
    foreach (list[i]) begin
      if (list[i].key && list[i].cycle > after) begin
        page = list[i].page;
        return list[i].cycle;
      end
    end
    return 0;
  endfunction

  // Waits for the resume of a task cut by a high command, seen as its first
  // key burst after the high command's last one
  task wait_resume(ew_tb_cmd n, ew_tb_cmd h, output longint unsigned at, output int page);
    longint unsigned begun = env.now();
    longint unsigned after = 0;
    at = 0;
    while (at == 0) begin
      env.wait_cycles(4);
      if (after == 0) after = keys_issued(h);
      if (after != 0) at = key_after(n, after, page);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: tag %0d never resumed", n.tag);
    end
    $display("test: tag %0d resumed at page %0d, cycle %0d", n.tag, page, at);
  endtask

  task expect_counts(stats_t base_stats, string what, int unsigned preempt, int unsigned resume);
    stats_t          end_stats;
    longint unsigned p;
    longint unsigned r;
    snapshot(1'b0, end_stats);
    p = end_stats[EW_STAT_PREEMPT] - base_stats[EW_STAT_PREEMPT];
    r = end_stats[EW_STAT_RESUME] - base_stats[EW_STAT_RESUME];
    $display("test: %s: %0d suspends, %0d resumes", what, p, r);
    if (p != 64'(preempt) || r != 64'(resume)) begin
      error($sformatf(
            "%s: %0d suspends and %0d resumes, expected %0d and %0d", what, p, r, preempt, resume));
    end
  endtask

  // ===========================================================================
  // Key error on a later pass's first page
  // ===========================================================================

  // A key burst of the first page answers with an error from its second read
  // on, which is pass 1's, and the value block of pass 0's last page is
  // delayed, so it is still in flight when that error returns. The error
  // stops pass 1 only. Pass 0 completes and writes its rows and its LSE, pass
  // 1 writes nothing, and pages far enough into pass 1 are never read again.
  task lead_round(int unsigned groups, int unsigned tokens, int unsigned dcode, int unsigned burst,
                  bit [1:0] resp);
    ew_tb_cmd        c = cmd(groups, tokens, dcode, LEAD_LEN);
    longint unsigned bad;
    longint unsigned tail;
    longint unsigned failed;
    longint unsigned tail_end;
    longint unsigned row_bytes;
    int unsigned     rows0;
    int unsigned     rows1;
    int unsigned     lse;
    int unsigned     far_reads;
    int unsigned     far_want;

    env.build(c);
    bad  = c.key_block(c.first_page) + 256 * burst;
    tail = c.value_block(c.last_page);
    tb_model_read_error_after(bad, bad + 256, int'(resp), 1);
    env.mem.add_read_delay(tail, tail + 64'(c.block_bytes), LEAD_DELAY);
    submit_normal(c);
    expect_model(c, EW_ST_RDERR, 32'(resp));

    // The memory answers with the error from the second read on
    wait_ar(bad, 0, "pass 0 read of the failing key burst");
    env.mem.read_errors.push_back('{lo: bad, hi: bad + 256, resp: resp});
    env.wait_all();

    failed    = error_landing(bad, bad + 256, 0);
    tail_end  = nth_landing(tail, tail + 64'(c.block_bytes), bursts(c));
    row_bytes = 64'(2 * c.dim);
    rows0     = writes_in(c.o_addr, c.o_addr + 8 * row_bytes);
    rows1     = writes_in(c.o_addr + 8 * row_bytes, c.o_addr + c.out_span);
    lse       = writes_in(c.lse_addr & ~64'h3F, (c.lse_addr & ~64'h3F) + 64);
    far_reads = reads_from(c, LEAD_FAR_PAGE);
    far_want  = 2 * bursts(c) * (c.last_page - LEAD_FAR_PAGE + 1);
    $display(
        "test: %s error at cycle %0d, pass 0 values end at %0d, %0d pass 0 and %0d pass 1 output bursts, %0d LSE bursts, %0d bursts from page %0d",
        c.describe(), failed, tail_end, rows0, rows1, lse, far_reads, LEAD_FAR_PAGE);
    if (failed == 0) error($sformatf("%s: the key burst never failed", c.describe()));
    if (failed != 0 && tail_end != 0 && tail_end <= failed) begin
      error($sformatf(
            "%s: pass 0 values landed at cycle %0d, before the error at %0d",
            c.describe(),
            tail_end,
            failed
            ));
    end
    if (rows0 == 0) error($sformatf("%s: no output row of pass 0 written", c.describe()));
    if (rows1 != 0) error($sformatf("%s: %0d output bursts of pass 1", c.describe(), rows1));
    if (lse != 1)
      error($sformatf("%s: %0d LSE bursts, expected pass 0's alone", c.describe(), lse));
    if (far_reads != far_want) begin
      error($sformatf(
            "%s: %0d page bursts from page %0d, expected pass 0's %0d",
            c.describe(),
            far_reads,
            LEAD_FAR_PAGE,
            far_want
            ));
    end
  endtask

  task t_pass_lead();
    open_test("err_pass_lead");
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_writes();
    env.waive_accuracy("because every command ends in a read error");
    lead_round(8, 2, 1, 0, EW_RESP_SLVERR);
    lead_round(4, 3, 0, 5, EW_RESP_DECERR);
    end_test();
  endtask

  // ===========================================================================
  // Append failing while its command waits behind a long one
  // ===========================================================================

  // Checks a failed append command against its error response. It writes no
  // output or LSE and issues no page burst later than ABORT_LAG cycles after
  // the response, and before the response it has issued none but a high
  // command's first key burst.
  function void check_queued(ew_tb_cmd c, longint unsigned failed, longint unsigned ahead_end,
                             string what);
    kv_ar_t      list      [$];
    int unsigned early = 0;
    int unsigned late = 0;
    int unsigned writes;
    kv_reads(c, list);
    foreach (list[i]) begin
      bit first_key = c.high && list[i].key && list[i].page == int'(c.first_page) &&
          list[i].offset == 0 && list[i].cycle < c.accept_cycle + CUT_SLACK;
      if (first_key) continue;
      if (list[i].cycle <= failed) early++;
      if (list[i].cycle > failed + ABORT_LAG) late++;
    end
    writes = writes_in(c.o_addr, c.o_addr + c.out_span) +
        writes_in(c.lse_addr & ~64'h3F, c.lse_addr + c.lse_span);
    $display(
        "test: %s: %s failed at cycle %0d, the command ahead reads until %0d, %0d page bursts before, %0d later than %0d cycles after, %0d output writes, record status %0d detail %0d flags %h count %0d",
        c.describe(), what, failed, ahead_end, early, late, ABORT_LAG, writes, c.status(),
        c.rec[1], c.rec[0][31:24], c.rec[2]);
    if (failed == 0) begin
      error($sformatf("%s: the %s never failed", c.describe(), what));
      return;
    end
    if (ahead_end <= failed) begin
      error($sformatf(
            "%s: the command ahead stopped reading at cycle %0d, before the failure",
            c.describe(),
            ahead_end
            ));
    end
    if (early != 0) error($sformatf("%s: %0d page bursts before the failure", c.describe(), early));
    if (late != 0) begin
      error($sformatf(
            "%s: %0d page bursts more than %0d cycles after the failure",
            c.describe(),
            late,
            ABORT_LAG
            ));
    end
    if (writes != 0) error($sformatf("%s: %0d output or LSE writes", c.describe(), writes));
    if (c.rec[0][31:24] != 0 || c.rec[2] != 0) begin
      error($sformatf(
            "%s: the model gives flags %h and count %0d", c.describe(), c.rec[0][31:24], c.rec[2]));
    end
  endfunction

  // The failing append command, with its tail page's entry all ones or SLVERR
  // on its first source beat. Returns the range of the failing response.
  function ew_tb_cmd failing_append(bit fault, int unsigned dcode, int unsigned len,
                                    output longint unsigned lo, output longint unsigned hi);
    ew_tb_cmd    c = acmd(1'b0, 2, 1, dcode, len);
    int unsigned tail = (len - 1) / EW_TOKENS;
    if (fault) begin
      c.fault_lpage  = int'(tail);
      c.app_no_write = 1'b1;
    end else begin
      c.app_skip_rows = 1'b1;
    end
    build_app(c);
    if (fault) begin
      lo = (c.bt_base + 64'(4 * tail)) & ~64'h3F;
    end else begin
      lo = c.app_addr;
      env.mem.add_read_error(lo, lo + 64, EW_RESP_SLVERR);
    end
    hi = lo + 64;
    return c;
  endfunction

  // A normal command of ten pages whose values from page 2 on come back late
  // holds every value slot, so the append command behind it finds no staging
  // space until long after its append has failed. The tail page of the fault
  // case lies in a block-table line that the walker reaches only late in the
  // command, so the first landing of that line is the append writer's.
  task queued_normal(bit fault);
    ew_tb_cmd        a = make(1'b0, 8, 1, 1, QUEUE_NORMAL_LEN);
    ew_tb_cmd        b;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned failed;
    for (int unsigned lp = 2; lp <= a.last_page; lp++) begin
      env.mem.add_read_delay(a.value_block(lp), a.value_block(lp) + 64'(a.block_bytes),
                             QUEUE_DELAY);
    end
    if (fault) b = failing_append(1'b1, 0, 1000, lo, hi);
    else b = failing_append(1'b0, 1, 200, lo, hi);
    submit_normal(a, 1'b0);
    queue_app(b, 1'b0, 1'b0, fault ? EW_ST_PAGEFAULT : EW_ST_RDERR);
    expect_model(b, fault ? EW_ST_PAGEFAULT : EW_ST_RDERR,
                 fault ? 32'(b.fault_lpage) : 32'(EW_RESP_SLVERR));
    env.ring_doorbell();
    env.wait_all();
    failed = first_landing(lo, hi, b.accept_cycle, fault);
    check_queued(b, failed, nth_landing(
                 a.value_block(2), a.value_block(2) + 64'(a.block_bytes), bursts(a)),
                 fault ? "tail page translation" : "source read");
  endtask

  // A long high command and a high command with append behind it in one
  // doorbell. The second waits in the scheduler until the first one's jobs
  // are out, long after its append has failed.
  task queued_high(bit fault);
    ew_tb_cmd        a = make(1'b0, 8, 1, 0, QUEUE_HIGH_LEN);
    ew_tb_cmd        b;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned failed;
    b = failing_append(fault, 1, 200, lo, hi);
    env.submit(a, 1'b0, 1'b1);
    highs.push_back(a);
    queue_app(b, 1'b0, 1'b1, fault ? EW_ST_PAGEFAULT : EW_ST_RDERR);
    expect_model(b, fault ? EW_ST_PAGEFAULT : EW_ST_RDERR,
                 fault ? 32'(b.fault_lpage) : 32'(EW_RESP_SLVERR));
    env.ring_doorbell(1'b1);
    env.wait_all();
    failed = first_landing(lo, hi, b.accept_cycle, fault);
    check_queued(b, failed, last_key_ar(a), fault ? "tail page translation" : "source read");
  endtask

  task t_app_queued();
    open_test("err_app_queued");
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_writes();
    stop_unless_built();
    queued_normal(1'b0);
    queued_normal(1'b1);
    queued_high(1'b1);
    queued_high(1'b0);
    finish_app();
  endtask

  // ===========================================================================
  // Next command cut behind a resumed one
  // ===========================================================================

  // Two normal commands with partitions of two pages, so every save holds a
  // merge bank as well. A first high command cuts the first command at page
  // 8. The second command is taken once the resumed first one has sent its
  // last jobs, and a second high command cuts it while the first one still
  // restores (the high descriptor is let in when a value burst of the first
  // resumed page lands) or while it completes its delayed last page. A third
  // high command then cuts the second command at page 5, a save that needs
  // two slots, which the first command's images must no longer hold.
  task behind_round(bit restoring);
    ew_tb_cmd        n1 = part_cmd(8, 1, 1, BEHIND_FIRST_LEN, BEHIND_PART);
    ew_tb_cmd        n2 = part_cmd(8, 1, 1, BEHIND_NEXT_LEN, BEHIND_PART);
    ew_tb_cmd        h1 = make(1'b0, 4, 1, 1, 48);
    ew_tb_cmd        h2 = make(1'b0, 4, 1, 1, 48);
    ew_tb_cmd        h3 = make(1'b0, 4, 1, 0, 48);
    ew_tb_cmd        all                                                                       [5];
    int              cut1;
    int              hold2;
    int              hold3;
    int              vhold;
    int              page;
    int              n2_page;
    longint unsigned resumed;
    longint unsigned n2_resumed;
    longint unsigned vb;
    longint unsigned last_vb;
    kv_ar_t          list                                                                      [$];
    int unsigned     again = 0;
    stats_t          base_stats;
    string           label = restoring ? "cut during the restore" : "cut during the last page";

    env.build(n1);
    env.build(n2);
    snapshot(1'b0, base_stats);
    last_vb = n1.value_block(n1.last_page);
    if (!restoring)
      env.mem.add_read_delay(last_vb, last_vb + 64'(n1.block_bytes), BEHIND_LAST_DELAY);

    preempt_at(n1, h1, BEHIND_CUT_PAGE, 2, 0, 1'b1, cut1);
    submit_normal(n2);
    submit_held_high(h2, hold2);
    wait_resume(n1, h1, resumed, page);

    if (restoring) begin
      vb = n1.value_block(page);
      wait_landed_after(vb, vb + 64'(n1.block_bytes), resumed, 1, "first resumed value burst");
    end else begin
      wait_ar(last_vb, resumed, "last value block");
      env.wait_cycles(BEHIND_IN_FLIGHT);
    end
    release_high(hold2, h2);
    wait_resume(n2, h2, n2_resumed, n2_page);

    // Held values of the second command's page 5 after its resume
    vb    = n2.value_block(BEHIND_NEXT_CUT);
    vhold = env.mem.add_hold(vb + 512, vb + 64'(n2.block_bytes));
    submit_held_high(h3, hold3);
    wait_landed_after(vb, vb + 512, n2_resumed, 2, "values before the hold");
    wait_landed_after(n2.key_block(BEHIND_NEXT_CUT + 1), n2.key_block(BEHIND_NEXT_CUT + 1
                      ) + 64'(n2.block_bytes), n2_resumed, bursts(n2), "keys of the next page");
    env.wait_cycles(SETTLE);
    release_high(hold3, h3);
    env.wait_cycles(SETTLE);
    env.mem.release_hold(vhold);
    env.wait_all();

    // The first command is not cut again, and the second resumes at its start
    kv_reads(n1, list);
    foreach (list[i]) if (list[i].key && list[i].cycle > h2.accept_cycle + CUT_SLACK) again++;
    $display(
        "test: %s: high tag %0d accepted at cycle %0d, %0d resumed at %0d, %0d key bursts of tag %0d after it",
        label, h2.tag, h2.accept_cycle, n1.tag, resumed, again, n1.tag);
    void'(check_suspend(n1, h1, cut1));
    if (again != 0)
      error($sformatf(
            "%s: tag %0d read %0d key bursts after high tag %0d", label, n1.tag, again, h2.tag));
    if (n2_page != int'(n2.first_page)) begin
      error($sformatf(
            "%s: tag %0d resumed at page %0d after a cut before its first page",
            label,
            n2.tag,
            n2_page
            ));
    end
    void'(check_suspend(n2, h3, position(n2, 0, BEHIND_NEXT_CUT)));

    // Every command completed once, with its record compared with the model
    all = '{n1, n2, h1, h2, h3};
    foreach (all[i]) begin
      if (all[i].record_aw_cycle == 0 || env.sb.live.exists(int'(all[i].tag))) begin
        error($sformatf("%s: tag %0d did not complete", label, all[i].tag));
      end
    end
    expect_counts(base_stats, label, 3, 3);
  endtask

  task t_cut_behind();
    open_test("cut_behind_resume");
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    behind_round(1'b1);
    behind_round(1'b0);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Done record in the cycle its stale page is released
  // ===========================================================================

  // Key burst 3 of page 5 is held, so the key side waits at that page and the
  // output array finishes page 4. A high command cuts the task there, which
  // makes page 5 stale with its units taken. The held burst is let go a
  // number of cycles after the acceptance that steps from round to round, so
  // that in some round its done record reaches the staging buffer in the
  // cycle the stale page's units are released. The freed units go to later
  // pages, which a kept done record would mark as landed early.
  task release_round(int delay);
    ew_tb_cmd        n = make(1'b0, 8, 1, 1, RELEASE_LEN);
    ew_tb_cmd        h = make(1'b0, 4, 1, 1, 48);
    int              khold;
    int              dhold;
    longint unsigned kb = n.key_block(RELEASE_PAGE);
    longint unsigned held = kb + 256 * RELEASE_BURST;
    khold = env.mem.add_hold(held, held + 256);
    submit_normal(n);
    submit_held_high(h, dhold);
    wait_landed(n.value_block(RELEASE_PAGE - 1), n.value_block(RELEASE_PAGE - 1
                ) + 64'(n.block_bytes), bursts(n), "values of the page before");
    wait_landed(kb, held, RELEASE_BURST, "keys before the held burst");
    env.wait_cycles(SETTLE);
    release_high(dhold, h);
    while (env.now() < h.accept_cycle + 64'(delay)) env.wait_cycles(1);
    env.mem.release_hold(khold);
    $display("test: tag %0d key burst %0d of page %0d let go %0d cycles after the acceptance",
             n.tag, RELEASE_BURST, RELEASE_PAGE, env.now() - h.accept_cycle);
    env.wait_all();
    void'(check_suspend(n, h, position(n, 0, RELEASE_PAGE - 1)));
  endtask

  task t_done_release();
    stats_t base_stats;
    open_test("stale_done_release");
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    snapshot(1'b0, base_stats);
    for (int delay = RELEASE_FIRST; delay <= RELEASE_LAST; delay++) release_round(delay);
    expect_counts(base_stats, "stale done rounds", RELEASE_LAST - RELEASE_FIRST + 1,
                  RELEASE_LAST - RELEASE_FIRST + 1);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Stale FP8 page retired before its scale lands
  // ===========================================================================

  // An FP8 task with one scale line per page is cut at `page`, and the scale
  // lines of the four pages after it are held from before the acceptance
  // until the high command has completed. The stale pages ahead of the high
  // command's pages in the staging buffer must retire without their scales,
  // or the high command could not complete.
  task scale_round(int unsigned dcode, int unsigned page);
    ew_tb_fp8_cmd    n = fcmd(8, 1, dcode, SCALE_LEN);
    ew_tb_cmd        h = make(1'b0, 4, 1, 1, 48);
    int              holds                            [SCALE_HELD_PAGES];
    longint unsigned lines                            [SCALE_HELD_PAGES];
    int              cut;
    longint unsigned begun;
    int unsigned     issued = 0;
    int unsigned     early = 0;
    stats_t          base_stats;

    n.scale_shift = 6;
    n.build(env.mem, env.alloc);
    fp8_cmds.push_back(n);
    snapshot(1'b0, base_stats);
    foreach (lines[i]) begin
      lines[i] = scale_entry(n, n.ppage[page+1+i]) & ~64'h3F;
      holds[i] = env.mem.add_hold(lines[i], lines[i] + 64);
    end
    preempt_at(n, h, page, 2, 0, 1'b1, cut);

    begun = env.now();
    while (h.record_aw_cycle == 0 && env.now() - begun < SCALE_WAIT) env.wait_cycles(8);
    foreach (lines[i]) begin
      if (first_ar(lines[i], 0) != 0 && first_ar(lines[i], 0) < h.accept_cycle) issued++;
      if (landed(lines[i], lines[i] + 64) != 0) early++;
    end
    $display(
        "test: %s cut at page %0d, high tag %0d record at cycle %0d, %0d of %0d held scale lines read before the acceptance, %0d landed",
        n.describe(), cut, h.tag, h.record_aw_cycle, issued, SCALE_HELD_PAGES, early);
    if (h.record_aw_cycle == 0) begin
      error($sformatf("high tag %0d did not complete while the stale pages' scales were held", h.tag
            ));
    end
    if (issued == 0)
      error($sformatf("%s: no held scale line was read before the cut", n.describe()));
    if (early != 0) error($sformatf("%s: %0d held scale lines landed early", n.describe(), early));
    foreach (holds[i]) env.mem.release_hold(holds[i]);
    env.wait_all();
    void'(check_suspend(n, h, cut));
    expect_counts(base_stats, $sformatf("FP8 cut at page %0d", page), 1, 1);
  endtask

  task t_scale_late();
    open_test("stale_scale_late");
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    scale_round(1, 6);
    scale_round(0, 9);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

endclass
