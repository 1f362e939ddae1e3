// =============================================================================
// ew_tb_preempt_tests.svh
// Preemption, suspend and starvation tests
// =============================================================================

class ew_tb_preempt_tests extends ew_tb_splitk_tests;

  localparam longint unsigned HIGH_BOUND = 96;
  localparam int unsigned QUEUED_NORMAL = 15;
  localparam int unsigned NORMAL_SLOTS = TB_CFG.cmd_slots - 1;
  localparam int unsigned STARVE_LIMIT_RESET = 10000;
  localparam int unsigned STARVE_PAGES_RESET = 16;
  localparam longint unsigned WAIT_LIMIT = 400_000;

  // Reads in flight that show the normal class holds most of its share
  localparam int unsigned SHARE_TAKEN = 2 * TB_CFG.trk_normal * 4 / 5;

  // The suspend point is fixed when the scheduler takes the high command, a
  // few cycles after its descriptor lands, so normal reads issued in this
  // window after the acceptance are not held against the suspend
  localparam longint unsigned CUT_SLACK = 64;

  // Cycles the testbench waits after a hold is released or a value lands,
  // so the engine has taken what it was given
  localparam int unsigned SETTLE = 100;

  // A high command that waits for a held normal command never lands its first
  // page, so the stale-burst test gives up after this many cycles
  localparam longint unsigned STALE_WAIT = 20_000;

  // Bound of a check that places no cut
  localparam int UNBOUNDED = -2;

  // A pause in a command's page reads longer than this counts as a suspension
  localparam longint unsigned GAP_MIN = 400;

  // Resume overhead allowed on top of the starvation limit and one high command
  localparam longint unsigned RESUME_SLACK = 1000;

  // Starvation settings of the stream, window and spaced tests
  localparam int unsigned STREAM_LIMIT = 1500;
  localparam int unsigned STREAM_PAGES = 4;
  localparam int unsigned STREAM_HIGHS = 28;
  localparam int unsigned WINDOW_LIMIT = 800;
  localparam int unsigned WINDOW_PAGES = 8;
  localparam int unsigned SPACED_LIMIT = 2500;
  localparam int unsigned SPACED_PAGES = 4;
  localparam int unsigned SPACED_HIGHS = 10;
  localparam int unsigned KEY_SLOT_LIMIT = 600;
  localparam int unsigned KEY_SLOT_PAGES = 1;

  typedef struct {
    longint unsigned cycle;
    int              page;
    bit              key;
    int unsigned     offset;
    int unsigned     port;
  } kv_ar_t;

  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    int unsigned     pages;
    bit              last;
  } run_t;

  ew_tb_cmd        highs         [$];
  ew_tb_cmd        normals       [$];
  int unsigned     check_errors;
  bit              bound_checked;
  int unsigned     lagged;
  longint unsigned resume_cycle;
  stats_t          case_base;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 8 || test_name.substr(0, 7) != "preempt_") begin
      super.run(test_name);
      return;
    end
    name = test_name;
    env.csr.read(EW_CSR_BUILD, build_bits);
    fp8_built = build_bits[0];
    case (name)
      "preempt_lat_bf16_d64":  t_latency(1'b0, 0, 1'b0);
      "preempt_lat_bf16_d128": t_latency(1'b0, 1, 1'b0);
      "preempt_lat_bf16_d256": t_latency(1'b0, 2, 1'b0);
      "preempt_lat_fp8_d64":   t_latency(1'b1, 0, 1'b0);
      "preempt_lat_fp8_d128":  t_latency(1'b1, 1, 1'b0);
      "preempt_lat_fp8_d256":  t_latency(1'b1, 2, 1'b0);
      "preempt_lat_window":    t_latency(1'b0, 1, 1'b1);
      "preempt_phases":        t_phases();
      "preempt_backpressure":  t_backpressure();
      "preempt_restore":       t_restore();
      "preempt_splitk":        t_splitk_pass();
      "preempt_stale_late":    t_stale_late();
      "preempt_errors":        t_errors();
      "preempt_reset":         t_reset();
      "preempt_starve_stream": t_starve_stream();
      "preempt_starve_window": t_starve_window();
      "preempt_spaced":        t_spaced();
      "preempt_random":        t_preempt_random();
      "preempt_free_order":    t_free_order();
      "preempt_replay_idle":   t_replay_idle();
      "preempt_key_slot":      t_key_slot();
      "preempt_back_to_back":  t_back_to_back();
      "preempt_bank_recut":    t_bank_recut();
      default:                 $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Read traffic at the ports
  // ===========================================================================

  // Page bursts of one command on both ports, in AR order
  function void kv_reads(ew_tb_cmd c, ref kv_ar_t list[$]);
    int unsigned at[2] = '{0, 0};
    list.delete();
    forever begin
      int port = -1;
      ew_tb_axi_rd::xfer_t x;
      for (int p = 0; p < 2; p++) begin
        if (at[p] < env.rd[p].ar_log.size() &&
            (port < 0 || env.rd[p].ar_log[at[p]].cycle < env.rd[port].ar_log[at[port]].cycle)) begin
          port = p;
        end
      end
      if (port < 0) break;
      x = env.rd[port].ar_log[at[port]];
      at[port]++;
      for (int k = 0; k < 2; k++) begin
        int page = c.page_of(x.addr, x.len, k == 0);
        if (page >= 0) begin
          list.push_back(
              '{cycle: x.cycle, page: page, key: k == 0,
              offset: int'((x.addr - ((k == 0) ? c.key_block(page) : c.value_block(page))) >> 8),
              port: port});
        end
      end
    end
  endfunction

  // Bursts that completed in [lo, hi), on either port
  function int unsigned landed(longint unsigned lo, longint unsigned hi);
    int unsigned count = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        if (env.rd[p].done_log[i].addr >= lo && env.rd[p].done_log[i].addr < hi) count++;
      end
    end
    return count;
  endfunction

  task wait_landed(longint unsigned lo, longint unsigned hi, int unsigned count, string what);
    bit done;
    wait_landed_for(lo, hi, count, WAIT_LIMIT, done);
    if (!done) $fatal(1, "test: %s never landed", what);
  endtask

  task wait_landed_for(longint unsigned lo, longint unsigned hi, int unsigned count,
                       longint unsigned limit, output bit done);
    longint unsigned begun = env.now();
    done = 1'b1;
    while (landed(
        lo, hi
    ) < count) begin
      env.wait_cycles(4);
      if (env.now() - begun > limit) begin
        done = 1'b0;
        return;
      end
    end
  endtask

  // First AR of an address after a cycle, 0 when none
  function longint unsigned first_ar(longint unsigned addr, longint unsigned after);
    longint unsigned best = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].ar_log[i]) begin
        if (env.rd[p].ar_log[i].addr == addr && env.rd[p].ar_log[i].cycle >= after &&
            (best == 0 || env.rd[p].ar_log[i].cycle < best)) begin
          best = env.rd[p].ar_log[i].cycle;
        end
      end
    end
    return best;
  endfunction

  task wait_ar(longint unsigned addr, longint unsigned after, string what);
    longint unsigned begun = env.now();
    while (first_ar(
        addr, after
    ) == 0) begin
      env.wait_cycles(4);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: %s never issued", what);
    end
  endtask

  function int unsigned bursts(ew_tb_cmd c);
    return c.block_bytes / 256;
  endfunction

  function void error(string text);
    $display("ERROR test: %s", text);
    check_errors++;
  endfunction

  // ===========================================================================
  // Commands and descriptor holds
  // ===========================================================================

  // A high command whose descriptor read waits in memory streams_to released
  task submit_held_high(ew_tb_cmd c, output int hold);
    longint unsigned slot = env.hring_base + 128 * env.htail;
    hold = env.mem.add_hold(slot, slot + 128);
    env.submit(c, 1'b1, 1'b1);
    highs.push_back(c);
  endtask

  task release_high(int hold, ew_tb_cmd c);
    longint unsigned begun = env.now();
    env.mem.release_hold(hold);
    while (!c.accepted) begin
      env.wait_cycles(1);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: tag %0d never accepted", c.tag);
    end
    $display("test: high tag %0d accepted at cycle %0d", c.tag, c.accept_cycle);
  endtask

  task submit_normal(ew_tb_cmd c, bit doorbell = 1'b1);
    env.submit(c, doorbell);
    normals.push_back(c);
  endtask

  function ew_tb_cmd make(bit fp8, int unsigned groups, int unsigned tokens, int unsigned dcode,
                          int unsigned len);
    if (fp8) begin
      ew_tb_fp8_cmd f = fcmd(groups, tokens, dcode, len);
      f.build(env.mem, env.alloc);
      fp8_cmds.push_back(f);
      return f;
    end else begin
      ew_tb_cmd c = cmd(groups, tokens, dcode, len);
      env.build(c);
      return c;
    end
  endfunction

  task set_starve(int unsigned limit, int unsigned pages);
    env.csr.write(EW_CSR_STARVE_LIMIT, limit);
    env.csr.write(EW_CSR_STARVE_PAGES, pages);
    env.csr.expect_reg(EW_CSR_STARVE_LIMIT, limit);
    env.csr.expect_reg(EW_CSR_STARVE_PAGES, pages, 32'hFFFF);
  endtask

  // Waits streams_to a normal command's first key burst has issued and it has
  // streamed for a while
  task wait_streaming(ew_tb_cmd c, int unsigned cycles);
    wait_ar(c.key_block(c.first_page), 0, $sformatf("first key burst of tag %0d", c.tag));
    env.wait_cycles(cycles);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // First-key latency of one high command, from its descriptor's last beat to
  // the AR of the first 256 bytes of its first inline page's key block
  // A failed command may end without one, which gives -1
  function longint latency_of(ew_tb_cmd c);
    longint unsigned at;
    at = c.accepted ? first_ar(c.key_block(c.first_page), c.accept_cycle) : 0;
    if (at == 0) begin
      if (c.status() == 0) error($sformatf("high tag %0d issued no first key burst", c.tag));
      return -1;
    end
    return longint'(at - c.accept_cycle);
  endfunction

  // STAT_HIGH_LAT_MAX counts to the first key burst of any page, which is the
  // same burst when the engine issues the first inline burst first
  function longint any_key_latency(ew_tb_cmd c);
    kv_ar_t list[$];
    kv_reads(c, list);
    foreach (list[i]) begin
      if (list[i].key && c.accepted && list[i].cycle >= c.accept_cycle) begin
        return longint'(list[i].cycle - c.accept_cycle);
      end
    end
    return -1;
  endfunction

  // Another high command accepted before this one and not yet completed at
  // its acceptance. The first key read of such a command has no bound.
  function bit high_ahead(ew_tb_cmd c);
    foreach (highs[i]) begin
      if (highs[i] != c && highs[i].accepted && highs[i].accept_cycle < c.accept_cycle &&
          (highs[i].record_aw_cycle == 0 || highs[i].record_aw_cycle > c.accept_cycle)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every high command with no other high command ahead against the bound,
  // and the worst of all against STAT_HIGH_LAT_MAX
  task check_latency(string label, bit bound);
    stats_t          stats;
    longint unsigned worst = 0;
    longint unsigned worst_any = 0;
    foreach (highs[i]) begin
      longint cycles = latency_of(highs[i]);
      longint any = any_key_latency(highs[i]);
      if (any > 0 && $unsigned(any) > worst_any) worst_any = $unsigned(any);
      if (cycles < 0) continue;
      if (high_ahead(highs[i])) begin
        $display(
            "test: high tag %0d first key read %0d cycles after acceptance, behind another high command",
            highs[i].tag, cycles);
        continue;
      end
      $display("test: high tag %0d first key read %0d cycles after acceptance", highs[i].tag,
               cycles);
      if ($unsigned(cycles) > worst) worst = $unsigned(cycles);
      if (bound && cycles > HIGH_BOUND) begin
        error($sformatf(
              "high tag %0d first key read after %0d cycles, bound %0d",
              highs[i].tag,
              cycles,
              HIGH_BOUND
              ));
      end
    end
    if (label != "") $display("MEASURE %s %0d %0d", label, worst, HIGH_BOUND);
    snapshot(1'b0, stats);
    $display("test: STAT_BUSY %0d cycles", stats[EW_STAT_BUSY]);
    if (latency_copy != worst_any) begin
      error($sformatf("STAT_HIGH_LAT_MAX is %0d, testbench worst %0d", latency_copy, worst_any));
    end
  endtask

  // Suspensions and resumes, exactly or as a floor when the count depends on timing
  task check_counts(int preempt, int resume, bit exact = 1'b1);
    stats_t stats;
    snapshot(1'b0, stats);
    $display("test: STAT_PREEMPT %0d STAT_RESUME %0d", stats[EW_STAT_PREEMPT],
             stats[EW_STAT_RESUME]);
    if (exact && preempt >= 0 && stats[EW_STAT_PREEMPT] != longint'(preempt)) begin
      error($sformatf("STAT_PREEMPT is %0d, expected %0d", stats[EW_STAT_PREEMPT], preempt));
    end
    if (exact && resume >= 0 && stats[EW_STAT_RESUME] != longint'(resume)) begin
      error($sformatf("STAT_RESUME is %0d, expected %0d", stats[EW_STAT_RESUME], resume));
    end
    if (!exact && stats[EW_STAT_PREEMPT] < longint'(preempt)) begin
      error($sformatf("STAT_PREEMPT is %0d, expected at least %0d", stats[EW_STAT_PREEMPT], preempt
            ));
    end
    if (!exact && stats[EW_STAT_RESUME] > stats[EW_STAT_PREEMPT]) begin
      error(
          $sformatf(
          "STAT_RESUME %0d is above STAT_PREEMPT %0d", stats[EW_STAT_RESUME], stats[EW_STAT_PREEMPT]
          ));
    end
  endtask

  // AR cycle of the last key burst once every key burst of the command has
  // issued, 0 before. The next job's keys may pass this command's last values.
  function longint unsigned keys_issued(ew_tb_cmd c);
    kv_ar_t      list     [$];
    int unsigned keys = 0;
    kv_reads(c, list);
    foreach (list[i]) if (list[i].key) keys++;
    if (keys < bursts(c) * (c.last_page - c.first_page + 1)) return 0;
    return last_key_ar(c);
  endfunction

  function longint unsigned last_key_ar(ew_tb_cmd c);
    kv_ar_t list[$];
    longint unsigned last = 0;
    kv_reads(c, list);
    foreach (list[i]) if (list[i].key) last = list[i].cycle;
    return last;
  endfunction

  // Last key burst of a high command on each read port. A port on which it
  // issued no key burst takes its first key burst on the other port.
  function void high_key_ends(ew_tb_cmd h, output longint unsigned ends[2]);
    kv_ar_t          list      [$];
    longint unsigned first = 0;
    ends = '{0, 0};
    kv_reads(h, list);
    foreach (list[i]) begin
      if (!list[i].key) continue;
      if (first == 0) first = list[i].cycle;
      ends[list[i].port] = list[i].cycle;
    end
    foreach (ends[p]) if (ends[p] == 0) ends[p] = first;
  endfunction

  // First key burst of a command on either port, 0 when none
  function longint unsigned first_key_of(ew_tb_cmd c);
    kv_ar_t list[$];
    kv_reads(c, list);
    foreach (list[i]) if (list[i].key) return list[i].cycle;
    return 0;
  endfunction

  // ===========================================================================
  // Cut positions
  // ===========================================================================

  // A cut is a position in command order, pass by pass, -1 when nothing was
  // accumulated and the last position when the cut ends the command
  function int unsigned pass_pages(ew_tb_cmd c);
    return c.last_page - c.first_page + 1;
  endfunction

  function int unsigned pass_count(ew_tb_cmd c);
    return (c.rows + EW_ROWS - 1) / EW_ROWS;
  endfunction

  function int position(ew_tb_cmd c, int unsigned pass, int page);
    return int'(pass * pass_pages(c)) + page - int'(c.first_page);
  endfunction

  function string where(ew_tb_cmd c, int pos);
    int pages = int'(pass_pages(c));
    if (pos < 0) return "no page";
    return $sformatf("page %0d of pass %0d", int'(c.first_page) + pos % pages, pos / pages);
  endfunction

  // Pass of a command's first query read after a cycle, -1 when none
  function int query_pass_after(ew_tb_cmd c, longint unsigned after);
    longint unsigned pass_bytes = 64'(2 * EW_ROWS * c.dim);
    longint unsigned best = 0;
    int              pass = -1;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].ar_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].ar_log[i];
        if (x.cycle > after && x.addr >= c.q_addr && x.addr < c.q_addr + 64'(2 * c.rows * c.dim)
            && (best == 0 || x.cycle < best)) begin
          best = x.cycle;
          pass = int'((x.addr - c.q_addr) / pass_bytes);
        end
      end
    end
    return pass;
  endfunction

  // Whether the value burst of a command with the latest AR had landed by a cycle
  function bit last_value_landed(ew_tb_cmd c, longint unsigned upto);
    kv_ar_t          list     [$];
    longint unsigned at = 0;
    longint unsigned addr = 0;
    kv_reads(c, list);
    foreach (list[i]) begin
      if (!list[i].key) begin
        at   = list[i].cycle;
        addr = c.value_block(list[i].page) + 64'(256 * list[i].offset);
      end
    end
    if (at == 0) return 1'b0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        if (env.rd[p].done_log[i].addr == addr && env.rd[p].done_log[i].cycle > at &&
            env.rd[p].done_log[i].cycle <= upto) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Furthest position a resumed task can have accumulated by a cycle. The
  // output array takes the pages of `ahead` first, so the task gains nothing
  // while the last value burst of `ahead` is still out. Otherwise the bound is
  // the furthest page of the resumed run with a value burst landed since
  // `since`.
  function int landed_bound(ew_tb_cmd n, ew_tb_cmd ahead, int from, longint unsigned since,
                            longint unsigned upto);
    int bound = from;
    int base = from + 1;
    if (!last_value_landed(ahead, upto)) return from;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].done_log[i];
        int                  page;
        int                  pos;
        if (x.cycle <= since || x.cycle > upto) continue;
        page = n.page_of(x.addr, x.len, 1'b0);
        if (page < 0) continue;
        pos = position(n, base / int'(pass_pages(n)), page);
        if (pos < base) pos += int'(pass_pages(n));
        if (pos > bound) bound = pos;
      end
    end
    return bound;
  endfunction

  // Section 2.3 puts the cut on the page whose values the output array is
  // accumulating, or on the last page it finished. The ports bound that page
  // from above only, so a test gives `bound`, the furthest position the
  // output array can have reached, and the resumed reads fix the cut: their
  // first key burst after the high command's gives the page, and the first
  // query read after the acceptance the pass. A cut before the bound is
  // allowed and printed.
  //
  // While the high command streams, the suspended task issues no key burst
  // and no value burst past its cut on either port. Each port's window ends
  // at the high command's last key burst on that port, because the resumed
  // reads follow the high reads in job order per port only. Returns the cut.
  function int check_suspend(ew_tb_cmd n, ew_tb_cmd h, int bound = UNBOUNDED);
    kv_ar_t          list                                          [$];
    longint unsigned from = h.accept_cycle + CUT_SLACK;
    longint unsigned streams_to                                    [2];
    longint unsigned resume_after                                  [2];
    longint unsigned first_key;
    int              next = -1;
    int              pass = 0;
    int              resumed = int'(pass_pages(n) * pass_count(n));
    int              cut;
    int              cut_page = -1;
    int              stray = 0;
    high_key_ends(h, streams_to);
    kv_reads(n, list);

    // Resume point. A stale burst can follow the first-key burst, which
    // issues out of job order, but never a later key burst of the high
    // command on the same port. A short high command ends its key bursts
    // within CUT_SLACK and the task can resume before that time is up.
    resume_after = streams_to;
    first_key = first_key_of(h);
    foreach (resume_after[p]) begin
      if (resume_after[p] <= first_key && resume_after[p] < from) resume_after[p] = from;
    end
    resume_cycle = 0;
    foreach (list[i]) begin
      if (list[i].key && list[i].cycle > resume_after[list[i].port]) begin
        next = list[i].page;
        resume_cycle = list[i].cycle;
        break;
      end
    end
    if (next >= 0) begin
      longint unsigned query_from = (resume_cycle > from) ? from : first_key;
      if (pass_count(n) > 1) pass = query_pass_after(n, query_from);
      if (pass < 0) begin
        error($sformatf("tag %0d resumed at page %0d without reading a query", n.tag, next));
        pass = 0;
      end
      resumed = position(n, pass, next);
    end
    cut = resumed - 1;
    if (cut >= 0) cut_page = int'(n.first_page) + cut % int'(pass_pages(n));

    // Cut against the bound
    if (bound != UNBOUNDED) begin
      if (next < 0 && bound < resumed - 1) begin
        error($sformatf("tag %0d never resumed", n.tag));
      end else if (cut > bound) begin
        string resumed_at = where(n, resumed);
        string bound_at = where(n, bound);
        error($sformatf("tag %0d resumes at %s, so its cut is past %s", n.tag, resumed_at, bound_at
              ));
      end else if (cut < bound) begin
        $display("test: tag %0d cut at %s, %0d pages before %s", n.tag, where(n, cut), bound - cut,
                 where(n, bound));
        lagged++;
      end
    end

    // Stray reads
    foreach (list[i]) begin
      if (list[i].cycle <= from || list[i].cycle > streams_to[list[i].port]) continue;
      if (list[i].key || (bound != UNBOUNDED && cut_page >= 0 && list[i].page > cut_page)) begin
        if (stray < 4) begin
          string kind = "value";
          if (list[i].key) kind = "key";
          error($sformatf(
                "tag %0d %s burst %0d of page %0d on port %0d at cycle %0d while high tag %0d streams",
                n.tag,
                kind,
                list[i].offset,
                list[i].page,
                list[i].port,
                list[i].cycle,
                h.tag
                ));
        end
        stray++;
      end
    end
    if (stray != 0) error($sformatf("%0d reads of the suspended task in all", stray));
    if (next >= 0) begin
      $display(
          "test: tag %0d suspended for high tag %0d, high keys end at cycles %0d and %0d, resumed at %s",
          n.tag, h.tag, streams_to[0], streams_to[1], where(n, resumed));
    end else begin
      $display(
          "test: tag %0d suspended for high tag %0d, high keys end at cycles %0d and %0d, not resumed",
          n.tag, h.tag, streams_to[0], streams_to[1]);
    end
    return cut;
  endfunction

  // Runs of the normal command's page reads, split at pauses longer than GAP_MIN
  function void runs_of(ew_tb_cmd n, ref run_t runs[$]);
    kv_ar_t list[$];
    bit     seen[int];
    run_t   r;
    kv_reads(n, list);
    runs.delete();
    if (list.size() == 0) return;
    r = '{start: list[0].cycle, stop: list[0].cycle, pages: 0, last: 1'b0};
    foreach (list[i]) begin
      if (list[i].cycle > r.stop + GAP_MIN) begin
        r.pages = seen.num();
        runs.push_back(r);
        seen.delete();
        r = '{start: list[i].cycle, stop: list[i].cycle, pages: 0, last: 1'b0};
      end
      r.stop = list[i].cycle;
      if (list[i].key) seen[list[i].page] = 1'b1;
    end
    r.pages = seen.num();
    r.last  = 1'b1;
    runs.push_back(r);
  endfunction

  // Longest page-read span of any high command, from its first to its last AR
  function longint unsigned high_span();
    longint unsigned worst = 0;
    foreach (highs[i]) begin
      kv_ar_t list[$];
      kv_reads(highs[i], list);
      if (list.size() > 1 && list[$].cycle - list[0].cycle > worst) begin
        worst = list[$].cycle - list[0].cycle;
      end
    end
    return worst;
  endfunction

  // The starvation rule as seen at the ports. The timer starts at the first
  // pause, runs across runs that read fewer than `pages` pages, and is cleared
  // by a run that reads at least that many. Once it has passed the limit, the
  // task resumes before the next queued high command, so the pause ends within
  // one high command's span, and that run reads at least `pages` pages.
  function void check_starvation(ew_tb_cmd n, int unsigned limit, int unsigned pages);
    run_t            runs               [$];
    longint unsigned span = high_span();
    longint unsigned due;
    longint unsigned timer = 0;
    bit              timing = 1'b0;
    runs_of(n, runs);
    $display("test: tag %0d read its pages in %0d runs, longest high span %0d cycles", n.tag,
             runs.size(), span);
    foreach (runs[i]) begin
      $display("test:   run %0d cycles %0d to %0d, %0d pages", i, runs[i].start, runs[i].stop,
               runs[i].pages);
      if (i > 0) begin
        if (!timing) begin
          timer  = runs[i-1].stop;
          timing = 1'b1;
        end
        due = timer + 64'(limit) + span + RESUME_SLACK;
        if (runs[i].start > due) begin
          error($sformatf(
                "tag %0d resumed at cycle %0d, past %0d (timer from %0d, limit %0d)",
                n.tag,
                runs[i].start,
                due,
                timer,
                limit
                ));
        end
        if (runs[i].start > timer + 64'(limit) + RESUME_SLACK / 2 && !runs[i].last &&
            runs[i].pages < pages) begin
          error($sformatf(
                "tag %0d resumed past its limit at cycle %0d but read %0d pages, not %0d",
                n.tag,
                runs[i].start,
                runs[i].pages,
                pages
                ));
        end
        if (runs[i].pages >= pages) timing = 1'b0;
      end
    end
  endfunction

  // Reports the checks and the engine's counters, then the common end checks
  task end_test();
    if (!bound_checked) check_latency("", 1'b0);
    if (lagged != 0) $display("test: %0d cuts before the furthest page the ports allow", lagged);
    if (fp8_cmds.size() != 0) begin
      if (check_errors != 0) $display("test: %0d preemption checks failed", check_errors);
      finish_fp8();
    end else begin
      if (check_errors != 0) $display("test: %0d preemption checks failed", check_errors);
      env.finish();
    end
    if (check_errors != 0) $fatal(1, "test: %0d preemption checks failed", check_errors);
  endtask

  // ===========================================================================
  // First key read bound
  // ===========================================================================

  // A long normal command streams with 17 more normal commands behind it, so
  // three are in the engine and 15 wait in the normal ring. The high command
  // is let in when the normal command holds its share of tracker entries.
  task t_latency(bit fp8, int unsigned dcode, bit windowed);
    ew_tb_cmd           n;
    ew_tb_cmd           h;
    int                 hold;
    int unsigned        in_flight     [2];
    bit          [31:0] head;
    string              label;
    string              kind = "bf16";

    if (fp8) kind = "fp8";
    if (windowed) kind = "window";
    label = $sformatf("preempt_lat_%s_d%0d", kind, 64 << dcode);
    env.set_latency(200, 100);
    setup(0, 1'b0, 5, 5, 2);

    n = make(fp8, 8, 1, dcode, 1600);
    submit_normal(n, 1'b0);
    for (int i = 0; i < QUEUED_NORMAL + NORMAL_SLOTS - 1; i++) begin
      submit_normal(make(fp8, 1 + i % 2, 1, i % 3, 20 + 3 * i), 1'b0);
    end
    env.ring_doorbell();

    if (windowed) begin
      h = cmd(8, 1, dcode, 500);
      h.window_en = 1'b1;
      h.window    = 77;
      env.build(h);
    end else begin
      h = make(fp8, 8, 1, dcode, 160);
    end
    submit_held_high(h, hold);

    // Streaming with the tracker share taken
    wait_streaming(n, 700);
    env.csr.read(EW_CSR_NRING_HEAD, head);
    if ((env.ntail - head) % (1 << 5) != QUEUED_NORMAL) begin
      error($sformatf(
            "%0d normal commands wait in the ring, not %0d", (env.ntail - head) % 32, QUEUED_NORMAL
            ));
    end
    foreach (in_flight[p]) in_flight[p] = env.rd[p].outstanding();
    release_high(hold, h);
    $display("test: %0d and %0d reads in flight at the acceptance", in_flight[0], in_flight[1]);
    if (in_flight[0] + in_flight[1] < SHARE_TAKEN) begin
      error($sformatf(
            "only %0d reads in flight, the normal share was not taken", in_flight[0] + in_flight[1]
            ));
    end

    env.wait_all(3_000_000);
    check_latency(label, 1'b1);
    bound_checked = 1'b1;
    void'(check_suspend(n, h));
    check_counts(1, 1);
    end_test();
  endtask

  // ===========================================================================
  // Suspend points
  // ===========================================================================

  // Holds the value bursts of `page` from `split` on, in the given pass, and
  // lets the high command in once the bursts before them have landed. With
  // `ahead` it also waits for the next page's keys, so the score array and the
  // output array are on different pages. Returns the furthest position the
  // cut can take, which is the held page once a token of it has landed.
  task preempt_at(ew_tb_cmd n, ew_tb_cmd h, int unsigned page, int unsigned split,
                  int unsigned pass, bit ahead, output int cut);
    int              vhold;
    int              dhold;
    int unsigned     per = bursts(n);
    longint unsigned vb = n.value_block(page);

    vhold = env.mem.add_hold(vb + 256 * split, vb + 64'(n.block_bytes), pass * (per - split));
    submit_normal(n);
    submit_held_high(h, dhold);

    if (split != 0) begin
      wait_landed(vb, vb + 256 * split, (pass + 1) * split, "values before the hold");
    end else if (page != 0) begin
      wait_landed(n.value_block(page - 1), n.value_block(page - 1) + 64'(n.block_bytes),
                  (pass + 1) * per, "values of the page before");
    end
    if (ahead && page + 1 <= n.last_page) begin
      wait_landed(n.key_block(page + 1), n.key_block(page + 1) + 64'(n.block_bytes),
                  (pass + 1) * per, "keys of the next page");
    end else begin
      env.wait_cycles(SETTLE);
    end
    wait_pass_start(n, pass);
    cut = position(n, pass, int'(page));
    if (256 * split < n.block_bytes / EW_TOKENS) cut--;
    $display("test: tag %0d held at value burst %0d of page %0d in pass %0d, cut at %s or before",
             n.tag, split, page, pass, where(n, cut));

    release_high(dhold, h);
    env.wait_cycles(SETTLE);
    env.mem.release_hold(vhold);
  endtask

  // The fetch can run whole passes ahead of the output array, so a test that
  // holds a page of a later pass may wait here until the output array has
  // left the pass before it
  /* verilator lint_off UNUSEDSIGNAL */
  virtual task wait_pass_start(ew_tb_cmd n, int unsigned pass);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task phase_case(ew_tb_cmd n, ew_tb_cmd h, int unsigned page, int unsigned split,
                  int unsigned pass, bit ahead);
    int cut;
    preempt_at(n, h, page, split, pass, ahead, cut);
    env.wait_all();
    void'(check_suspend(n, h, cut));
  endtask

  // Mid-page with the next page's keys landed, between pages, first page, last page
  task t_phases();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    phase_case(make(1'b0, 8, 1, 1, 480), make(1'b0, 4, 1, 1, 150), 6, 0, 0, 1'b1);
    phase_case(make(1'b0, 8, 1, 1, 480), make(1'b0, 4, 1, 2, 100), 6, 4, 0, 1'b1);
    phase_case(make(1'b0, 2, 2, 2, 300), make(1'b0, 8, 1, 0, 90), 9, 0, 0, 1'b0);
    phase_case(make(1'b0, 8, 1, 0, 400), make(1'b0, 8, 1, 1, 70), 0, 3, 0, 1'b0);
    phase_case(make(1'b0, 3, 1, 1, 203), make(1'b0, 2, 1, 1, 60), 12, 5, 0, 1'b0);
    check_latency("", 1'b1);
    bound_checked = 1'b1;

    // A task cut at its last page has nothing left to resume, and the
    // specification does not say whether that counts a resume
    begin
      stats_t stats;
      snapshot(1'b0, stats);
      $display("test: STAT_PREEMPT %0d STAT_RESUME %0d", stats[EW_STAT_PREEMPT],
               stats[EW_STAT_RESUME]);
      if (stats[EW_STAT_PREEMPT] != 5) begin
        error($sformatf("STAT_PREEMPT is %0d, expected 5", stats[EW_STAT_PREEMPT]));
      end
      if (stats[EW_STAT_RESUME] < 4 || stats[EW_STAT_RESUME] > 5) begin
        error($sformatf("STAT_RESUME is %0d, expected 4 or 5", stats[EW_STAT_RESUME]));
      end
    end
    end_test();
  endtask

  // Preemption with AR backpressure and out-of-order returns, where the bound
  // does not apply
  task t_backpressure();
    int cut;
    env.set_latency(200, 100);
    setup(40, 1'b1, 4, 4, 2);
    for (int i = 0; i < 3; i++) begin
      ew_tb_cmd n = make(1'b0, 4 + i, 1, i, 300 + 50 * i);
      ew_tb_cmd h = make(1'b0, 8 - i, 1, 2 - i, 80 + 40 * i);

      // Values past the suspend point come back 300 cycles late
      if (i == 2) begin
        env.mem.add_read_delay(n.value_block(8), n.value_block(8) + 64'(n.block_bytes), 300);
        env.mem.add_read_delay(n.value_block(9), n.value_block(9) + 64'(n.block_bytes), 300);
      end
      preempt_at(n, h, 3 + 2 * i, 2 * i, 0, i == 1, cut);
      env.wait_all();
      void'(check_suspend(n, h, cut));
    end
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    check_counts(3, 3);
    end_test();
  endtask

  // Second split-K partition, and the second pass of a 16-row command
  task t_splitk_pass();
    ew_tb_cmd n;
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);

    n = part_cmd(8, 1, 1, 400, 3);
    env.build(n);
    phase_case(n, make(1'b0, 4, 2, 1, 120), 4, 2, 0, 1'b1);

    n = part_cmd(2, 1, 0, 300, 2);
    deep_cancel(n);
    env.build(n);
    phase_case(n, make(1'b0, 8, 1, 2, 64), 3, 0, 0, 1'b0);

    n = part_cmd(8, 2, 1, 320, 4);
    env.build(n);
    phase_case(n, make(1'b0, 2, 1, 1, 100), 6, 3, 1, 1'b1);

    n = part_cmd(4, 3, 0, 250, 0);
    env.build(n);
    phase_case(n, make(1'b0, 1, 1, 1, 40), 2, 0, 1, 1'b0);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(4, 4);
    end_test();
  endtask

  // A second high command arrives as soon as the task resumes, before the
  // restored task has finished a page
  task t_restore();
    ew_tb_cmd        n;
    ew_tb_cmd        h1;
    ew_tb_cmd        h2;
    int              cut;
    int              hold;
    longint unsigned after;
    kv_ar_t          list    [$];
    longint unsigned begun;
    bit              resumed;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int round = 0; round < 2; round++) begin
      n  = make(1'b0, 8, 1, 1 + round, 600);
      h1 = make(1'b0, 4, 1, 1, 96 + 40 * round);
      h2 = make(1'b0, 8, 1, round, 70);
      preempt_at(n, h1, 5, 2 * round, 0, 1'b1, cut);
      submit_held_high(h2, hold);

      // Resumed when its first key burst after the high command's last shows
      after   = 0;
      resumed = 1'b0;
      begun   = env.now();
      while (!resumed) begin
        env.wait_cycles(8);
        if (after == 0) after = keys_issued(h1);
        if (after != 0) begin
          kv_reads(n, list);
          foreach (list[i]) if (list[i].key && list[i].cycle > after) resumed = 1'b1;
        end
        if (env.now() - begun > WAIT_LIMIT / 4 || n.record_aw_cycle != 0) begin
          error($sformatf("tag %0d did not resume after high tag %0d", n.tag, h1.tag));
          break;
        end
      end
      release_high(hold, h2);
      env.wait_all();
      cut = check_suspend(n, h1, cut);
      void'(check_suspend(
          n, h2, landed_bound(n, h1, cut, resume_cycle, h2.accept_cycle + CUT_SLACK)
      ));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(4, 4);
    end_test();
  endtask

  // ===========================================================================
  // Stale burst returned late
  // ===========================================================================

  // The normal command's first key burst (and in one round its first value
  // burst) is held in memory. The high command arrives before it lands, so no
  // token of the normal command is accumulated and nothing is saved, and the
  // stale burst returns only after the high command's first page has landed,
  // into staging units that may already hold the high command's data. Only
  // these bursts are held, because held bursts keep their tracker entries.
  task t_stale_late();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int round = 0; round < 3; round++) begin
      ew_tb_cmd        n = make(1'b0, 8, 1, round, 400);
      ew_tb_cmd        h = make(1'b0, 8 - 3 * round, 1, 2 - round, 120);
      int              khold;
      int              vhold;
      int              dhold;
      bit              done;
      longint unsigned kb = n.key_block(n.first_page);
      longint unsigned vb = n.value_block(n.first_page);

      khold = env.mem.add_hold(kb, kb + 256);
      vhold = env.mem.add_hold(vb, vb + 256);
      if (round != 1) env.mem.release_hold(vhold);
      submit_normal(n);
      submit_held_high(h, dhold);
      wait_ar(n.key_block(n.first_page), 0, "first key burst of the normal command");
      if (round == 2) env.wait_cycles(150);
      release_high(dhold, h);
      wait_landed_for(h.key_block(h.first_page), h.key_block(h.first_page) + 64'(h.block_bytes),
                      bursts(h), STALE_WAIT, done);
      if (done) begin
        wait_landed_for(h.value_block(h.first_page), h.value_block(h.first_page
                        ) + 64'(h.block_bytes), bursts(h), STALE_WAIT, done);
      end
      if (!done)
        error($sformatf(
              "the first page of high tag %0d did not land while a read of tag %0d was held",
              h.tag,
              n.tag
              ));
      env.mem.release_hold(khold);
      env.mem.release_hold(vhold);
      env.wait_all();
      void'(check_suspend(n, h, -1));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(3, 3);
    end_test();
  endtask

  // ===========================================================================
  // Errors and reset
  // ===========================================================================

  // First error response on a command's page reads, 0 when none
  function longint unsigned error_cycle(ew_tb_cmd c);
    longint unsigned best = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].done_log[i];
        if (x.resp != 0 && (c.page_of(
                x.addr, x.len, 1'b1
            ) >= 0 || c.page_of(
                x.addr, x.len, 1'b0
            ) >= 0) && (best == 0 || x.cycle < best)) begin
          best = x.cycle;
        end
      end
    end
    return best;
  endfunction

  // A command whose error response landed before the high command's
  // acceptance had already failed and is not suspended. Within CUT_SLACK
  // cycles before the acceptance either count is accepted.
  function int suspends_expected(ew_tb_cmd n, ew_tb_cmd h);
    longint unsigned at = error_cycle(n);
    if (at != 0) begin
      $display("test: tag %0d error response at cycle %0d, high tag %0d accepted at cycle %0d",
               n.tag, at, h.tag, h.accept_cycle);
    end
    if (at == 0 || at >= h.accept_cycle) return 1;
    if (at + CUT_SLACK < h.accept_cycle) return 0;
    return -1;
  endfunction

  // Suspensions and resumes one case added, against want (-1 for either)
  task case_counts(int want, string what);
    stats_t          after;
    longint unsigned preempt;
    longint unsigned resume;
    string           expected = "0 or 1";
    snapshot(1'b0, after);
    preempt = after[EW_STAT_PREEMPT] - case_base[EW_STAT_PREEMPT];
    resume  = after[EW_STAT_RESUME] - case_base[EW_STAT_RESUME];
    if (want >= 0) expected = $sformatf("%0d", want);
    $display("test: %s: %0d suspended, %0d resumed, expected %s", what, preempt, resume, expected);
    if ((want >= 0 && preempt != longint'(want)) || (want < 0 && preempt > 1)) begin
      error($sformatf("%s: STAT_PREEMPT rose by %0d", what, preempt));
    end
    if (resume != preempt) error($sformatf("%s: STAT_RESUME rose by %0d", what, resume));
    case_base = after;
  endtask

  task t_errors();
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    int              cut;
    int              hold;
    longint unsigned a;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    snapshot(1'b0, case_base);

    // Page fault far past the suspend point, seen after the resume
    n = cmd(8, 1, 1, 640);
    n.fault_lpage = 30;
    env.build(n);
    phase_case(n, make(1'b0, 4, 1, 1, 100), 5, 2, 0, 1'b1);
    case_counts(1, "fault past the suspend point");

    // Page fault two pages past the suspend point, inside the read-ahead. The
    // ports do not show whether the walker had reached the fault at the
    // acceptance, so either count is accepted.
    n = cmd(4, 1, 1, 640);
    n.fault_lpage = 7;
    env.build(n);
    preempt_at(n, make(1'b0, 4, 1, 0, 60), 5, 2, 0, 1'b1, cut);
    env.wait_all();
    case_counts(-1, "fault inside the read-ahead");

    // Read error on a key burst of a page fetched before the cut and again after
    n = make(1'b0, 8, 1, 1, 640);
    h = make(1'b0, 4, 1, 1, 100);
    a = n.key_block(7) + 256;
    env.mem.add_read_error(a, a + 256, EW_RESP_SLVERR);
    hold = env.mem.add_hold(a, a + 256);
    preempt_at(n, h, 5, 2, 0, 1'b1, cut);
    env.mem.release_hold(hold);
    env.wait_all();
    case_counts(suspends_expected(n, h), "read error on a refetched key burst");

    // DECERR on the value block of the first page after the cut
    n = make(1'b0, 2, 1, 2, 400);
    h = make(1'b0, 8, 1, 0, 50);
    a = n.value_block(5);
    env.mem.add_read_error(a, a + 256, EW_RESP_DECERR);
    preempt_at(n, h, 4, 1, 0, 1'b1, cut);
    env.wait_all();
    case_counts(suspends_expected(n, h), "read error after the cut");

    // An error response on the stale copy only, which must be dropped
    n = make(1'b0, 8, 1, 1, 640);
    a = n.key_block(7) + 512;
    env.mem.add_glitch(a, a + 256, EW_RESP_SLVERR);
    hold = env.mem.add_hold(a, a + 256);
    h = make(1'b0, 4, 1, 1, 100);
    preempt_at(n, h, 5, 2, 0, 1'b1, cut);
    if (first_ar(a, 0) == 0 || first_ar(a, 0) > h.accept_cycle) begin
      error("the glitched key burst was not issued before the cut");
    end
    env.mem.release_hold(hold);
    env.wait_all();
    void'(check_suspend(n, h, cut));
    case_counts(1, "error on the stale copy");

    // Error on the high command while a task is suspended
    n = make(1'b0, 8, 1, 1, 500);
    h = make(1'b0, 4, 1, 1, 200);
    a = h.value_block(4);
    env.mem.add_read_error(a, a + 256, EW_RESP_SLVERR);
    phase_case(n, h, 4, 2, 0, 1'b1);
    case_counts(1, "error on the high command");

    foreach (normals[i]) begin
      $display("test: tag %0d status %0d detail %h", normals[i].tag, normals[i].status(),
               normals[i].rec[1]);
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // Reset while a task is suspended, a CSR read in the first cycle after it,
  // then a new pair at once
  task t_reset();
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    int              cut;
    bit       [31:0] id;
    stats_t          stats;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int round = 0; round < 2; round++) begin
      n = make(1'b0, 8, 1, 1 + round, 900);
      h = make(1'b0, 4, 1, 1, 400);
      preempt_at(n, h, 5, 2 * round, 0, 1'b1, cut);
      env.wait_cycles(150 + 200 * round);
      if (env.sb.outstanding() != 2) begin
        error($sformatf("%0d commands in flight at the reset, expected 2", env.sb.outstanding()));
      end
      $display("test: reset at cycle %0d with tag %0d cut at page %0d and %0d reads in flight",
               env.now(), n.tag, cut, env.rd[0].outstanding() + env.rd[1].outstanding());
      env.mem.release_holds();
      env.reset_dut(6);
      env.csr.read(EW_CSR_ID, id);
      if (id != EW_ID_VALUE) error($sformatf("ID after reset reads %h", id));
      env.csr.expect_reg(EW_CSR_STATUS, 0);
      env.csr.expect_reg(EW_CSR_STARVE_LIMIT, STARVE_LIMIT_RESET);
      env.csr.expect_reg(EW_CSR_STARVE_PAGES, STARVE_PAGES_RESET);
      read_copies(stats);
      if (stats[EW_STAT_PREEMPT] != 0 || stats[EW_STAT_RESUME] != 0) begin
        error("STAT_PREEMPT or STAT_RESUME not cleared by reset");
      end
      highs.delete();
      normals.delete();

      // A suspended command leaves nothing behind in the next pair
      env.init_rings(4, 4, 2);
      n = make(1'b0, 8, 1, 1, 400);
      h = make(1'b0, 8, 1, 1, 120);
      phase_case(n, h, 3, 2, 0, 1'b1);
      check_counts(1, 1);
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Starvation
  // ===========================================================================

  // A continuous stream of high commands behind one normal command
  task t_starve_stream();
    ew_tb_cmd n;
    ew_tb_cmd h;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 5, 5);
    set_starve(STREAM_LIMIT, STREAM_PAGES);
    n = make(1'b0, 8, 1, 1, 384);
    submit_normal(n);
    wait_streaming(n, 300);
    for (int i = 0; i < STREAM_HIGHS; i++) begin
      h = make(1'b0, 1 + i % 4, 1, 1, 200 + 16 * (i % 3));
      env.submit(h, 1'b0, 1'b1);
      highs.push_back(h);
    end
    env.ring_doorbell(1'b1);
    env.wait_all(3_000_000);

    // The normal command completes while high commands are still queued
    if (highs[$].record_aw_cycle < n.record_aw_cycle) begin
      error($sformatf("tag %0d completed after the last high command", n.tag));
    end
    check_starvation(n, STREAM_LIMIT, STREAM_PAGES);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(2, 0, 1'b0);
    end_test();
  endtask

  // A high command accepted while the resumed task reads its guaranteed pages
  task t_starve_window();
    ew_tb_cmd        n;
    ew_tb_cmd        h1;
    ew_tb_cmd        h2;
    ew_tb_cmd        h3;
    int              hold;
    int              cut;
    kv_ar_t          list     [$];
    longint unsigned after;
    longint unsigned resumed;
    longint unsigned guard_end[2];
    int              first;
    longint unsigned begun;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 3);
    set_starve(WINDOW_LIMIT, WINDOW_PAGES);
    n  = make(1'b0, 8, 1, 1, 640);
    h1 = make(1'b0, 4, 1, 1, 800);
    h2 = make(1'b0, 2, 1, 1, 160);
    h3 = make(1'b0, 8, 1, 2, 120);

    // The first high command outlasts the limit while the second waits
    preempt_at(n, h1, 4, 2, 0, 1'b1, cut);
    env.submit(h2, 1'b1, 1'b1);
    highs.push_back(h2);
    submit_held_high(h3, hold);

    // Resumed when its first key burst after the first high command's last shows
    after   = 0;
    resumed = 0;
    begun   = env.now();
    while (resumed == 0) begin
      env.wait_cycles(8);
      if (after == 0) after = keys_issued(h1);
      if (after != 0) begin
        kv_reads(n, list);
        foreach (list[i]) begin
          if (resumed == 0 && list[i].key && list[i].cycle > after) begin
            resumed = list[i].cycle;
            first   = list[i].page;
          end
        end
      end
      if (env.now() - begun > WAIT_LIMIT / 4 || n.record_aw_cycle != 0) begin
        error($sformatf("tag %0d did not resume ahead of high tag %0d", n.tag, h2.tag));
        break;
      end
    end
    release_high(hold, h3);
    env.wait_all();
    void'(check_suspend(n, h1, cut));

    // Every page read of the guaranteed pages comes before the high commands'
    // page reads, other than their first key burst
    if (resumed != 0) begin
      guard_end = '{0, 0};
      kv_reads(n, list);
      foreach (list[i]) begin
        if (list[i].cycle >= resumed && list[i].page < first + int'(WINDOW_PAGES) &&
            list[i].page >= first && list[i].cycle > guard_end[list[i].key]) begin
          guard_end[list[i].key] = list[i].cycle;
        end
      end
      $display(
          "test: tag %0d resumed at cycle %0d on page %0d, guaranteed keys by %0d, values by %0d",
          n.tag, resumed, first, guard_end[1], guard_end[0]);

      // Keys and values each keep job order, and the next job's keys may pass
      // the values of the page before
      foreach (highs[k]) begin
        if (highs[k] == h1) continue;
        kv_reads(highs[k], list);
        foreach (list[i]) begin
          if (list[i].cycle > resumed && list[i].cycle < guard_end[list[i].key] &&
              !(list[i].key && list[i].page == int'(highs[k].first_page) &&
                list[i].offset == 0)) begin
            error($sformatf(
                  "high tag %0d read page %0d at cycle %0d, inside the guaranteed pages",
                  highs[k].tag,
                  list[i].page,
                  list[i].cycle
                  ));
            break;
          end
        end
      end
    end
    check_starvation(n, WINDOW_LIMIT, WINDOW_PAGES);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(2, 0, 1'b0);
    end_test();
  endtask

  // High commands spaced so that the high queue empties between them. Each
  // arrives as the task resumes, before it has finished a page, so only the
  // timer running across resumes lets the task progress.
  task t_spaced();
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    ew_tb_cmd        next;
    int              hold;
    int              cut;
    kv_ar_t          list    [$];
    longint unsigned after;
    longint unsigned begun;
    bit              resumed;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    set_starve(SPACED_LIMIT, SPACED_PAGES);
    n = make(1'b0, 8, 1, 1, 960);
    h = make(1'b0, 2, 1, 0, 48);
    preempt_at(n, h, 3, 2, 0, 1'b1, cut);
    for (int i = 1; i < SPACED_HIGHS; i++) begin
      next = make(1'b0, 1 + i % 3, 1, i % 2, 48);
      submit_held_high(next, hold);
      after   = 0;
      resumed = 1'b0;
      begun   = env.now();
      while (!resumed && n.record_aw_cycle == 0) begin
        env.wait_cycles(8);
        if (after == 0) after = keys_issued(h);
        if (after != 0) begin
          kv_reads(n, list);
          foreach (list[k]) if (list[k].key && list[k].cycle > after) resumed = 1'b1;
        end
        if (env.now() - begun > 20000) begin
          error($sformatf("tag %0d did not resume after high tag %0d", n.tag, h.tag));
          break;
        end
      end
      release_high(hold, next);
      h = next;
    end
    env.wait_all();
    void'(check_suspend(n, highs[0], cut));
    check_starvation(n, SPACED_LIMIT, SPACED_PAGES);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(2, 0, 1'b0);
    end_test();
  endtask

  // ===========================================================================
  // Model counterexamples
  // ===========================================================================

  // Waits until the task issues a key burst after the high command's last one
  task wait_resumed(ew_tb_cmd n, ew_tb_cmd h);
    kv_ar_t          list              [$];
    longint unsigned after = 0;
    longint unsigned begun = env.now();
    bit              resumed = 1'b0;
    while (!resumed) begin
      env.wait_cycles(8);
      if (after == 0) after = keys_issued(h);
      if (after != 0) begin
        kv_reads(n, list);
        foreach (list[i]) if (list[i].key && list[i].cycle > after) resumed = 1'b1;
      end
      if (env.now() - begun > WAIT_LIMIT / 4 || n.record_aw_cycle != 0) begin
        error($sformatf("tag %0d did not resume after high tag %0d", n.tag, h.tag));
        return;
      end
    end
  endtask

  // Bursts that completed in [lo, hi) after a cycle, on either port
  function int unsigned landed_after(longint unsigned lo, longint unsigned hi,
                                     longint unsigned after);
    int unsigned count = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        if (env.rd[p].done_log[i].cycle > after && env.rd[p].done_log[i].addr >= lo
            && env.rd[p].done_log[i].addr < hi) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Bank sum restored and saved again. The task has partitions of eight pages
  // and is cut in its second partition, so its bank holds the first one. It is
  // resumed, and a second high command cuts it again at page 12 of the same
  // partition, after resumed pages have finished, so the second save takes
  // the bank sum that the restore put back. The value bursts of page 12 from
  // its third on are held from the start, which also holds any stale read of
  // them from before the first cut.
  task t_bank_recut();
    ew_tb_cmd        n;
    ew_tb_cmd        h1;
    ew_tb_cmd        h2;
    int              cut;
    int              cut2;
    int              vhold;
    int              dhold;
    longint unsigned after;
    longint unsigned begun;
    longint unsigned vb;
    longint unsigned kb;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    n = part_cmd(8, 1, 1, 400, 8);
    env.build(n);
    h1 = make(1'b0, 4, 1, 1, 64);
    h2 = make(1'b0, 2, 1, 0, 48);
    vb = n.value_block(12);
    kb = n.key_block(13);
    vhold = env.mem.add_hold(vb + 512, vb + 64'(n.block_bytes));
    preempt_at(n, h1, 9, 2, 0, 1'b1, cut);
    submit_held_high(h2, dhold);
    wait_resumed(n, h1);

    // Two value bursts of page 12 and the keys of page 13 land after the resume
    after = env.now();
    begun = env.now();
    while (landed_after(vb, vb + 512, after) < 2
           || landed_after(kb, kb + 64'(n.block_bytes), after) < bursts(n)) begin
      env.wait_cycles(4);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: page 12 of tag %0d never landed", n.tag);
    end
    // The landed beats do not show the output array's progress. The restore
    // and pages 10 and 11 take a few hundred cycles, while page 12 stays held.
    env.wait_cycles(1000);
    cut2 = position(n, 0, 12);
    $display("test: tag %0d held again at value burst 2 of page 12, cut at %s or before", n.tag,
             where(n, cut2));
    release_high(dhold, h2);
    env.wait_cycles(SETTLE);
    env.mem.release_hold(vhold);
    env.wait_all();
    void'(check_suspend(n, h1, cut));
    void'(check_suspend(n, h2, cut2));
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(2, 2);
    end_test();
  endtask

  // Ring order of stale frees. The first high command is accepted before any
  // value of the task lands and its own values are held, so it keeps its
  // staging units. The task resumes behind it and is cut again, before any
  // value of its first page, by a second high command, whose page must not be
  // given the units the first one still holds.
  task t_free_order();
    ew_tb_cmd        n;
    ew_tb_cmd        h1;
    ew_tb_cmd        h2;
    int              vhold;
    int              h1hold;
    int              dhold;
    longint unsigned vb;
    longint unsigned hb;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int round = 0; round < 2; round++) begin
      n = make(1'b0, 8, 1, 1 + round, 320);
      h1 = make(1'b0, 4, 1, 1, 16 + 48 * round);
      h2 = make(1'b0, 8, 1, round, 60);
      vb = n.value_block(n.first_page);
      hb = h1.value_block(h1.first_page);
      vhold = env.mem.add_hold(vb, vb + 64'(n.block_bytes));
      h1hold = env.mem.add_hold(hb, hb + 64'(h1.block_bytes));
      submit_normal(n);
      submit_held_high(h1, dhold);
      wait_ar(n.key_block(n.first_page), 0, "first key burst of the normal command");
      release_high(dhold, h1);
      submit_held_high(h2, dhold);
      wait_resumed(n, h1);
      release_high(dhold, h2);
      env.wait_cycles(SETTLE);
      env.mem.release_hold(h1hold);
      env.wait_cycles(SETTLE);
      env.mem.release_hold(vhold);
      env.wait_all();
      void'(check_suspend(n, h1, -1));
      void'(check_suspend(n, h2, -1));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(4, 4);
    end_test();
  endtask

  // Replay of the first-key buffer. A high command accepted while the staging
  // ring is empty, alone and right behind a normal command that has just
  // completed, can land its first key before its page job reaches the fetch
  // engine. The ports do not show which came first.
  task t_replay_idle();
    ew_tb_cmd n;
    ew_tb_cmd h;
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int round = 0; round < 3; round++) begin
      h = make(1'b0, 8 >> round, 1, round, 40 + 60 * round);
      env.submit(h, 1'b1, 1'b1);
      highs.push_back(h);
      env.wait_all();
    end
    for (int round = 0; round < 3; round++) begin
      n = make(1'b0, 4, 1, round, 48);
      h = make(1'b0, 8, 1, 2 - round, 50);
      submit_normal(n);
      while (n.record_aw_cycle == 0) begin
        env.wait_cycles(1);
        if (env.now() > n.accept_cycle + WAIT_LIMIT)
          $fatal(1, "test: tag %0d never completed", n.tag);
      end
      env.wait_cycles(round);
      env.submit(h, 1'b1, 1'b1);
      highs.push_back(h);
      env.wait_all();
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(0, 0);
    end_test();
  endtask

  // First key outside the staging ring. The task is cut before any of its
  // values land by a long high command, two more wait behind it, and the
  // task resumes on the starvation limit ahead of them, completes one page,
  // is cut by the queued command and resumes on the limit again.
  task t_key_slot();
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    int              vhold;
    int              dhold;
    longint unsigned vb;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 3);
    set_starve(KEY_SLOT_LIMIT, KEY_SLOT_PAGES);
    n = make(1'b0, 8, 1, 1, 480);
    vb = n.value_block(n.first_page);
    vhold = env.mem.add_hold(vb, vb + 64'(n.block_bytes));
    submit_normal(n);
    h = make(1'b0, 4, 1, 1, 640);
    submit_held_high(h, dhold);
    wait_ar(n.key_block(n.first_page), 0, "first key burst of the normal command");
    release_high(dhold, h);
    for (int i = 0; i < 3; i++) begin
      h = make(1'b0, 2 + 2 * i, 1, i, 400);
      env.submit(h, 1'b1, 1'b1);
      highs.push_back(h);
    end
    env.wait_cycles(SETTLE);
    env.mem.release_hold(vhold);
    env.wait_all(3_000_000);
    check_starvation(n, KEY_SLOT_LIMIT, KEY_SLOT_PAGES);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(2, 0, 1'b0);
    end_test();
  endtask

  // One buffered request. Two high commands arrive in one doorbell while a
  // task streams, so the second one's job can reach the fetch engine while
  // the first-key buffer still holds the first one's key. The task resumes
  // after the first one when the scheduler has emitted its last job before
  // the second is accepted, and is then cut again, so a round may count one
  // or two suspensions.
  task t_back_to_back();
    ew_tb_cmd n;
    ew_tb_cmd h1;
    ew_tb_cmd h2;
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int round = 0; round < 3; round++) begin
      n  = make(1'b0, 8, 1, round, 480);
      h1 = make(1'b0, 4, 1, 1, 16 + 40 * round);
      h2 = make(1'b0, 8, 1, 2 - round, 60);
      submit_normal(n);
      wait_streaming(n, 600 + 200 * round);
      env.submit(h1, 1'b0, 1'b1);
      env.submit(h2, 1'b0, 1'b1);
      highs.push_back(h1);
      highs.push_back(h2);
      env.ring_doorbell(1'b1);
      env.wait_all();
      void'(check_suspend(n, h1));
      void'(check_suspend(n, h2));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(3, 0, 1'b0);
    begin
      stats_t stats;
      snapshot(1'b0, stats);
      if (stats[EW_STAT_PREEMPT] > 6 || stats[EW_STAT_RESUME] != stats[EW_STAT_PREEMPT]) begin
        error($sformatf(
              "STAT_PREEMPT %0d and STAT_RESUME %0d, expected 3 to 6 of each",
              stats[EW_STAT_PREEMPT],
              stats[EW_STAT_RESUME]
              ));
      end
    end
    end_test();
  endtask

  // ===========================================================================
  // Random mix
  // ===========================================================================

  // Normal and high commands of drawn shapes at drawn times, with drawn
  // starvation limits, backpressure and out-of-order returns
  task t_preempt_random();
    int unsigned batches = 4;
    setup(25, 1'b1, 4, 4, 3);
    env.service_delay = stim_range(200);
    set_starve(stim_range(6000, 500), stim_range(8, 1));
    for (int b = 0; b < batches; b++) begin
      int unsigned n = stim_range(3, 1);
      for (int i = 0; i < n; i++) begin
        ew_tb_cmd c = random_cmd();
        if (stim_range(2) == 0) c.len = stim_range(1500, 400);
        c.part_pages = 16'(draw_pages(1'b1));
        env.build(c);

        // Slow key reads, so stale bursts often land after the high command's
        if (stim_range(2) == 0) begin
          env.mem.add_read_delay(c.k_base, c.k_base + (64'(2 * c.last_page + 10) << c.page_shift),
                                 stim_range(400, 50));
        end
        submit_normal(c, 1'b0);
      end
      env.ring_doorbell();
      for (int i = 0; i < int'(stim_range(4, 1)); i++) begin
        ew_tb_cmd c = random_cmd();
        env.wait_cycles(stim_range(1500, 100));
        env.build(c);
        env.submit(c, 1'b1, 1'b1);
        highs.push_back(c);
      end
      if (stim_range(2) == 0) env.wait_all();
    end
    env.wait_all(3_000_000);

    // High commands accepted while each normal command was in flight
    foreach (normals[i]) begin
      string tags = "";
      foreach (highs[k]) begin
        if (highs[k].accept_cycle > normals[i].accept_cycle &&
            highs[k].accept_cycle < normals[i].record_aw_cycle) begin
          tags = {tags, $sformatf(" %0d", highs[k].tag)};
        end
      end
      $display("test: tag %0d in flight from cycle %0d to %0d, high tags accepted meanwhile:%s",
               normals[i].tag, normals[i].accept_cycle, normals[i].record_aw_cycle, tags);
    end
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    check_counts(0, 0, 1'b0);
    end_test();
  endtask

endclass
