// =============================================================================
// ew_tb_race_tests.svh
// Directed cases for timing races
// =============================================================================

class ew_tb_race_tests extends ew_tb_err_tests;

  // Extra read latency of the first high command's last value block
  localparam int unsigned VALUE_DELAY = 1000;

  // Cycles from the resumed key burst's AR to its first score
  localparam int unsigned SCORE_WAIT = 300;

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

endclass
