// =============================================================================
// ew_tb_race_tests.svh
// Directed cases for timing races
// =============================================================================

class ew_tb_race_tests extends ew_tb_err_tests;

  // Extra read latency of the first high command's last value block
  localparam int unsigned VALUE_DELAY = 1000;

  // Cycles from the resumed key burst's AR to its first score
  localparam int unsigned SCORE_WAIT = 300;

  // Restore sweeps. The task has partitions of two pages and is cut at the
  // first page of a partition, so it saves its accumulators and its merge
  // bank, and the second high command is let in at a number of cycles that
  // steps from round to round.
  localparam int unsigned RESTORE_PART = 2;
  localparam int unsigned RESTORE_CUT_PAGE = 8;
  localparam int unsigned RESTORE_STEP = 24;
  localparam int unsigned KEPT_STEPS = 26;
  localparam int unsigned NEXT_STEPS = 15;
  localparam int unsigned KEPT_LEN = 480;
  localparam int unsigned AHEAD_LEN = 160;
  localparam int unsigned NEXT_LEN = 320;

  // Kept cut of a resumed last page whose row state has left the softmax unit
  localparam int unsigned DRAIN_LEN = 64;
  localparam int unsigned WRITE_HOLD = 600;
  localparam int unsigned RESTORE_WAIT = 400;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 5 || test_name.substr(0, 4) != "race_") begin
      super.run(test_name);
      return;
    end
    open_test(test_name);
    case (name)
      "race_restore_cut":  t_restore_cut(1);
      "race_restore_full": t_restore_cut(2);
      "race_restore_kept": t_restore_kept();
      "race_restore_next": t_restore_next();
      "race_drain_kept":   t_drain_kept();
      default:             $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Cut during a pending restore
  // ===========================================================================

  // The first high command's last value block is slow, so its last page waits
  // in the softmax unit while the resumed normal task's first scores arrive and
  // its saved row state is restored. The second high command then cuts the task
  // again before the restore page has gone into the running sum, and its own
  // rows must not start from the saved sum.
  task t_restore_cut(int unsigned slow_pages);
    ew_tb_cmd        n;
    ew_tb_cmd        h1;
    ew_tb_cmd        h2;
    int              cut;
    int              hold;
    longint unsigned after;
    longint unsigned resumed;
    longint unsigned begun;
    kv_ar_t          list    [$];

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    n  = make(1'b0, 8, 1, 1, 600);
    h1 = make(1'b0, 4, 1, 1, 64);
    h2 = make(1'b0, 8, 1, 1, 70);
    for (int unsigned page = h1.last_page + 1 - slow_pages; page <= h1.last_page; page++) begin
      env.mem.add_read_delay(h1.value_block(page), h1.value_block(page) + 64'(h1.block_bytes),
                             VALUE_DELAY);
    end

    preempt_at(n, h1, 5, 0, 0, 1'b1, cut);
    submit_held_high(h2, hold);

    // Resumed when its first key burst after the high command's last shows
    after   = 0;
    resumed = 0;
    begun   = env.now();
    while (resumed == 0) begin
      env.wait_cycles(4);
      if (after == 0) after = keys_issued(h1);
      if (after != 0) begin
        kv_reads(n, list);
        foreach (list[i]) begin
          if (list[i].key && list[i].cycle > after && resumed == 0) resumed = list[i].cycle;
        end
      end
      if (env.now() - begun > WAIT_LIMIT / 4 || n.record_aw_cycle != 0) begin
        error($sformatf("tag %0d did not resume after high tag %0d", n.tag, h1.tag));
        break;
      end
    end
    env.wait_cycles(SCORE_WAIT);
    $display("test: tag %0d resumed with a key read at cycle %0d, high tag %0d released at %0d",
             n.tag, resumed, h2.tag, env.now());
    if (h1.record_aw_cycle != 0) error($sformatf("high tag %0d finished before the cut", h1.tag));

    release_high(hold, h2);
    env.wait_all();
    cut = check_suspend(n, h1, cut);
    void'(check_suspend(
        n, h2, landed_bound(n, h1, cut, resume_cycle, h2.accept_cycle + CUT_SLACK)
    ));
    check_counts(2, 2, 1'b0);
    end_test();
  endtask

  // ===========================================================================
  // Cuts across a restore
  // ===========================================================================

  // Waits for the last value burst of a high command's last page and returns
  // the cycle it was seen
  task wait_last_values(ew_tb_cmd h, output longint unsigned at);
    longint unsigned vb = h.value_block(h.last_page);
    wait_landed(vb, vb + 64'(h.block_bytes), bursts(h), $sformatf(
                "last values of high tag %0d", h.tag));
    at = env.now();
  endtask

  // The task resumes after the first high command, and the second one cuts
  // it again `delay` cycles after the first one's last value burst lands.
  // Until a resumed page finishes that cut is kept, so it falls while the
  // images are restored or their restore is pending, and the second high
  // command's pass must start from fresh state. The scheduler resumes the
  // task before its resumed reads show, so the ports cannot tell whether the
  // second high command came before the resume, and a round may count one
  // suspend or two.
  task kept_round(int unsigned delay, output bit recut);
    ew_tb_cmd        n = part_cmd(8, 1, 1, KEPT_LEN, RESTORE_PART);
    ew_tb_cmd        h1 = make(1'b0, 4, 1, 1, 64);
    ew_tb_cmd        h2 = make(1'b0, 8, 1, 0, 48);
    int              cut;
    int              hold;
    longint unsigned landed_at;
    stats_t          base_stats;
    stats_t          end_stats;
    longint unsigned suspends;

    env.build(n);
    snapshot(1'b0, base_stats);
    preempt_at(n, h1, RESTORE_CUT_PAGE, 2, 0, 1'b1, cut);
    submit_held_high(h2, hold);
    wait_last_values(h1, landed_at);
    while (env.now() < landed_at + 64'(delay)) env.wait_cycles(1);
    release_high(hold, h2);
    env.wait_all();

    cut = check_suspend(n, h1, cut);
    $display(
        "test: tag %0d resumed with a key read at cycle %0d, high tag %0d accepted %0d cycles after the last values of high tag %0d",
        n.tag, resume_cycle, h2.tag, h2.accept_cycle - landed_at, h1.tag);
    snapshot(1'b0, end_stats);
    suspends = end_stats[EW_STAT_PREEMPT] - base_stats[EW_STAT_PREEMPT];
    recut = (suspends == 2);
    if (recut) begin
      void'(check_suspend(n, h2,
                          landed_bound(n, h1, cut, resume_cycle, h2.accept_cycle + CUT_SLACK)));
    end else begin
      void'(check_suspend(n, h2));
    end
    expect_counts(base_stats, $sformatf("cut %0d cycles after the last values", delay),
                  recut ? 2 : 1, recut ? 2 : 1);
  endtask

  task t_restore_kept();
    int unsigned recuts = 0;
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int unsigned step = 0; step < KEPT_STEPS; step++) begin
      bit recut;
      kept_round(step * RESTORE_STEP, recut);
      if (recut) recuts++;
    end
    $display("test: %0d of %0d rounds cut the resumed task again", recuts, KEPT_STEPS);
    if (recuts == 0) error("no round cut the resumed task again");
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

  // The first normal command is cut on its last page but one and resumes on
  // its last page. The first high command's last value block is slow, so
  // the resumed command's restore waits behind that page in the output array.
  // The second normal command is taken behind the first, and the second high
  // command cuts it `delay` cycles after the first command's last key burst,
  // before the slow values land, so the cut falls while the restore is
  // pending. The restore and the first command's last page then run into the
  // second high command's first pass. The first command is not cut again,
  // and the second resumes at its first page.
  task next_round(int unsigned delay);
    ew_tb_cmd        n1 = part_cmd(8, 1, 1, AHEAD_LEN, RESTORE_PART);
    ew_tb_cmd        n2 = part_cmd(8, 1, 1, NEXT_LEN, RESTORE_PART);
    ew_tb_cmd        h1 = make(1'b0, 4, 1, 1, 64);
    ew_tb_cmd        h2 = make(1'b0, 4, 1, 1, 48);
    int              cut;
    int              hold;
    longint unsigned slow;
    longint unsigned begun;
    longint unsigned last_key;
    kv_ar_t          list                                            [$];
    int unsigned     again = 0;
    stats_t          base_stats;

    env.build(n1);
    env.build(n2);
    slow = h1.value_block(h1.last_page);
    env.mem.add_read_delay(slow, slow + 64'(h1.block_bytes), VALUE_DELAY);
    snapshot(1'b0, base_stats);
    preempt_at(n1, h1, RESTORE_CUT_PAGE, 2, 0, 1'b1, cut);
    submit_normal(n2);
    submit_held_high(h2, hold);
    begun = env.now();
    last_key = keys_issued(n1);
    while (last_key <= h1.accept_cycle + CUT_SLACK) begin
      env.wait_cycles(2);
      last_key = keys_issued(n1);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: tag %0d never resumed", n1.tag);
    end
    while (env.now() < last_key + 64'(delay)) env.wait_cycles(1);
    release_high(hold, h2);
    if (last_value_landed(h1, h2.accept_cycle + CUT_SLACK)) begin
      error($sformatf(
            "the last values of high tag %0d landed before the cut of high tag %0d", h1.tag, h2.tag
            ));
    end
    env.wait_all();

    cut = check_suspend(n1, h1, cut);
    kv_reads(n1, list);
    foreach (list[i]) if (list[i].key && list[i].cycle > h2.accept_cycle + CUT_SLACK) again++;
    $display(
        "test: tag %0d last key burst at cycle %0d, high tag %0d accepted %0d cycles after it, %0d key bursts of tag %0d after it",
        n1.tag, last_key, h2.tag, h2.accept_cycle - last_key, again, n1.tag);
    if (again != 0)
      error($sformatf("tag %0d read %0d key bursts after high tag %0d", n1.tag, again, h2.tag));
    void'(check_suspend(n2, h2, landed_bound(n2, h1, -1, 0, h2.accept_cycle + CUT_SLACK)));
    expect_counts(base_stats, $sformatf(
                  "next command cut %0d cycles after the last key burst", delay), 2, 2);
  endtask

  task t_restore_next();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int unsigned step = 0; step < NEXT_STEPS; step++) next_round(step * RESTORE_STEP);
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Kept cut after the row state has left
  // ===========================================================================

  // The task is cut on its last page but one and resumes on its last page.
  // The resumed read of that page's last value burst is held, so the softmax
  // unit ends the page and its row state goes on to merge and finalize while
  // the output array waits for the last token's values. The second high
  // command then takes the kept cut, which drops the page, and write
  // responses (or WREADY in the second round) stay low for a while after it.
  // The task resumes on its last page again and both commands must write
  // their outputs. The second high command is let in `settle` cycles after
  // the landing, and the write side is held for `hold` cycles.
  task drain_round(bit w_side, int unsigned settle = RESTORE_WAIT,
                   int unsigned hold_cycles = WRITE_HOLD);
    ew_tb_cmd        n = make(1'b0, 8, 1, 1, DRAIN_LEN);
    ew_tb_cmd        h1 = make(1'b0, 4, 1, 1, 64);
    ew_tb_cmd        h2 = make(1'b0, 4, 1, 0, 7);
    int              cut;
    int              hold;
    int              tail_hold;
    longint unsigned vb = n.value_block(n.last_page);
    longint unsigned tail = vb + 64'(n.block_bytes) - 256;
    longint unsigned start;
    longint unsigned resumed;
    longint unsigned begun;
    kv_ar_t          list       [$];
    stats_t          base_stats;

    snapshot(1'b0, base_stats);
    start = env.now();
    tail_hold = env.mem.add_hold(tail, tail + 256, 1);
    preempt_at(n, h1, n.last_page, 0, 0, 1'b0, cut);

    // With few tracker entries the burst can still be unread at the cut, and
    // its first read is then the resumed one
    if (env.mem.holds[tail_hold].skip != 0) begin
      $display("test: tag %0d reads its last value burst first after the cut", n.tag);
      env.mem.holds[tail_hold].skip = 0;
    end
    submit_held_high(h2, hold);
    wait_resumed(n, h1);
    resumed = keys_issued(h1);

    // Every resumed value burst of the page but the held one has landed
    begun = env.now();
    forever begin
      int unsigned issued = 0;
      int unsigned again = 0;
      kv_reads(n, list);
      foreach (list[i]) begin
        if (!list[i].key && list[i].page == int'(n.last_page) && list[i].offset < bursts(n) - 1)
        begin
          issued++;
          if (list[i].cycle > resumed) again++;
        end
      end
      if (again == bursts(n) - 1 && landed_after(vb, tail, start) >= issued) break;
      env.wait_cycles(2);
      if (env.now() - begun > WAIT_LIMIT / 4) $fatal(1, "test: tag %0d values never landed", n.tag);
    end
    env.wait_cycles(settle);
    if (n.record_aw_cycle != 0) error($sformatf("tag %0d finished with a value burst held", n.tag));

    release_high(hold, h2);
    if (w_side) env.wr.w_block = 1'b1;
    else env.wr.b_block = 1'b1;
    env.wait_cycles(hold_cycles);
    env.wr.w_block = 1'b0;
    env.wr.b_block = 1'b0;
    env.mem.release_hold(tail_hold);
    env.wait_all();

    cut = check_suspend(n, h1, cut);
    void'(check_suspend(n, h2));
    $display(
        "test: high tag %0d accepted at %0d, records of tags %0d, %0d and %0d at %0d, %0d and %0d",
        h2.tag, h2.accept_cycle, n.tag, h1.tag, h2.tag, n.record_aw_cycle, h1.record_aw_cycle,
        h2.record_aw_cycle);
    expect_counts(base_stats, $sformatf("kept cut with %s held", w_side ? "WREADY" : "B"), 2, 2);
  endtask

  task t_drain_kept();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    drain_round(1'b0);
    drain_round(1'b1);
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

endclass
