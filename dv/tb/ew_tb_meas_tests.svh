// =============================================================================
// ew_tb_meas_tests.svh
// Append, preemption, replay and statistics measurements
// =============================================================================

class ew_tb_meas_tests extends ew_tb_append_tests;

  localparam longint unsigned LIMIT_256 = 1450;

  // Long read latency: the 4,096-token limit holds at 200 cycles, and every
  // cycle of latency beyond that may add one cycle, not one per burst
  localparam int unsigned LONG_LEN = 4096;
  localparam int unsigned BASE_LATENCY = 200;
  localparam int unsigned LONG_LATENCY = 250;
  localparam longint unsigned LIMIT_4K = 18044;

  // Preemption cost: the high command is let in when the normal command's
  // key burst of this page issues
  localparam int unsigned COST_LEN = 4096;
  localparam int unsigned COST_CUT_PAGE = 128;
  localparam int unsigned COST_HIGH_LEN = 64;
  localparam int unsigned COST_PARTITION = 4;

  // Replay under port-0 traffic
  localparam int unsigned REPLAY_NORMAL_LEN = 1600;
  localparam int unsigned REPLAY_STREAM = 700;
  localparam int unsigned REPLAY_SHARE = 96;

  // Statistics range
  localparam int unsigned STATS_LONG_LEN = 2048;
  localparam int unsigned STATS_CUT_PAGE = 40;
  localparam int unsigned STATS_FP8_LEN = 1024;

  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
  } aw_event_t;

  aw_event_t aw_log   [$];
  bit        watching;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    case (test_name)
      "append_meas_256_t8_bf16": begin
        open_test(test_name);
        t_append_t8("append_bf16_256_g1_t8_d128", 1'b0);
      end
      "append_meas_256_t8_fp8": begin
        open_test(test_name);
        t_append_t8("append_fp8_256_g1_t8_d128", 1'b1);
      end
      "meas_4k_lat250": begin
        open_test(test_name);
        t_long_latency();
      end
      "preempt_cost_4k": begin
        open_test(test_name);
        t_preempt_cost(0);
      end
      "preempt_cost_4k_p4": begin
        open_test(test_name);
        t_preempt_cost(COST_PARTITION);
      end
      "replay_busy": begin
        open_test(test_name);
        t_replay_busy();
      end
      "stats_range": begin
        open_test(test_name);
        t_stats_range();
      end
      default: super.run(test_name);
    endcase
  endtask

  task open_test(string test_name);
    name = test_name;
    env.csr.read(EW_CSR_BUILD, build_bits);
    fp8_built    = build_bits[0];
    append_built = build_bits[1];
    model_append = append_built || $test$plusargs("APPEND_MODEL");
  endtask

  // ===========================================================================
  // Write address log
  // ===========================================================================

  task watch_writes();
    if (watching) return;
    watching = 1'b1;
    fork
      forever begin
        @(posedge env.wr.vif.clk);
        if (env.wr.vif.rst_n && env.wr.vif.awvalid && env.wr.vif.awready) begin
          aw_log.push_back('{cycle: env.wr.vif.cycle, addr: 64'(env.wr.vif.awaddr)});
        end
      end
    join_none
  endtask

  // AW cycle of the first output or LSE burst of a command, 0 when none
  function longint unsigned first_write(ew_tb_cmd c);
    foreach (aw_log[i]) begin
      longint unsigned a = aw_log[i].addr;
      if ((a >= c.o_addr && a < c.o_addr + c.out_span) ||
          (a >= c.lse_addr && a < c.lse_addr + c.lse_span)) begin
        return aw_log[i].cycle;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // 256 tokens with an append of eight tokens
  // ===========================================================================

  // G = 1 and T = 8 put one pass of eight rows over the context, with the
  // largest source read a D = 128 append can have. The same shape without
  // append runs first and is held to the same limit.
  task t_append_t8(string label, bit fp8);
    ew_tb_cmd        c        [2];
    longint unsigned cycles   [2];
    longint unsigned beats    [2] [2];
    string           labels   [2];
    int unsigned     over = 0;
    env.set_latency(200, 100);
    setup(0, 1'b0);
    labels = '{$sformatf("%s_no_append", label), label};
    foreach (c[i]) begin
      foreach (beats[i][p]) beats[i][p] = env.rd[p].beats;
      c[i]        = acmd(fp8, 1, 8, 1, 256);
      c[i].append = (i == 1);
      run_app(c[i]);
      foreach (beats[i][p]) beats[i][p] = env.rd[p].beats - beats[i][p];
      cycles[i] = c[i].record_aw_cycle - c[i].accept_cycle;
    end
    if (!append_built) finish_app();
    foreach (c[i]) begin
      $display("test: %s, append %0d, read %0d beats on port 0 and %0d on port 1", c[i].describe(),
               c[i].append, beats[i][0], beats[i][1]);
      $display("MEASURE %s %0d %0d", labels[i], cycles[i], LIMIT_256);
    end
    finish_app();
    foreach (c[i]) begin
      if (cycles[i] > LIMIT_256) begin
        $display("ERROR test: %s took %0d cycles, limit %0d", labels[i], cycles[i], LIMIT_256);
        over++;
      end
    end
    if (over != 0) $fatal(1, "test: %0d of 2 commands over the 256-token limit", over);
  endtask

  // ===========================================================================
  // 4,096 tokens at a long read latency
  // ===========================================================================

  // +READ_LATENCY runs the same check at another latency of 200 or more
  task t_long_latency();
    ew_tb_cmd        c;
    longint unsigned cycles;
    longint unsigned limit;
    int unsigned     latency = LONG_LATENCY;
    string           label;
    if ($value$plusargs("READ_LATENCY=%d", latency) && latency < BASE_LATENCY) begin
      $fatal(1, "test: read latency %0d is below %0d", latency, BASE_LATENCY);
    end
    limit = LIMIT_4K + 64'(latency - BASE_LATENCY);
    label = $sformatf("bf16_%0d_g8_d128_lat%0d", LONG_LEN, latency);
    env.set_latency(latency, 100);
    setup(0, 1'b0);
    c = cmd(8, 1, 1, LONG_LEN);
    run_one(c);
    cycles = c.record_aw_cycle - c.accept_cycle;
    $display("MEASURE %s %0d %0d", label, cycles, limit);
    env.finish();
    if (cycles > limit) $fatal(1, "test: %s took %0d cycles, limit %0d", label, cycles, limit);
  endtask

  // ===========================================================================
  // Cost of a preemption to the suspended command
  // ===========================================================================

  function ew_tb_cmd cost_cmd(int unsigned pages);
    ew_tb_cmd c;
    if (pages == 0) c = cmd(8, 1, 1, COST_LEN);
    else c = part_cmd(8, 1, 1, COST_LEN, pages);
    env.build(c);
    return c;
  endfunction

  // The same shape alone, then cut once by a short high command that is let
  // in at a fixed page. With partitions the cut falls after the first
  // partition, so the merge bank is saved as well.
  task t_preempt_cost(int unsigned pages);
    ew_tb_cmd        alone;
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    longint unsigned alone_cycles;
    longint unsigned cut_cycles;
    longint unsigned high_cycles;
    longint          added;
    string           label = "preempt_cost_bf16_4096_g8_d128";

    if (pages != 0) label = $sformatf("%s_p%0d", label, pages);
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);

    alone = cost_cmd(pages);
    submit_normal(alone);
    env.wait_all();
    alone_cycles = alone.record_aw_cycle - alone.accept_cycle;

    n = cost_cmd(pages);
    h = make(1'b0, 8, 1, 1, COST_HIGH_LEN);
    submit_normal(n);
    wait_ar(n.key_block(COST_CUT_PAGE), 0, "key burst of the cut page");
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    env.wait_all();
    cut_cycles  = n.record_aw_cycle - n.accept_cycle;
    high_cycles = h.record_aw_cycle - h.accept_cycle;
    added       = longint'(cut_cycles) - longint'(alone_cycles);
    void'(check_suspend(n, h));

    $display("test: high tag %0d accepted %0d cycles after tag %0d", h.tag,
             h.accept_cycle - n.accept_cycle, n.tag);
    $display("test: %0d cycles added beyond the high command's own %0d",
             added - longint'(high_cycles), high_cycles);
    $display("MEASURE %s_alone %0d none", label, alone_cycles);
    $display("MEASURE %s_preempted %0d none", label, cut_cycles);
    $display("MEASURE %s_added %0d none", label, added);
    $display("MEASURE %s_high %0d none", label, high_cycles);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(1, 1);
    end_test();
  endtask

  // ===========================================================================
  // First-key replay under port-0 traffic
  // ===========================================================================

  // First cycle after `from` without an R handshake on read port 0
  function longint unsigned port0_free(longint unsigned from);
    longint unsigned at = from + 1;
    foreach (env.rd[0].beat_cycles[i]) begin
      if (env.rd[0].beat_cycles[i] < at) continue;
      if (env.rd[0].beat_cycles[i] > at) break;
      at++;
    end
    return at;
  endfunction

  // Last R beat of the high command's first key burst, 0 when it never landed
  function longint unsigned first_key_landed(ew_tb_cmd h);
    longint unsigned a = h.key_block(h.first_page);
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        if (env.rd[p].done_log[i].addr == a && env.rd[p].done_log[i].cycle > h.accept_cycle) begin
          return env.rd[p].done_log[i].cycle;
        end
      end
    end
    return 0;
  endfunction

  // The staging write of the replay is not seen at the ports. What is seen is
  // the landing of the first key burst, the first cycle after it in which
  // port 0 is free of R beats (the earliest the replay can take), and the
  // first output write.
  task replay_figures(ew_tb_cmd h, string label);
    longint unsigned landed_at = first_key_landed(h);
    longint unsigned write_at = first_write(h);
    longint unsigned free_at;
    if (landed_at == 0 || write_at == 0) begin
      error($sformatf(
            "high tag %0d: first key landed at %0d, first write at %0d", h.tag, landed_at, write_at
            ));
      return;
    end
    free_at = port0_free(landed_at);
    $display(
        "test: high tag %0d, first key read %0d, landed %0d, port 0 free %0d, first write %0d cycles after acceptance",
        h.tag, h.first_key_cycle - h.accept_cycle, landed_at - h.accept_cycle,
        free_at - h.accept_cycle, write_at - h.accept_cycle);
    $display("MEASURE replay_%s_first_write %0d none", label, write_at - h.accept_cycle);
    $display("MEASURE replay_%s_port0_busy %0d none", label, free_at - landed_at - 1);
  endtask

  // A short and a longer high command, first on an idle engine and then
  // against a normal command that holds its share of tracker entries on both
  // ports, so stale bursts keep port 0 busy after the cut. A normal command
  // of the same shape on the idle engine takes no first-key buffer and gives
  // the reference.
  task t_replay_busy();
    int unsigned lens[2] = '{16, 160};
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_writes();

    foreach (lens[i]) begin
      ew_tb_cmd        c = make(1'b0, 8, 1, 1, lens[i]);
      longint unsigned write_at;
      submit_normal(c);
      env.wait_all();
      write_at = first_write(c);
      if (write_at == 0) error($sformatf("tag %0d wrote no output", c.tag));
      $display("MEASURE replay_normal_l%0d_first_write %0d none", lens[i],
               write_at - c.accept_cycle);
    end

    foreach (lens[i]) begin
      ew_tb_cmd h = make(1'b0, 8, 1, 1, lens[i]);
      env.submit(h, 1'b1, 1'b1);
      highs.push_back(h);
      env.wait_all();
      replay_figures(h, $sformatf("idle_l%0d", lens[i]));
    end

    foreach (lens[i]) begin
      ew_tb_cmd    n = make(1'b0, 8, 1, 1, REPLAY_NORMAL_LEN);
      ew_tb_cmd    h = make(1'b0, 8, 1, 1, lens[i]);
      int          hold;
      int unsigned in_flight                                  [2];
      submit_normal(n);
      submit_held_high(h, hold);
      wait_streaming(n, REPLAY_STREAM);
      foreach (in_flight[p]) in_flight[p] = env.rd[p].outstanding();
      release_high(hold, h);
      $display("test: %0d and %0d reads in flight at the acceptance", in_flight[0], in_flight[1]);
      if (in_flight[0] + in_flight[1] < REPLAY_SHARE) begin
        error(
            $sformatf(
            "only %0d reads in flight, the normal share was not taken", in_flight[0] + in_flight[1]
            ));
      end
      env.wait_all();
      void'(check_suspend(n, h));
      replay_figures(h, $sformatf("busy_l%0d", lens[i]));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(2, 2);
    end_test();
  endtask

  // ===========================================================================
  // Statistics range
  // ===========================================================================

  function string stat_name(int index);
    case (index)
      EW_STAT_CPL_NORMAL:    return "STAT_CPL_NORMAL";
      EW_STAT_CPL_HIGH:      return "STAT_CPL_HIGH";
      EW_STAT_ERR_INVALID:   return "STAT_ERR_INVALID";
      EW_STAT_ERR_PAGEFAULT: return "STAT_ERR_PAGEFAULT";
      EW_STAT_ERR_RDERR:     return "STAT_ERR_RDERR";
      EW_STAT_ERR_WRERR:     return "STAT_ERR_WRERR";
      EW_STAT_PREEMPT:       return "STAT_PREEMPT";
      EW_STAT_RESUME:        return "STAT_RESUME";
      EW_STAT_RD0_KV_BURSTS: return "STAT_RD0_KV_BURSTS";
      EW_STAT_RD1_KV_BURSTS: return "STAT_RD1_KV_BURSTS";
      EW_STAT_RD0_BYTES:     return "STAT_RD0_BYTES";
      EW_STAT_RD1_BYTES:     return "STAT_RD1_BYTES";
      EW_STAT_WR_BYTES:      return "STAT_WR_BYTES";
      EW_STAT_SAT_ELEMS:     return "STAT_SAT_ELEMS";
      EW_STAT_BUSY:          return "STAT_BUSY";
      EW_STAT_STALL_TRACKER: return "STAT_STALL_TRACKER";
      EW_STAT_STALL_STAGING: return "STAT_STALL_STAGING";
      default:               return "STAT_STALL_OUTPUT";
    endcase
  endfunction

  function int unsigned bits_used(longint unsigned value);
    int unsigned bits = 0;
    while (bits < 64 && (value >> bits) != 0) bits++;
    return bits;
  endfunction

  function void show_range(string counter, longint unsigned value, int unsigned width);
    $display("test: %s reached %0d, %0d of %0d bits", counter, value, bits_used(value), width);
  endfunction

  // A long command cut once, the mixed traffic of the statistics test with
  // every status of both classes, a saturating FP8 append and a long FP8
  // command, all in one interval. Every counter is checked against the ports
  // as in csr_stats and its range is printed.
  task t_stats_range();
    stats_t                 zero;
    stats_t                 stats;
    tally_t                 start;
    tally_t                 finish_tally;
    longint unsigned        lat_want;
    int unsigned            widest = 0;
    bit              [31:0] live         [3];
    ew_tb_cmd               n;
    ew_tb_cmd               h;
    ew_tb_cmd               s;
    ew_tb_fp8_cmd           f;

    env.set_latency(200, 100);
    setup(10, 1'b1, 4, 4, 3);
    snapshot(1'b1, zero);
    show("before the interval", zero);
    start = tally();

    // Long command cut once
    n = make(1'b0, 8, 1, 2, STATS_LONG_LEN);
    h = make(1'b0, 4, 1, 1, 100);
    submit_normal(n);
    wait_ar(n.key_block(STATS_CUT_PAGE), 0, "key burst of the cut page");
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    env.wait_all();
    void'(check_suspend(n, h));

    // Every status of both classes
    traffic(0);
    env.wait_all();
    traffic(1);
    env.wait_all();

    // Saturating append and a long FP8 command
    s                = acmd(1'b1, 2, 4, 1, 30);
    s.app_emin       = 130;
    s.app_emax       = 137;
    s.k_inv          = '{32'h3F80_0000, 32'h3E80_0000};
    s.v_inv          = '{32'h4000_0000, 32'h3F00_0000};
    s.check_accuracy = 1'b0;
    if ($cast(f, s)) f.float64 = 1'b0;
    build_app(s);
    queue_app(s);
    submit_normal(make(1'b1, 8, 1, 1, STATS_FP8_LEN));
    env.wait_all();
    if (model_append && s.rec[2] == 0) error("the saturating append saturates nothing");

    env.wait_cycles(50);
    finish_tally = tally();
    snapshot(1'b0, stats);
    lat_want = env.sb.high_latency_max(start.cycle);
    compare(stats, stats[EW_STAT_BUSY], start, finish_tally, latency_copy, lat_want);
    env.csr.read(EW_CSR_STAT_DONE, live[0]);
    env.csr.read(EW_CSR_STAT_ERR, live[1]);
    env.csr.read(EW_CSR_STAT_SAT, live[2]);
    expect_count("STAT_DONE", 64'(live[0]), 64'(env.sb.records));
    expect_count("STAT_ERR", 64'(live[1]), 64'(env.sb.error_records));
    expect_count("STAT_SAT", 64'(live[2]), env.sb.sat_elems);

    // Range reached by each counter
    foreach (stats[i]) begin
      show_range(stat_name(i), stats[i], 64);
      if (bits_used(stats[i]) > widest) widest = bits_used(stats[i]);
      if (stats[i] == 0 &&
          !(i inside {EW_STAT_STALL_TRACKER, EW_STAT_STALL_STAGING, EW_STAT_STALL_OUTPUT})) begin
        error($sformatf("%s was not exercised", stat_name(i)));
      end else if (stats[i] == 0) begin
        $display("test: %s stayed 0", stat_name(i));
      end
    end
    show_range("STAT_HIGH_LAT_MAX", latency_copy, 32);
    show_range("STAT_DONE", 64'(live[0]), 32);
    show_range("STAT_ERR", 64'(live[1]), 32);
    show_range("STAT_SAT", 64'(live[2]), 32);
    $display("MEASURE stats_widest_bits %0d none", widest);
    if (stat_errors != 0) error($sformatf("%0d statistics differ from the testbench", stat_errors));
    bound_checked = 1'b1;
    finish_app();
  endtask

endclass
