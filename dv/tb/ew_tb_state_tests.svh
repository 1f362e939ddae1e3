// =============================================================================
// ew_tb_state_tests.svh
// Row state across suspends at short latency
// =============================================================================

class ew_tb_state_tests extends ew_tb_wbp_tests;

  // Short memory timing
  localparam int unsigned SHORT_READ = 1;
  localparam int unsigned SHORT_WRITE = 1;
  localparam int unsigned READ_SPREAD = 11;
  localparam int unsigned B_SPREAD = 1;

  // Restore sweep. The task is cut at page 6 of 10 and resumes at page 7
  // with its images, and the next normal command is taken behind its last
  // jobs. The second high command cuts that command, which has not started,
  // while the resumed job may still wait for its first scores.
  localparam int unsigned OTHER_LIMIT = 1000;
  localparam int unsigned OTHER_PAGES = 5;
  localparam int unsigned OTHER_CUT_PAGE = 6;
  localparam int unsigned OTHER_STEPS = 80;
  localparam int unsigned OTHER_STEP = 10;
  localparam int unsigned OTHER_KEY_DELAY = 400;

  // Guard sweep. The task is starved by a long high command, resumes ahead
  // of a queued one and reads its guaranteed pages, and a second high
  // command is let in at a stepped delay from the resume.
  localparam int unsigned GUARD_LIMIT = 600;
  localparam int unsigned GUARD_PAGES = 5;
  localparam int unsigned GUARD_CUT_PAGE = 2;
  localparam int unsigned GUARD_LEAD = 80;
  localparam int unsigned GUARD_STEPS = 63;
  localparam int unsigned GUARD_STEP = 24;

  // Live sum sweep. The task resumes after a short high command, well before
  // its starvation limit, so the limit runs out while it completes its
  // STARVE_PAGES pages and it cannot be suspended. The next high command's
  // jobs then follow the task's without a suspend, and the one after that
  // suspends the task with its marker behind the first one's first jobs.
  localparam int unsigned LIVE_LIMIT = 400;
  localparam int unsigned LIVE_PAGES = 16;
  localparam int unsigned LIVE_SHORT = 32;
  localparam int unsigned LIVE_FROM = 320;
  localparam int unsigned LIVE_STEP = 20;
  localparam int unsigned LIVE_STEPS = 12;
  localparam int unsigned LIVE_GAP = 360;

  // Slot reuse sweep at the default latency
  localparam int unsigned REUSE_FROM = 120;
  localparam int unsigned REUSE_STEPS = 48;
  localparam int unsigned REUSE_STEP = 8;

  // Random stress
  localparam int unsigned STRESS_BATCHES = 3;
  localparam int unsigned STRESS_NORMALS = 4;

  int unsigned     rounds_failed;
  string           failed_list;
  int unsigned     mark          [2];
  longint unsigned round_begun;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 6 || test_name.substr(0, 5) != "state_") begin
      super.run(test_name);
      return;
    end
    open_test(test_name);
    case (name)
      "state_restore_other": t_restore_other();
      "state_guard_high":    t_guard_high();
      "state_slot_reuse":    t_slot_reuse();
      "state_random":        t_state_random();
      "state_first_live":    t_first_live();
      default:               $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  // Read latency of 1 to 1 + spread cycles, B after 1 to 2 cycles, bursts
  // returned out of order with their beats interleaved
  task setup_short(int unsigned spread);
    env.set_latency(SHORT_READ, SHORT_WRITE);
    env.jitter[0].read_max = spread;
    env.jitter[1].read_max = spread;
    env.jitter[2].b_max    = B_SPREAD;
    setup(0, 1'b1, 4, 4, 3);
  endtask

  // A command of a given shape and mask, built and kept for the end checks
  function ew_tb_cmd shaped(bit fp8, int unsigned groups, int unsigned tokens, int unsigned dcode,
                            int unsigned len, int unsigned mask = 0, bit [15:0] pages = 0);
    ew_tb_cmd c;
    if (fp8) begin
      ew_tb_fp8_cmd f = fcmd(groups, tokens, dcode, len);
      c = f;
      fp8_cmds.push_back(f);
    end else begin
      c = cmd(groups, tokens, dcode, len);
    end
    c.mask_mode = mask;
    if (mask == int'(EW_MASK_TREE)) foreach (c.tree[i]) c.tree[i] = 8'(stim_next()) | 8'(1 << i);
    c.part_pages = pages;
    build_app(c);
    return c;
  endfunction

  // Rounds only look at the read log from their own start on
  function void mark_round();
    foreach (mark[p]) mark[p] = env.rd[p].ar_log.size();
    round_begun = env.now();
  endfunction

  // First key burst of a command issued after a cycle, 0 when none
  function longint unsigned key_after(ew_tb_cmd c, longint unsigned after);
    longint unsigned best = 0;
    foreach (env.rd[p]) begin
      for (int unsigned i = mark[p]; i < env.rd[p].ar_log.size(); i++) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].ar_log[i];
        if (x.cycle > after && c.page_of(
                x.addr, x.len, 1'b1
            ) >= 0 && (best == 0 || x.cycle < best)) begin
          best = x.cycle;
        end
      end
    end
    return best;
  endfunction

  // The suspended task resumes with its first key burst after the cut. Stale
  // bursts of the task issue no later than CUT_SLACK after the acceptance.
  task wait_resume(ew_tb_cmd n, ew_tb_cmd h, output longint unsigned at);
    longint unsigned begun = env.now();
    at = 0;
    while (at == 0) begin
      env.wait_cycles(1);
      at = key_after(n, h.accept_cycle + CUT_SLACK);
      if (env.now() - begun > WAIT_LIMIT / 4) begin
        error($sformatf("tag %0d did not resume after high tag %0d", n.tag, h.tag));
        at = env.now();
      end
    end
  endtask

  // Descriptor read of the next high ring entry
  function longint unsigned next_high_desc();
    return env.hring_base + 128 * env.htail;
  endfunction

  task wait_until(longint unsigned cycle);
    while (env.now() < cycle) env.wait_cycles(1);
  endtask

  // Mismatches of one round against the model, listed at the end
  task close_round(string summary, int unsigned bad_before);
    int unsigned now_bad = env.sb.mismatches;
    if (now_bad != bad_before) begin
      $display("test: round %s: %0d commands differ from the model", summary, now_bad - bad_before);
      rounds_failed++;
      failed_list = {failed_list, " [", summary, "]"};
    end
  endtask

  task end_sweep(int unsigned rounds);
    $display("test: %0d of %0d rounds differ from the model%s", rounds_failed, rounds, failed_list);
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Cut of another slot during a restore
  // ===========================================================================

  // The first normal command (FP8, D = 256, G = 4) is cut at page 6 with its
  // images saved and resumes at page 7, with a second normal command (FP8,
  // D = 128, G = 2, T = 3, tree mask) queued behind it. A second high command
  // is let in `delay` cycles after the resumed key read. In every other round
  // the resumed page's keys come back late, so that its job waits at the
  // softmax unit's score input after its row state is restored. Once the
  // scheduler has taken the second normal command, the high command cuts that
  // one with nothing accumulated, and the first command's restored sum must
  // not be fed again.
  task other_round(int unsigned delay, bit late_keys, output string summary);
    ew_tb_cmd        n0 = shaped(1'b1, 4, 1, 2, 160);
    ew_tb_cmd        n1 = shaped(1'b1, 2, 3, 1, 170, int'(EW_MASK_TREE));
    ew_tb_cmd        h1 = shaped(1'b0, 4, 1, 1, 40);
    ew_tb_cmd        h2 = shaped(1'b1, 3, 1, 0, 28 + delay % 34);
    int              cut;
    int              hold;
    longint unsigned resumed;
    longint unsigned kb = n0.key_block(OTHER_CUT_PAGE + 1);
    longint unsigned desc;

    mark_round();
    if (late_keys) env.mem.add_read_delay(kb, kb + 64'(n0.block_bytes), OTHER_KEY_DELAY);
    preempt_at(n0, h1, OTHER_CUT_PAGE, 2, 0, 1'b0, cut);
    submit_normal(n1);
    desc = next_high_desc();
    submit_held_high(h2, hold);
    wait_resume(n0, h1, resumed);
    wait_until(resumed + 64'(delay));
    release_high(hold, h2);
    env.wait_all();
    summary = $sformatf(
        "delay %0d%s, tag %0d resumed at %0d, high tag %0d accepted at %0d",
        delay,
        late_keys ? " late keys" : "",
        n0.tag,
        resumed,
        h2.tag,
        h2.accept_cycle
    );
    $display("test: %s, cut at %s or before, descriptor read at %0d, records at %0d, %0d and %0d",
             summary, where(n0, cut), first_ar(desc, round_begun), h1.record_aw_cycle,
             n0.record_aw_cycle, n1.record_aw_cycle);
  endtask

  task t_restore_other();
    setup_short(0);
    set_starve(OTHER_LIMIT, OTHER_PAGES);
    for (int unsigned step = 0; step < OTHER_STEPS; step++) begin
      int unsigned bad_before = env.sb.mismatches;
      string       summary;
      other_round((step / 2) * OTHER_STEP, step[0], summary);
      close_round(summary, bad_before);
    end
    end_sweep(OTHER_STEPS);
  endtask

  // ===========================================================================
  // High command behind the guaranteed pages
  // ===========================================================================

  // A 23-page normal command (BF16, D = 64, G = 7) takes slot 1 behind a
  // short one and is cut at page 2 by a high command that outlasts the
  // starvation limit, so the task resumes on the limit and reads its
  // guaranteed pages. A four-pass high command (G = 4, T = 8, L = 8, causal) is let in `lead`
  // cycles after the resume, and its jobs follow the guaranteed pages. A
  // second high command (D = 256, G = 5, T = 6) is let in `delay` cycles
  // after the first one and cuts the task, whose marker may then trail the
  // first one's jobs. Every pass of the first one starts from a sum of 0.
  task guard_round(int unsigned lead, int unsigned delay, output string summary);
    ew_tb_cmd        ahead = shaped(1'b0, 2, 1, 0, 40);
    ew_tb_cmd        n = shaped(1'b0, 7, 1, 0, 359);
    ew_tb_cmd        h0 = shaped(1'b0, 8, 1, 0, 420);
    ew_tb_cmd        h1 = shaped(1'b0, 4, 8, 0, 8, int'(EW_MASK_CAUSAL));
    ew_tb_cmd        h2 = shaped(1'b0, 5, 6, 2, 14);
    int              cut;
    int              hold1;
    int              hold2;
    longint unsigned resumed;
    stats_t          base_stats;
    stats_t          end_stats;

    mark_round();
    snapshot(1'b0, base_stats);
    submit_normal(ahead);
    preempt_at(n, h0, GUARD_CUT_PAGE, 1, 0, 1'b0, cut);
    submit_held_high(h1, hold1);
    submit_held_high(h2, hold2);
    wait_resume(n, h0, resumed);
    wait_until(resumed + 64'(lead));
    release_high(hold1, h1);
    wait_until(h1.accept_cycle + 64'(delay));
    release_high(hold2, h2);
    env.wait_all();
    snapshot(1'b0, end_stats);
    summary = $sformatf(
        "lead %0d delay %0d, tag %0d resumed at %0d, high tags %0d and %0d accepted at %0d and %0d",
        lead,
        delay,
        n.tag,
        resumed,
        h1.tag,
        h2.tag,
        h1.accept_cycle,
        h2.accept_cycle
    );
    $display(
        "test: %s, first cut at %s or before, %0d suspends, %0d resumes, records at %0d, %0d and %0d",
        summary, where(n, cut), end_stats[EW_STAT_PREEMPT] - base_stats[EW_STAT_PREEMPT],
        end_stats[EW_STAT_RESUME] - base_stats[EW_STAT_RESUME], n.record_aw_cycle,
        h1.record_aw_cycle, h2.record_aw_cycle);
  endtask

  task t_guard_high();
    setup_short(READ_SPREAD);
    set_starve(GUARD_LIMIT, GUARD_PAGES);
    for (int unsigned step = 0; step < GUARD_STEPS; step++) begin
      int unsigned bad_before = env.sb.mismatches;
      string       summary;
      guard_round((step % 3) * GUARD_LEAD, (step / 3) * GUARD_STEP, summary);
      close_round(summary, bad_before);
    end
    end_sweep(GUARD_STEPS);
  endtask

  // ===========================================================================
  // High command's first page behind an open running sum
  // ===========================================================================

  // Hits of cp_first_page_open_sum so far
  function void sum_hits(output int unsigned open);
`ifdef SYNTHESIS
    $fatal(1, "test: the cover bind is not in this build");
`elsif EW_TB_NO_COVER
    $fatal(1, "test: the cover bind is not in this build");
`else
    open = u_dut.u_cover.first_open_hits;
`endif
  endfunction

  // A 23-page normal command (BF16, D = 64, G = 7) is cut at page 2 by a
  // two-page high command. The four-pass high command (G = 4, T = 8, L = 8,
  // causal) is let in `lead` cycles after that one's acceptance and the
  // D = 256 one (G = 5, T = 6) LIVE_GAP cycles after the four-pass one.
  task live_round(int unsigned lead, output string summary, output int unsigned open);
    ew_tb_cmd    n = shaped(1'b0, 7, 1, 0, 359);
    ew_tb_cmd    h0 = shaped(1'b0, 8, 1, 0, LIVE_SHORT);
    ew_tb_cmd    h1 = shaped(1'b0, 4, 8, 0, 8, int'(EW_MASK_CAUSAL));
    ew_tb_cmd    h2 = shaped(1'b0, 5, 6, 2, 14);
    int          cut;
    int          hold1;
    int          hold2;
    stats_t      base_stats;
    stats_t      end_stats;
    int unsigned open_before;

    mark_round();
    snapshot(1'b0, base_stats);
    sum_hits(open_before);
    preempt_at(n, h0, GUARD_CUT_PAGE, 1, 0, 1'b0, cut);
    submit_held_high(h1, hold1);
    submit_held_high(h2, hold2);
    wait_until(h0.accept_cycle + 64'(lead));
    release_high(hold1, h1);
    wait_until(h1.accept_cycle + 64'(LIVE_GAP));
    release_high(hold2, h2);
    env.wait_all();
    snapshot(1'b0, end_stats);
    sum_hits(open);
    open -= open_before;
    summary = $sformatf(
        "lead %0d, tag %0d, high tags %0d, %0d and %0d accepted at %0d, %0d and %0d",
        lead,
        n.tag,
        h0.tag,
        h1.tag,
        h2.tag,
        h0.accept_cycle,
        h1.accept_cycle,
        h2.accept_cycle
    );
    $display(
        "test: %s, first cut at %s or before, %0d suspends, %0d resumes, records at %0d, %0d, %0d and %0d",
        summary, where(n, cut), end_stats[EW_STAT_PREEMPT] - base_stats[EW_STAT_PREEMPT],
        end_stats[EW_STAT_RESUME] - base_stats[EW_STAT_RESUME], h0.record_aw_cycle,
        h1.record_aw_cycle, h2.record_aw_cycle, n.record_aw_cycle);
    $display("test: cp_first_page_open_sum hit %0d times", open);
  endtask

  task t_first_live();
    int unsigned reached = 0;
    setup_short(READ_SPREAD);
    set_starve(LIVE_LIMIT, LIVE_PAGES);
    for (int unsigned step = 0; step < LIVE_STEPS; step++) begin
      int unsigned bad_before = env.sb.mismatches;
      int unsigned open;
      string       summary;
      live_round(LIVE_FROM + step * LIVE_STEP, summary, open);
      if (open != 0) reached++;
      close_round(summary, bad_before);
    end
    $display("test: %0d of %0d rounds reach cp_first_page_open_sum", reached, LIVE_STEPS);
    if (reached == 0) error("no round started a high command's first page on a running sum");
    end_sweep(LIVE_STEPS);
  endtask

  // ===========================================================================
  // Suspend of a reused slot
  // ===========================================================================

  // A one-page command (BF16, D = 128, G = 1) runs alone and completes. A
  // ten-page command of the same shape then takes the same slot, and a
  // one-page high command is let in `delay` cycles after its first key read,
  // so it cuts the command on or around page 0. The saved row state must be
  // the new command's own.
  task reuse_round(int unsigned delay, output string summary);
    ew_tb_cmd        a = shaped(1'b0, 1, 1, 1, 16);
    ew_tb_cmd        b = shaped(1'b0, 1, 1, 1, 160);
    ew_tb_cmd        h = shaped(1'b0, 1, 1, 1, 16);
    int              hold;
    longint unsigned first;

    mark_round();
    submit_normal(a);
    env.wait_all();
    submit_normal(b);
    submit_held_high(h, hold);
    wait_ar(b.key_block(b.first_page), 0, $sformatf("first key burst of tag %0d", b.tag));
    first = first_ar(b.key_block(b.first_page), 0);
    wait_until(first + 64'(delay));
    release_high(hold, h);
    env.wait_all();
    summary = $sformatf(
        "delay %0d, tag %0d first key at %0d, high tag %0d accepted at %0d",
        delay,
        b.tag,
        first,
        h.tag,
        h.accept_cycle
    );
    $display("test: %s, records at %0d and %0d", summary, b.record_aw_cycle, h.record_aw_cycle);
  endtask

  task t_slot_reuse();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int unsigned step = 0; step < REUSE_STEPS; step++) begin
      int unsigned bad_before = env.sb.mismatches;
      string       summary;
      reuse_round(REUSE_FROM + step * REUSE_STEP, summary);
      close_round(summary, bad_before);
    end
    end_sweep(REUSE_STEPS);
  endtask

  // ===========================================================================
  // Random stress
  // ===========================================================================

  // Four normal commands queued at a time, BF16 or FP8 with drawn partitions,
  // masks and appends, and short high commands every 50 to 400 cycles, with
  // the short memory timing and drawn starvation settings down to 0
  function ew_tb_cmd short_high();
    int unsigned tokens = stim_range(8, 1);
    ew_tb_cmd c = acmd(
        1'(stim_range(1)), stim_range(8, 1), tokens, stim_range(2), stim_range(64, tokens)
    );
    c.append    = stim_range(3) == 0;
    c.mask_mode = stim_range(2);
    foreach (c.tree[i]) c.tree[i] = 8'(stim_next());
    if (c.fp8) pow2_inverse(c, -3, 5);
    return c;
  endfunction

  task t_state_random();
    setup_short(READ_SPREAD);
    env.service_delay = stim_range(100);
    set_starve(stim_range(2000), stim_range(8));
    for (int unsigned b = 0; b < STRESS_BATCHES; b++) begin
      int unsigned count;
      for (int unsigned i = 0; i < STRESS_NORMALS; i++) begin
        ew_tb_cmd c = random_app();
        build_app(c);
        submit_checked(c, 1'b0, 1'b0, EW_ST_OK);
      end
      env.ring_doorbell();
      count = stim_range(16, 8);
      for (int unsigned i = 0; i < count; i++) begin
        ew_tb_cmd c = short_high();
        env.wait_cycles(stim_range(400, 50));
        build_app(c);
        submit_checked(c, 1'b1, 1'b1, EW_ST_OK);
      end
      env.wait_all(3_000_000);
    end
    begin
      int unsigned open;
      sum_hits(open);
      $display("test: cp_first_page_open_sum hit %0d times", open);
    end
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    check_counts(1, 0, 1'b0);
    finish_app();
  endtask

endclass
