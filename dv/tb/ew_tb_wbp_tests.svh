// =============================================================================
// ew_tb_wbp_tests.svh
// Preemption under write backpressure
// =============================================================================

class ew_tb_wbp_tests extends ew_tb_race_tests;

  // Kept cut sweep. Either the first high command's last value block comes
  // back late, or the resumed read of the burst that holds the task's last
  // token is held until the write hold has ended. In the first case the
  // output array stays on the high command's last page while the resumed
  // task's restore and last page go through the softmax unit, in the second
  // it waits for the task's last token. The second high command is let in
  // KEPT_STEP cycles later from round to round, counted from the resumed
  // task's first key burst, and the write side is held around its acceptance
  // for each hold window in turn.
  localparam int unsigned VALUE_DELAY_HIGH = 1000;
  localparam int unsigned TAIL_RELEASE = 100;
  localparam int unsigned SLOW_KINDS = 3;
  localparam int unsigned KEPT_FIRST = 150;
  localparam int unsigned KEPT_STEP = 60;
  localparam int unsigned KEPT_STEPS = 16;
  localparam int unsigned HOLD_WINDOWS = 3;
  localparam int unsigned HOLD_LENGTH[HOLD_WINDOWS] = '{600, 900, 400};
  localparam int HOLD_START[HOLD_WINDOWS] = '{0, -200, 300};

  // Withdrawal sweep. The second high command is let in WITHDRAW_FIRST
  // cycles after the resumed task's last key burst and WITHDRAW_STEP cycles
  // later from round to round.
  localparam int unsigned WITHDRAW_LEN = 64;
  localparam int WITHDRAW_FIRST = 36;
  localparam int unsigned WITHDRAW_STEP = 2;
  localparam int unsigned WITHDRAW_STEPS = 13;

  // Random stress
  localparam int unsigned STRESS_BATCHES = 20;
  localparam int unsigned STRESS_HOLD_MAX = 900;
  localparam int unsigned STRESS_HOLD_GAP = 1200;

  int unsigned reached;
  int unsigned high_delay;
  bit          windowed;
  bit          tail_held;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 4 || test_name.substr(0, 3) != "wbp_") begin
      super.run(test_name);
      return;
    end
    open_test(test_name);
    case (name)
      "wbp_kept_b": t_kept_sweep(1'b1);
      "wbp_kept_w": t_kept_sweep(1'b0);
      "wbp_random": t_wbp_random();
      "wbp_withdraw": t_withdraw();
      default:      $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Kept cut of a task resumed at its last page
  // ===========================================================================

  // Bursts of a block that landed after a cycle and up to another
  function int unsigned landed_between(longint unsigned lo, longint unsigned hi,
                                       longint unsigned after, longint unsigned upto);
    int unsigned count = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].done_log[i];
        if (x.addr >= lo && x.addr < hi && x.cycle > after && x.cycle <= upto) count++;
      end
    end
    return count;
  endfunction

  // The task (six rows and a causal window of 11 tokens starting in its page
  // 2, or eight rows of 64 tokens) is cut at page 2 with a save by the first
  // high command and resumes at page 3. The second high command arrives
  // `delay` cycles after the resumed key burst. While nothing of the task has
  // finished since the resume, the cut is kept and page 3 is dropped,
  // although its scores may have gone through the softmax unit. BVALID (b
  // set) or WREADY is low for `length` cycles from `start` cycles after the
  // acceptance, or from `-start` cycles before the descriptor is let go.
  task kept_round(bit b, int unsigned delay, int start, int unsigned length);
    ew_tb_cmd        n = windowed ? cmd(6, 1, 1, 57) : cmd(8, 1, 1, 64);
    ew_tb_cmd        h1 = make(1'b0, 3, 1, 1, 49);
    ew_tb_cmd        h2 = cmd(3, 1, 0, 7);
    int              cut;
    int              cut2;
    int              hold;
    int              page;
    longint unsigned resumed;
    longint unsigned kb;
    longint unsigned slow;
    longint unsigned vb;
    longint unsigned tail;
    int              tail_hold;
    int              tail_burst;
    int unsigned     keys;
    bit              late;
    stats_t          base_stats;
    stats_t          end_stats;
    longint unsigned suspends;
    bit              shape;

    if (windowed) begin
      n.mask_mode = int'(EW_MASK_CAUSAL);
      n.window_en = 1'b1;
      n.window    = 11;
    end
    env.build(n);
    h2.window_en = 1'b1;
    h2.window    = 5;
    env.build(h2);
    kb   = n.key_block(n.last_page);
    slow = h1.value_block(h1.last_page);
    if (high_delay != 0) env.mem.add_read_delay(slow, slow + 64'(h1.block_bytes), high_delay);
    vb = n.value_block(n.last_page);
    tail_hold = -1;
    if (tail_held) begin
      tail_burst = (int'(n.len) - 1) % int'(EW_TOKENS) * 2 * int'(n.dim) / 256;
      tail = vb + 64'(unsigned'(tail_burst * 256));
      tail_hold = env.mem.add_hold(tail, tail + 256, 1);
    end

    // Saved cut at page 2, resumed at page 3
    snapshot(1'b0, base_stats);
    preempt_at(n, h1, n.last_page, 0, 0, 1'b0, cut);
    submit_held_high(h2, hold);
    wait_resume(n, h1, resumed, page);
    while (env.now() + 64'(unsigned'((start < 0) ? -start : 0)) < resumed + 64'(delay)) env.wait_cycles(1);

    // Second cut with the write side held
    if (start < 0) begin
      env.wr.add_hold(b, env.now() + 1, 64'(length));
      env.wait_cycles(-start);
      release_high(hold, h2);
    end else begin
      release_high(hold, h2);
      env.wr.add_hold(b, h2.accept_cycle + 64'(start), 64'(length));
    end
    keys = landed_between(kb, kb + 64'(n.block_bytes), resumed, h2.accept_cycle);
    if (tail_hold >= 0) begin
      while (env.now() < h2.accept_cycle + 64'(unsigned'(start + int'(length) + int'(TAIL_RELEASE)))) begin
        env.wait_cycles(1);
      end
      env.mem.release_hold(tail_hold);
    end
    late = !last_value_landed(h1, h2.accept_cycle + CUT_SLACK);
    env.wait_all();

    cut = check_suspend(n, h1, cut);
    snapshot(1'b0, end_stats);
    suspends = end_stats[EW_STAT_PREEMPT] - base_stats[EW_STAT_PREEMPT];
    if (suspends == 2) begin
      cut2 = check_suspend(n, h2, landed_bound(n, h1, cut, resumed, h2.accept_cycle + CUT_SLACK));
    end else begin
      cut2 = check_suspend(n, h2);
    end
    shape = page == int'(n.last_page) && cut == int'(n.last_page - n.first_page) - 1 &&
        suspends == 2 && cut2 == cut &&
        keys == bursts(n);
    if (shape) reached++;
    $display(
        "test: round delay %0d hold %0d+%0d: tag %0d resumed at page %0d, high tag %0d accepted %0d cycles later with %0d key bursts of page %0d landed, last values of high tag %0d %s, %0d suspends%s",
        delay, start, length, n.tag, page, h2.tag, h2.accept_cycle - resumed, keys, n.last_page,
        h1.tag, late ? "out" : "in", suspends, shape ? ", kept cut reached" : "");
    if (n.status() != 0 || h1.status() != 0 || h2.status() != 0) begin
      error($sformatf(
            "status %0d, %0d and %0d for tags %0d, %0d and %0d",
            n.status(),
            h1.status(),
            h2.status(),
            n.tag,
            h1.tag,
            h2.tag
            ));
    end
    if (suspends < 1 || suspends > 2) begin
      error($sformatf("delay %0d: %0d suspends, expected 1 or 2", delay, suspends));
    end
  endtask

  // +WBP_SLOW, +WBP_HOLD and +WBP_DELAY pick one step of the sweep, and
  // +WBP_HOLD_START with +WBP_HOLD_LENGTH replace the hold window
  task t_kept_sweep(bit b);
    int unsigned only_slow;
    int unsigned only_hold;
    int unsigned only_delay;
    int          start;
    int unsigned length;
    int unsigned rounds = 0;
    bit          one_slow = $value$plusargs("WBP_SLOW=%d", only_slow);
    bit          one_hold = $value$plusargs("WBP_HOLD=%d", only_hold);
    bit          one_delay = $value$plusargs("WBP_DELAY=%d", only_delay);
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int unsigned slow = 0; slow < SLOW_KINDS; slow++) begin
      string what[SLOW_KINDS] = '{
          "high command's last values",
          "task's last token",
          "task's last token"
      };
      if (one_slow && slow != only_slow) continue;
      high_delay = (slow == 0) ? VALUE_DELAY_HIGH : 0;
      windowed   = (slow != 2);
      tail_held  = (slow != 0);
      for (int unsigned hold = 0; hold < HOLD_WINDOWS; hold++) begin
        if (one_hold && hold != only_hold) continue;
        start  = HOLD_START[hold];
        length = HOLD_LENGTH[hold];
        void'($value$plusargs("WBP_HOLD_START=%d", start));
        void'($value$plusargs("WBP_HOLD_LENGTH=%d", length));
        for (int unsigned step = 0; step < KEPT_STEPS; step++) begin
          int unsigned delay = KEPT_FIRST + step * KEPT_STEP;
          if (one_delay && delay != only_delay) continue;
          $display("test: round with the %s late", what[slow]);
          kept_round(b, delay, start, length);
          rounds++;
        end
      end
    end
    $display("test: %0d of %0d rounds cut the task resumed at its last page again, kept", reached,
             rounds);
    $display("test: %s held for %0d cycles", b ? "BVALID" : "WREADY", env.wr.held_cycles[b]);
    if (reached == 0) error("no round reached a kept cut of the task resumed at its last page");
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Withdrawal of a row state still in the row sum
  // ===========================================================================

  // The task is cut on its last page but one and resumes on its last page.
  // The resumed reads of that page's last key burst and last value burst are
  // held, so the output array stays short of the page's last token and the
  // second high command takes a kept cut. The key burst is let go and the
  // second high command follows `offset` cycles later, or comes first for a
  // negative offset, so that from round to round the cut moves across the
  // cycles in which the page's last scores go through the row sum.
  task withdraw_round(int offset);
    ew_tb_cmd        n = make(1'b0, 8, 1, 1, WITHDRAW_LEN);
    ew_tb_cmd        h1 = make(1'b0, 4, 1, 1, 64);
    ew_tb_cmd        h2 = make(1'b0, 4, 1, 0, 7);
    int              cut;
    int              hold;
    int              key_hold;
    int              value_hold;
    longint unsigned kb = n.key_block(n.last_page);
    longint unsigned vb = n.value_block(n.last_page);
    longint unsigned key_tail = kb + 64'(n.block_bytes) - 256;
    longint unsigned value_tail = vb + 64'(n.block_bytes) - 256;
    longint unsigned start;
    longint unsigned resumed;
    longint unsigned let_go;
    longint unsigned begun;
    stats_t          base_stats;

    snapshot(1'b0, base_stats);
    start      = env.now();
    key_hold   = env.mem.add_hold(key_tail, key_tail + 256, 1);
    value_hold = env.mem.add_hold(value_tail, value_tail + 256, 1);
    preempt_at(n, h1, n.last_page, 0, 0, 1'b0, cut);
    submit_held_high(h2, hold);
    wait_resumed(n, h1);
    resumed = keys_issued(h1);

    // Every resumed burst of the page but the two held ones has landed
    begun = env.now();
    forever begin
      int unsigned issued = 0;
      int unsigned again = 0;
      kv_ar_t      list   [$];
      kv_reads(n, list);
      foreach (list[i]) begin
        if (list[i].page == int'(n.last_page) && list[i].offset < bursts(n) - 1) begin
          issued++;
          if (list[i].cycle > resumed) again++;
        end
      end
      if (again == 2 * (bursts(n) - 1)
          && landed_after(kb, key_tail, start) + landed_after(vb, value_tail, start) >= issued) begin
        break;
      end
      env.wait_cycles(2);
      if (env.now() - begun > WAIT_LIMIT / 4) begin
        $fatal(1, "test: tag %0d page never landed, %0d of %0d bursts read again", n.tag, again,
               2 * (bursts(n) - 1));
      end
    end
    env.wait_cycles(RESTORE_WAIT);
    if (n.record_aw_cycle != 0) error($sformatf("tag %0d finished with two bursts held", n.tag));

    // Last key burst and second high command
    let_go = env.now();
    if (offset >= 0) begin
      env.mem.release_hold(key_hold);
      env.wait_cycles(offset);
    end else begin
      env.mem.release_hold(hold);
      env.wait_cycles(-offset);
      env.mem.release_hold(key_hold);
    end
    release_high(hold, h2);
    env.wait_cycles(RESTORE_WAIT);
    env.mem.release_hold(value_hold);
    env.wait_all();

    $display(
        "test: round offset %0d: tag %0d last key burst landed at cycle %0d, high tag %0d accepted at %0d",
        offset, n.tag, ring_landed(key_tail, let_go), h2.tag, h2.accept_cycle);
    cut = check_suspend(n, h1, cut);
    void'(check_suspend(n, h2));
    expect_counts(base_stats, $sformatf("withdrawal round with offset %0d", offset), 2, 2);
  endtask

  // +WD_FIRST, +WD_STEP and +WD_STEPS replace the sweep
  task t_withdraw();
    int          first = WITHDRAW_FIRST;
    int unsigned step = WITHDRAW_STEP;
    int unsigned steps = WITHDRAW_STEPS;
    void'($value$plusargs("WD_FIRST=%d", first));
    void'($value$plusargs("WD_STEP=%d", step));
    void'($value$plusargs("WD_STEPS=%d", steps));
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int unsigned i = 0; i < steps; i++) withdraw_round(first + int'(i * step));
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Random stress
  // ===========================================================================

  // Short normal commands, often windowed so that they start mid-page, and
  // high commands that come singly or in pairs a drawn time apart, so that
  // saves, resumes and kept cuts occur. The starvation limit is drawn low.
  // The write side is held for long drawn windows on B or W throughout.
  function ew_tb_cmd stress_cmd(bit high);
    int unsigned tokens = stim_range(high ? 2 : 4, 1);
    int unsigned len = high ? stim_range(120, tokens) : stim_range(260, tokens + 16);
    ew_tb_cmd    c = cmd(stim_range(8, 1), tokens, stim_range(2), len);
    c.mask_mode = stim_range(1);
    if (stim_range(2) != 0) begin
      c.window_en = 1'b1;
      c.window    = stim_range(high ? 40 : 90, 3);
    end
    if (!high && stim_range(3) == 0) c.part_pages = 16'(stim_range(3, 1));
    env.build(c);
    return c;
  endfunction

  task t_wbp_random(int unsigned batches = STRESS_BATCHES);
    // The snapshot only marks the start of the counters' window
    /* verilator lint_off UNUSEDSIGNAL */
    stats_t stats;
    /* verilator lint_on UNUSEDSIGNAL */
    setup(15, 1'b1, 4, 4, 3);
    env.set_latency(200, 100);
    env.service_delay = stim_range(150);
    set_starve(stim_range(3000, 400), stim_range(3, 1));
    env.wr.hold_max = STRESS_HOLD_MAX;
    env.wr.hold_gap = STRESS_HOLD_GAP;
    for (int unsigned b = 0; b < batches; b++) begin
      int unsigned count = stim_range(3, 1);
      for (int i = 0; i < count; i++) begin
        ew_tb_cmd c = stress_cmd(1'b0);
        if (stim_range(1) == 0) begin
          longint unsigned vb = c.value_block(c.last_page);
          env.mem.add_read_delay(vb, vb + 64'(c.block_bytes), stim_range(800, 100));
        end
        submit_normal(c, 1'b0);
      end
      env.ring_doorbell();
      for (int i = 0; i < int'(stim_range(4, 1)); i++) begin
        ew_tb_cmd h = stress_cmd(1'b1);
        env.wait_cycles(stim_range(1200, 150));
        env.submit(h, 1'b1, 1'b1);
        highs.push_back(h);
        if (stim_range(1) == 0) begin
          h = stress_cmd(1'b1);
          env.wait_cycles(stim_range(900, 200));
          env.submit(h, 1'b1, 1'b1);
          highs.push_back(h);
        end
      end
      if (stim_range(2) == 0) env.wait_all();
    end

    // Holds end before the last records are taken
    env.wr.hold_max = 0;
    env.wait_all(3_000_000);
    snapshot(1'b0, stats);
    $display("test: %0d drawn write holds, BVALID held %0d cycles, WREADY held %0d cycles",
             env.wr.drawn_holds, env.wr.held_cycles[1], env.wr.held_cycles[0]);
    foreach (normals[i]) begin
      $display("test: %s in flight from cycle %0d to %0d, status %0d", normals[i].describe(),
               normals[i].accept_cycle, normals[i].record_aw_cycle, normals[i].status());
    end
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    check_counts(1, 0, 1'b0);
    end_test();
  endtask

endclass
