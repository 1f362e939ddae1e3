// =============================================================================
// ew_tb_closure_tests.svh
// Replay, slot reuse, abort and probability floor tests
// =============================================================================

class ew_tb_closure_tests extends ew_tb_rule_tests;

  // First-key replay window of read port 0
  localparam int unsigned REPLAY_LOW = 4;
  localparam int unsigned REPLAY_OPEN = 2;  // cycles after the burst's last beat
  localparam int unsigned BOUND_NORMAL_LEN = 600;
  localparam int unsigned BOUND_STREAM = 600;

  // Second high command after the first one's replay
  localparam int unsigned AFTER_NORMAL_LEN = 800;
  localparam int unsigned AFTER_HIGH_LEN = 160;

  // Slot reuse
  localparam int unsigned REUSE_FIRST_LEN = 1600;
  localparam int unsigned REUSE_FILL_LEN = 160;
  localparam longint unsigned REUSE_WAIT = 30_000;
  localparam int unsigned REUSE_FAST_LATENCY = 24;

  // Abort window sweep
  localparam int unsigned SWEEP_LEN = 100;
  localparam int unsigned SWEEP_PAGE = 4;
  localparam int SWEEP_FIRST = -8;
  localparam int SWEEP_LAST = 4;
  localparam int unsigned SWEEP_LATENCY = 120;

  // Aborts that must stop the page reads. The specification gives no cycle
  // count for an abort to reach the walker, so the held block-table line is
  // released this long after the failure has landed.
  localparam int unsigned STOP_MARGIN = 200;
  localparam int unsigned STOP_LEN = 640;

  // First-key buffer held for its page: the first of two high commands in one
  // doorbell streams this many tokens ahead of the second
  localparam int unsigned HELD_FIRST_LEN = 640;
  localparam int unsigned HELD_SECOND_LEN = 32;

  // Probability floor: the dominant token scores this many log2 units above
  // the next one, so every other p lies between 2^-126 and 2^-64
  localparam int unsigned ZERO_COL = 7;
  localparam real ZERO_GAP = 70.0;
  localparam real P_LOW = -126.0;
  localparam real P_HIGH = -64.0;

  typedef struct {
    longint unsigned start;
    int unsigned     cycles;
  } window_t;

  window_t windows    [$];
  bit      low_open;
  bit      monitoring;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    case (test_name)
      "replay_bound": begin
        open_test(test_name);
        t_replay_bound();
      end
      "preempt_after_replay": begin
        open_test(test_name);
        t_after_replay();
      end
      "append_slot_reuse": begin
        open_test(test_name);
        t_slot_reuse();
      end
      "preempt_err_window": begin
        open_test(test_name);
        t_err_window();
      end
      "scale_err_stop": begin
        open_test(test_name);
        t_scale_stop();
      end
      "append_fail_stop": begin
        open_test(test_name);
        t_append_stop();
      end
      "preempt_hoist_held": begin
        open_test(test_name);
        t_hoist_held();
      end
      "num_zero_dom_bf16": begin
        open_test(test_name);
        t_zero_dom(1'b0);
      end
      "num_zero_dom_fp8": begin
        open_test(test_name);
        t_zero_dom(1'b1);
      end
      default: super.run(test_name);
    endcase
  endtask

  // ===========================================================================
  // RREADY windows of read port 0
  // ===========================================================================

  task watch_rready();
    if (monitoring) return;
    monitoring = 1'b1;
    fork
      forever begin
        @(posedge env.rd[0].vif.clk);
        if (!env.rd[0].vif.rst_n || env.rd[0].since_reset <= RESET_GRACE) begin
          low_open = 1'b0;
        end else if (env.rd[0].vif.rready !== 1'b1) begin
          window_t last;
          if (low_open) last = windows.pop_back();
          else last = '{start: env.rd[0].vif.cycle, cycles: 0};
          last.cycles++;
          windows.push_back(last);
          low_open = 1'b1;
        end else begin
          low_open = 1'b0;
        end
      end
    join_none
  endtask

  // The burst at the start of a key block is skipped when appended tokens
  // fill it, which needs the page's first appended token at offset 0
  function bit first_burst_skipped(ew_tb_cmd c);
    int unsigned size = c.dim * c.elem_bytes();
    int unsigned page_lo = EW_TOKENS * c.first_page;
    int unsigned last;
    if (!c.append || c.len - c.tokens > page_lo) return 1'b0;
    last = c.len - 1 - page_lo;
    if (last >= EW_TOKENS) last = EW_TOKENS - 1;
    return (last + 1) * size >= 256;
  endfunction

  // Last R beat of the first key burst after the acceptance, 0 when none
  function longint unsigned first_key_landing(ew_tb_cmd h);
    longint unsigned a = h.key_block(h.first_page);
    foreach (env.rd[0].done_log[i]) begin
      if (env.rd[0].done_log[i].addr == a && env.rd[0].done_log[i].cycle > h.accept_cycle) begin
        return env.rd[0].done_log[i].cycle;
      end
    end
    return 0;
  endfunction

  // First AR of another burst of the first key block, 0 when none
  function longint unsigned block_next_ar(ew_tb_cmd h);
    longint unsigned kb = h.key_block(h.first_page);
    longint unsigned best = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].ar_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].ar_log[i];
        if (x.addr > kb && x.addr < kb + 64'(h.block_bytes) && x.cycle > h.accept_cycle &&
            (best == 0 || x.cycle < best)) begin
          best = x.cycle;
        end
      end
    end
    return best;
  endfunction

  // Each replayed burst owns one window of exactly four cycles that opens
  // between t + 2 and max(t + 2, A - 1), and no other window exists
  function void check_windows(ew_tb_cmd list[$], string label);
    bit used[int];
    foreach (windows[w]) begin
      if (windows[w].cycles != REPLAY_LOW) begin
        error($sformatf(
              "RREADY of port 0 low for %0d cycles from cycle %0d",
              windows[w].cycles,
              windows[w].start
              ));
      end
    end
    foreach (list[i]) begin
      ew_tb_cmd        h = list[i];
      longint unsigned landed_at = first_key_landing(h);
      longint unsigned next_ar = block_next_ar(h);
      longint unsigned lo = landed_at + 64'(REPLAY_OPEN);
      longint unsigned hi = lo;
      int              found = -1;
      if (next_ar != 0 && next_ar - 1 > hi) hi = next_ar - 1;
      if (first_burst_skipped(h)) begin
        $display("test: high tag %0d skips its first key burst as appended rows, no window", h.tag);
        continue;
      end
      if (landed_at == 0) begin
        error($sformatf("high tag %0d: first key burst never landed", h.tag));
        continue;
      end
      foreach (windows[w]) begin
        if (found < 0 && !used.exists(
                w
            ) && windows[w].start >= lo && (next_ar == 0 || windows[w].start <= hi)) begin
          found = w;
        end
      end
      if (found < 0) begin
        error($sformatf(
              "high tag %0d: no RREADY window from cycle %0d to %0d (key landed %0d, next key AR %0d)",
              h.tag,
              lo,
              hi,
              landed_at,
              next_ar
              ));
        continue;
      end
      used[found] = 1'b1;
      $display(
          "test: high tag %0d first key landed at %0d, window at %0d, %0d cycles after the last beat, next key AR %0d",
          h.tag, landed_at, windows[found].start, windows[found].start - landed_at, next_ar);
      if (label != "") begin
        $display("MEASURE %s_tag%0d %0d %0d", label, h.tag, windows[found].start - landed_at,
                 hi - landed_at);
      end
    end
    foreach (windows[w]) begin
      if (!used.exists(w)) begin
        error($sformatf("RREADY of port 0 low from cycle %0d with no replay due", windows[w].start
              ));
      end
    end
  endfunction

  // ===========================================================================
  // First-key replay bound
  // ===========================================================================

  // Saturated port 0 reads of a streaming normal command at the acceptance,
  // as in the latency tests
  task cut_streaming(ew_tb_cmd n, ew_tb_cmd h);
    int          hold;
    int unsigned in_flight[2];
    submit_normal(n);
    submit_held_high(h, hold);
    wait_streaming(n, BOUND_STREAM);
    foreach (in_flight[p]) in_flight[p] = env.rd[p].outstanding();
    release_high(hold, h);
    $display("test: %0d and %0d reads in flight at the acceptance", in_flight[0], in_flight[1]);
    if (in_flight[0] + in_flight[1] < REPLAY_SHARE) begin
      error($sformatf(
            "only %0d reads in flight, port 0 was not saturated", in_flight[0] + in_flight[1]));
    end
    env.wait_all();
    void'(check_suspend(n, h));
  endtask

  // On an idle engine, against streaming normal commands in BF16 and FP8, and
  // with appends whose first key burst is read or skipped
  task t_replay_bound();
    ew_tb_cmd     h;
    ew_tb_cmd     n;
    ew_tb_fp8_cmd f;
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_rready();

    h = make(1'b0, 8, 1, 1, 64);
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    env.wait_all();

    cut_streaming(make(1'b0, 8, 1, 1, BOUND_NORMAL_LEN), make(1'b0, 8, 1, 1, 48));
    cut_streaming(make(1'b1, 8, 1, 0, 2 * BOUND_NORMAL_LEN), make(1'b1, 4, 1, 0, 40));
    cut_streaming(make(1'b0, 4, 1, 2, BOUND_NORMAL_LEN / 2), make(1'b0, 8, 1, 2, 20));

    // Appended rows fill the first key burst (FP8, D = 64, L = T = 8), and
    // they do not (BF16, D = 128, L = 40)
    h = acmd(1'b1, 1, 8, 0, 8);
    build_app(h);
    queue_app(h, 1'b1, 1'b1);
    env.wait_all();
    h = acmd(1'b0, 2, 2, 1, 40);
    build_app(h);
    queue_app(h, 1'b1, 1'b1);
    env.wait_all();

    n = make(1'b0, 8, 1, 1, BOUND_NORMAL_LEN);
    h = acmd(1'b1, 1, 8, 0, 8);
    build_app(h);
    cut_streaming(n, h);
    if ($cast(f, h)) fp8_cmds.push_back(f);
    app_cmds.push_back(h);
    rows_expected += 2 * h.tokens;

    check_windows(highs, "replay_window");
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    finish_app();
  endtask

  // ===========================================================================
  // First-key buffer held for staging units
  // ===========================================================================

  // Two high commands in one doorbell. The second one's first key burst is
  // read once the first one's replay has freed the buffer, and it lands while
  // the first command still streams, so the buffer holds it until the second
  // command's first job has followed the first command's jobs and is given
  // staging units. Its replay window must then open later than the usual two
  // cycles after the landing and still before the block's next key read.
  task t_hoist_held();
    ew_tb_cmd        first;
    ew_tb_cmd        second;
    ew_tb_cmd        list   [$];
    longint unsigned landed_at;
    longint          gap = -1;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_rready();
    first  = make(1'b0, 8, 1, 1, HELD_FIRST_LEN);
    second = make(1'b0, 8, 1, 1, HELD_SECOND_LEN);
    env.submit(first, 1'b0, 1'b1);
    env.submit(second, 1'b0, 1'b1);
    highs.push_back(first);
    highs.push_back(second);
    env.ring_doorbell(1'b1);
    env.wait_all();

    list.push_back(first);
    list.push_back(second);
    check_windows(list, "");
    landed_at = first_key_landing(second);
    foreach (windows[w]) begin
      if (gap < 0 && windows[w].start >= landed_at + 64'(REPLAY_OPEN)) begin
        gap = longint'(windows[w].start - landed_at);
      end
    end
    $display("MEASURE hoist_held_window_after_landing %0d none", gap);
    if (gap <= longint'(REPLAY_OPEN)) begin
      error($sformatf("high tag %0d: replay window %0d cycles after the landing, buffer not held",
                      second.tag, gap));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Second high command after the first one's replay
  // ===========================================================================

  // A long normal command streams with its tracker share in flight, the
  // first high command cuts it, and the second is let in once the first one's
  // first key burst has landed and its window has closed. With 15 normal
  // commands queued, three normal commands and the first high command fill
  // the four command slots, so the second is read only when the first one's
  // record frees its slot. Without them the second is accepted while the
  // first still runs.
  task after_round(bit queued, string label);
    ew_tb_cmd               n;
    ew_tb_cmd               h1;
    ew_tb_cmd               h2;
    int                     hold1;
    int                     hold2;
    bit              [31:0] head;
    longint unsigned        landed_at;
    longint unsigned        next_ar;
    longint unsigned        latest;
    longint                 cycles;
    bit                     closed;

    n = make(1'b0, 8, 1, 1, AFTER_NORMAL_LEN);
    submit_normal(n, 1'b0);
    if (queued) begin
      for (int i = 0; i < QUEUED_NORMAL + NORMAL_SLOTS - 1; i++) begin
        submit_normal(make(1'b0, 1 + i % 2, 1, i % 3, 20 + 3 * i), 1'b0);
      end
    end
    env.ring_doorbell();
    h1 = make(1'b0, 8, 1, 1, AFTER_HIGH_LEN);
    h2 = make(1'b0, 8, 1, 2, 64);
    submit_held_high(h1, hold1);
    wait_streaming(n, BOUND_STREAM);
    env.csr.read(EW_CSR_NRING_HEAD, head);
    if (queued && (env.ntail - head) % (1 << 5) != QUEUED_NORMAL) begin
      error($sformatf(
            "%0d normal commands wait in the ring, not %0d", (env.ntail - head) % 32, QUEUED_NORMAL
            ));
    end
    release_high(hold1, h1);

    // A window that does not show counts as closed four cycles after the
    // latest cycle in which it may open
    submit_held_high(h2, hold2);
    landed_at = 0;
    closed    = 1'b0;
    while (!closed) begin
      env.wait_cycles(1);
      if (landed_at == 0) landed_at = first_key_landing(h1);
      if (landed_at != 0) begin
        next_ar = block_next_ar(h1);
        latest  = landed_at + 64'(REPLAY_OPEN);
        if (next_ar != 0 && next_ar - 1 > latest) latest = next_ar - 1;
        foreach (windows[w]) begin
          if (windows[w].start >= landed_at + 64'(REPLAY_OPEN) &&
              !(low_open && w == windows.size() - 1)) begin
            closed = 1'b1;
          end
        end
        if (next_ar != 0 && env.now() > latest + 64'(REPLAY_LOW)) closed = 1'b1;
      end
      if (env.now() > h1.accept_cycle + WAIT_LIMIT) begin
        $fatal(1, "test: first key burst of tag %0d never landed", h1.tag);
      end
    end
    env.wait_cycles(1);
    release_high(hold2, h2);
    if (!queued && h1.record_aw_cycle != 0 && h1.record_aw_cycle < h2.accept_cycle) begin
      error($sformatf("high tag %0d completed before tag %0d was accepted", h1.tag, h2.tag));
    end
    env.wait_all(3_000_000);

    cycles = latency_of(h2);
    $display(
        "test: high tag %0d accepted %0d cycles after tag %0d and %0d after its record AW, first key read %0d cycles later",
        h2.tag, h2.accept_cycle - h1.accept_cycle, h1.tag,
        longint'(h2.accept_cycle) - longint'(h1.record_aw_cycle), cycles);
    $display("MEASURE %s %0d %0d", label, cycles, HIGH_BOUND);
    if (cycles < 0 || cycles > longint'(HIGH_BOUND)) begin
      error($sformatf(
            "high tag %0d first key read after %0d cycles, bound %0d", h2.tag, cycles, HIGH_BOUND));
    end
  endtask

  task t_after_replay();
    env.set_latency(200, 100);
    setup(0, 1'b0, 5, 5, 2);
    watch_rready();
    after_round(1'b1, "preempt_lat_after_replay");
    after_round(1'b0, "preempt_lat_after_replay_running");
    check_windows(highs, "");
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Append slot reuse
  // ===========================================================================

  // Three normal commands hold the normal share of command slots, so every
  // high command takes the one slot left and the next high command is read
  // into it once the previous record's B response has freed it. The first
  // normal command outlasts the chain, and the other two wait behind it.
  // Each high command appends, and most have L = T, so their appended tokens
  // need no page read and reach staging as soon as the store allows.
  task reuse_round(int unsigned latency);
    ew_tb_cmd        fill  [3];
    ew_tb_cmd        chain [$];
    ew_tb_cmd        c;
    longint unsigned begun;
    bit              done;

    env.set_latency(latency, latency / 2 + 4);
    foreach (fill[i]) begin
      fill[i] = make(1'b0, 8, 1, 0, (i == 0) ? REUSE_FIRST_LEN : REUSE_FILL_LEN);
      submit_normal(fill[i], 1'b0);
    end
    env.ring_doorbell();
    wait_streaming(fill[0], 50);

    c = acmd(1'b0, 2, 4, 1, 50);
    chain.push_back(c);
    c = acmd(1'b0, 1, 8, 1, 8);
    chain.push_back(c);
    c = acmd(1'b1, 2, 8, 0, 8);
    pow2_inverse(c, -2, 3);
    chain.push_back(c);
    c = acmd(1'b1, 4, 2, 1, 2);
    pow2_inverse(c, -2, 3);
    chain.push_back(c);
    c = acmd(1'b0, 8, 1, 2, 1);
    chain.push_back(c);
    foreach (chain[i]) begin
      build_app(chain[i]);
      queue_app(chain[i], 1'b0, 1'b1);
    end
    env.ring_doorbell(1'b1);

    // Records are read as they come, while the normal commands run
    begun = env.now();
    done  = 1'b0;
    while (!done) begin
      env.wait_cycles(env.poll_interval);
      env.service_ready();
      done = 1'b1;
      foreach (chain[i]) if (env.sb.live.exists(int'(chain[i].tag))) done = 1'b0;
      if (env.now() - begun > REUSE_WAIT) begin
        foreach (chain[i]) begin
          $display("test: tag %0d accepted %0d record AW %0d", chain[i].tag, chain[i].accept_cycle,
                   chain[i].record_aw_cycle);
        end
        $fatal(1, "test: the high commands did not complete in %0d cycles", REUSE_WAIT);
      end
    end
    env.wait_all();

    // Every command after the first took the slot its predecessor freed
    for (int i = 1; i < chain.size(); i++) begin
      $display("test: read latency %0d, tag %0d accepted %0d cycles after tag %0d's record AW",
               latency, chain[i].tag,
               longint'(chain[i].accept_cycle) - longint'(chain[i-1].record_aw_cycle),
               chain[i-1].tag);
      if (chain[i].accept_cycle < chain[i-1].record_aw_cycle ||
          fill[0].record_aw_cycle < chain[i].accept_cycle) begin
        error($sformatf(
              "tag %0d was not read into the slot of tag %0d", chain[i].tag, chain[i-1].tag));
      end
    end
  endtask

  task t_slot_reuse();
    setup(0, 1'b0, 4, 4, 3);
    reuse_round(200);
    reuse_round(REUSE_FAST_LATENCY);
    env.set_latency(200, 100);
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    finish_app();
  endtask

  // ===========================================================================
  // Aborts around a preemption
  // ===========================================================================

  // Waits until only the held bursts are outstanding on the two ports
  task wait_quiet(int unsigned held);
    longint unsigned begun = env.now();
    while (env.rd[0].outstanding() + env.rd[1].outstanding() > held) begin
      env.wait_cycles(4);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: reads never drained");
    end
  endtask

  // The failing read of page 4 (its block-table line for a fault, its first
  // key burst for a read error) and the high descriptor are both held. Once
  // nothing else is in flight the failing read is released, and the
  // descriptor `offset` cycles later (earlier when negative), so the error
  // lands before the suspend request, between it and the cut, or after.
  task sweep_case(bit fault, int offset);
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    int              ehold;
    int              dhold;
    longint unsigned a;
    longint unsigned span;

    n = cmd(8, 1, 0, SWEEP_LEN);
    if (fault) n.fault_lpage = SWEEP_PAGE;
    env.build(n);
    h = make(1'b0, 1, 1, 0, 16);
    if (fault) begin
      a    = (n.bt_base + 4 * SWEEP_PAGE) & ~64'h3F;
      span = 64;
    end else begin
      a    = n.key_block(SWEEP_PAGE);
      span = 256;
      env.mem.add_read_error(a, a + span, (offset % 2 == 0) ? EW_RESP_SLVERR : EW_RESP_DECERR);
    end
    ehold = env.mem.add_hold(a, a + span);
    submit_normal(n);
    submit_held_high(h, dhold);
    wait_ar(a, 0, "held read of the normal command");
    wait_quiet(2);
    env.wait_cycles(SETTLE);

    if (offset >= 0) begin
      env.mem.release_hold(ehold);
      env.wait_cycles(offset);
      env.mem.release_hold(dhold);
    end else begin
      env.mem.release_hold(dhold);
      env.wait_cycles(-offset);
      env.mem.release_hold(ehold);
    end
    env.wait_all();
    $display(
        "test: %s at page %0d, descriptor %0d cycles after the failing read: accepted %0d, status %0d detail %0d",
        fault ? "page fault" : "read error", SWEEP_PAGE, offset, h.accept_cycle, n.status(),
        n.rec[1]);
    case_counts(-1, $sformatf("%s, offset %0d", fault ? "page fault" : "read error", offset));
  endtask

  // A value error on the cut page lands after the suspend, while the output
  // array accumulates that page, and a later page of the pass fails too. The
  // record names the first error.
  task value_case(int unsigned dcode, int unsigned groups, int unsigned len, int unsigned page,
                  int unsigned split);
    ew_tb_cmd        n = make(1'b0, groups, 1, dcode, len);
    ew_tb_cmd        h = make(1'b0, 4, 1, 1, 60);
    int              cut;
    longint unsigned a = n.value_block(page) + 256 * split;
    longint unsigned b = n.value_block(page + 2);
    env.mem.add_read_error(a, a + 256, EW_RESP_SLVERR);
    env.mem.add_read_error(b, b + 256, EW_RESP_DECERR);
    preempt_at(n, h, page, split, 0, 1'b1, cut);
    env.wait_all();
    $display(
        "test: value error at burst %0d of page %0d, cut at page %0d: model status %0d detail %0d",
        split, page, cut, n.status(), n.rec[1]);
    case_counts(-1, $sformatf("value error on page %0d", page));
  endtask

  task t_err_window();
    env.set_latency(SWEEP_LATENCY, 100);
    setup(0, 1'b0, 4, 4, 2);
    env.waive_accuracy("because every normal command fails and the high commands are of one page");
    snapshot(1'b0, case_base);
    for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) sweep_case(1'b1, offset);
    for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) sweep_case(1'b0, offset);
    env.set_latency(200, 100);
    value_case(1, 8, 300, 5, 2);
    value_case(0, 8, 200, 4, 5);
    value_case(2, 4, 160, 3, 1);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Aborts that stop the page reads
  // ===========================================================================

  // Page bursts of a command at or past a logical page
  function int unsigned reads_from(ew_tb_cmd c, int unsigned page);
    kv_ar_t      list      [$];
    int unsigned count = 0;
    kv_reads(c, list);
    foreach (list[i]) if (list[i].page >= int'(page)) count++;
    return count;
  endfunction

  // First error response in an address range after a cycle, 0 when none
  function longint unsigned error_landing(longint unsigned lo, longint unsigned hi,
                                          longint unsigned after);
    longint unsigned best = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].done_log[i];
        if (x.resp != EW_RESP_OKAY && x.addr < hi && x.addr + 64 * (64'(x.len) + 1) > lo &&
            x.cycle > after && (best == 0 || x.cycle < best)) begin
          best = x.cycle;
        end
      end
    end
    return best;
  endfunction

  // Last R beat of every read in a range issued after a cycle, 0 while one
  // is still in flight or none was issued
  function longint unsigned range_landed(longint unsigned lo, longint unsigned hi,
                                         longint unsigned after);
    int unsigned     issued = 0;
    int unsigned     done = 0;
    longint unsigned last = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].ar_log[i]) begin
        if (env.rd[p].ar_log[i].addr >= lo && env.rd[p].ar_log[i].addr < hi &&
            env.rd[p].ar_log[i].cycle > after)
          issued++;
      end
      foreach (env.rd[p].done_log[i]) begin
        if (env.rd[p].done_log[i].addr >= lo && env.rd[p].done_log[i].addr < hi &&
            env.rd[p].done_log[i].cycle > after) begin
          done++;
          if (env.rd[p].done_log[i].cycle > last) last = env.rd[p].done_log[i].cycle;
        end
      end
    end
    return (issued != 0 && done == issued) ? last : 0;
  endfunction

  // Holds the block-table line of pages 4 to 15, so no job past the inline
  // pages is translated, waits until the failure is complete, then releases
  // the line after the margin. No page read past the inline pages may issue.
  task stop_case(ew_tb_cmd c, string what, bit fp8, bit [2:0] want, longint unsigned lo,
                 longint unsigned hi, bit whole);
    int              hold;
    longint unsigned failed;
    longint unsigned begun;
    int unsigned     late;
    ew_tb_fp8_cmd    f;
    hold = env.mem.add_hold(c.bt_base, c.bt_base + 64);
    if (fp8 && $cast(f, c)) queue_fp8(f, 1'b1, want);
    else queue_app(c, 1'b1, 1'b0, want);
    begun  = env.now();
    failed = 0;
    while (failed == 0) begin
      env.wait_cycles(4);
      failed = whole ? range_landed(lo, hi, c.accept_cycle) : error_landing(lo, hi, begun);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: %s never failed", what);
    end
    env.wait_cycles(STOP_MARGIN);
    env.mem.release_hold(hold);
    env.wait_all();
    late = reads_from(c, 4);
    $display(
        "test: %s: %s failed at cycle %0d, line released at %0d, %0d page bursts past page 3, record %0d cycles after acceptance",
        c.describe(), what, failed, failed + 64'(STOP_MARGIN), late,
        c.record_aw_cycle - c.accept_cycle);
    if (late != 0) begin
      error($sformatf(
            "%s: %0d page bursts past the inline pages after the %s", c.describe(), late, what));
    end
  endtask

  // FP8 commands whose scale entry of an inline page fails
  task t_scale_stop();
    ew_tb_fp8_cmd          c;
    longint unsigned       a;
    int unsigned           pages[3] = '{2, 0, 3};
    bit              [1:0] resp [3] = '{EW_RESP_SLVERR, EW_RESP_DECERR, EW_RESP_SLVERR};
    int unsigned           dims [3] = '{0, 1, 2};
    env.set_latency(200, 100);
    setup(0, 1'b0);
    env.waive_accuracy("because every command ends in a read error");
    foreach (pages[i]) begin
      c = fcmd(8, 1, dims[i], STOP_LEN);
      c.scale_shift = 6;
      c.build(env.mem, env.alloc);
      a = c.scale_base + (longint'(c.ppage[pages[i]]) << c.scale_shift);
      env.mem.add_read_error(a, a + 8, resp[i]);
      stop_case(c, $sformatf("scale entry of page %0d", pages[i]), 1'b1, EW_ST_RDERR, a, a + 64,
                1'b0);
      expect_model(c, EW_ST_RDERR, 32'(resp[i]));
    end
    end_test();
  endtask

  // Appends whose source read fails or whose tail page faults
  task t_append_stop();
    ew_tb_cmd        c;
    longint unsigned beat;
    int unsigned     tail;
    env.set_latency(200, 100);
    setup(0, 1'b0);
    env.waive_accuracy("because every command ends in an error");
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      c = acmd(1'(fp8), 8, 1, fp8, STOP_LEN);
      c.app_skip_rows = 1'b1;
      if (fp8 != 0) pow2_inverse(c, -2, 3);
      build_app(c);
      beat = c.app_addr + 64'(2 * c.dim);
      env.mem.add_read_error(beat, beat + 64, (fp8 != 0) ? EW_RESP_DECERR : EW_RESP_SLVERR);
      stop_case(c, "source read", 1'b0, EW_ST_RDERR, c.app_addr, c.app_addr + c.source_bytes(),
                1'b1);

      tail = (STOP_LEN - 1) / EW_TOKENS;
      c = acmd(1'(fp8), 4, 2, 1 - fp8, STOP_LEN);
      c.fault_lpage = int'(tail);
      c.app_no_write = 1'b1;
      if (fp8 != 0) pow2_inverse(c, -2, 3);
      build_app(c);
      stop_case(c, "tail page translation", 1'b0, EW_ST_PAGEFAULT, c.app_addr,
                c.app_addr + c.source_bytes(), 1'b1);
      if (model_append && c.rec[1] != tail) begin
        error($sformatf("%s detail %0d, tail page %0d", c.describe(), c.rec[1], tail));
      end
    end
    finish_app();
  endtask

  // ===========================================================================
  // Probability floor
  // ===========================================================================

  function real key_real(ew_tb_cmd c, int unsigned pos, int unsigned d);
    ew_tb_fp8_cmd f;
    if ($cast(f, c)) begin
      return ew_tb_fp8_cmd::fp8_to_real(f.get8(env.mem, f.fp8_key_addr(pos) + 64'(d))) *
          ew_tb_fp8_cmd::fp32_input(f.kscale[pos/EW_TOKENS]);
    end
    return bf16_real(c.get16(env.mem, c.key_addr(pos) + 64'(2 * d)));
  endfunction

  // q of row 0 against the key of a position, unscaled
  function real row0_dot(ew_tb_cmd c, int unsigned pos);
    real sum = 0.0;
    for (int unsigned d = 0; d < c.dim; d++) begin
      sum += bf16_real(c.get16(env.mem, c.q_addr + 64'(2 * d))) * key_real(c, pos, d);
    end
    return sum;
  endfunction

  // A dominant key for row 0 and a zero value in the column, then a softmax
  // scale that puts the dominant score ZERO_GAP above the next. Every other
  // token's p in row 0 must lie strictly inside (2^-126, 2^-64).
  function void zero_column(ew_tb_cmd c, int unsigned dom);
    ew_tb_fp8_cmd f;
    real          top;
    real          next = -1.0e300;
    real          low = 1.0e300;
    real          scale;
    real          p_hi;
    real          p_lo;

    if ($cast(f, c)) begin
      for (int unsigned d = 0; d < c.dim; d++) begin
        bit sign = 1'(c.get16(env.mem, c.q_addr + 64'(2 * d)) >> 15);
        f.put8(env.mem, f.fp8_key_addr(dom) + 64'(d), {sign, 4'd12, 3'(stim_range(7))});
      end
      f.put8(env.mem, f.fp8_value_addr(dom) + 64'(ZERO_COL), 8'h00);
    end else begin
      c.put16(env.mem, c.value_addr(dom) + 2 * ZERO_COL, 16'h0000);
    end

    top = row0_dot(c, dom);
    for (int unsigned pos = 0; pos < c.len; pos++) begin
      real s;
      if (pos == dom) continue;
      s = row0_dot(c, pos);
      if (s > next) next = s;
      if (s < low) low = s;
    end
    if (top <= next) $fatal(1, "test: %s token %0d does not dominate row 0", c.describe(), dom);
    scale = ZERO_GAP / (top - next);
    p_hi  = -scale * (top - next);
    p_lo  = -scale * (top - low);
    $display("test: %s token %0d dominates row 0, other p from 2^%0.1f to 2^%0.1f", c.describe(),
             dom, p_lo, p_hi);
    if (p_hi >= P_HIGH || p_lo <= P_LOW) begin
      $fatal(1, "test: %s puts p outside 2^-126 to 2^-64", c.describe());
    end
    c.scale_c = real_to_fp32(scale);
    c.words[EW_DW_SCALE] = c.scale_c;
  endfunction

  task t_zero_dom(bit fp8);
    int unsigned lens[3] = '{40, 300, 129};
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      ew_tb_cmd c;
      int unsigned dom;
      // Unit key scales and small keys keep the other scores close together
      if (fp8) begin
        ew_tb_fp8_cmd f = fcmd(4, 1, dcode, lens[dcode]);
        f.scale_mode = ew_tb_fp8_cmd::SCALE_FIXED;
        f.k8_emax    = 7;
        f.vs_fixed   = 32'h4000_0000;
        f.build(env.mem, env.alloc);
        c = f;
      end else begin
        c              = cmd(4, 1, dcode, lens[dcode]);
        c.dominant     = int'(lens[dcode]) / 2;
        c.dominant_exp = 127;
        env.build(c);
      end
      dom = lens[dcode] / 2;
      zero_column(c, dom);
      if (fp8) begin
        ew_tb_fp8_cmd f;
        void'($cast(f, c));
        queue_fp8(f);
      end else begin
        env.submit(c);
      end
      env.wait_all();
    end
    end_test();
  endtask

endclass
