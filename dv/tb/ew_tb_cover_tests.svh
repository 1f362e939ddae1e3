// =============================================================================
// ew_tb_cover_tests.svh
// Directed tests for the scale queue and row state FIFO
// =============================================================================

class ew_tb_cover_tests extends ew_tb_small_tests;

  // Scale queue. The normal command's page bursts are held until the queue
  // has been full for SCALE_FULL_CYCLES or SCALE_WAIT has passed.
  localparam int unsigned SCALE_READ = 40;
  localparam int unsigned SCALE_WRITE = 20;
  localparam int unsigned SCALE_NORMAL_LEN = 512;
  localparam int unsigned SCALE_HIGH_LEN = 64;
  localparam longint unsigned SCALE_FULL_CYCLES = 50;
  localparam longint unsigned SCALE_WAIT = 4000;

  // Row state FIFO. The rounds of top_wbp_withdraw, with the second high
  // command let in from FIFO_FIRST cycles after the last key burst is let
  // go, one cycle later from round to round.
  localparam int FIFO_FIRST = 50;
  localparam int unsigned FIFO_STEPS = 7;

  int unsigned scale_full_hits;
  int unsigned fifo_mark_hits;
  bit          cover_watched;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 6 || test_name.substr(0, 5) != "cover_") begin
      super.run(test_name);
      return;
    end
    open_test(test_name);
    case (name)
      "cover_scale_queue": t_scale_queue();
      "cover_rowst_fifo":  t_rowst_fifo();
      default:             $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Cover point counts
  // ===========================================================================

  // Cycles in which cp_full_scale_queue and cp_rowst_drop_fifo hold. Both
  // terms are formed from registers alone, so the counts match the bind's
  // whatever the order of this process against the clock edge.
  task watch_cover();
    if (cover_watched) return;
    cover_watched = 1'b1;
`ifdef EW_TB_NO_COVER
    $fatal(1, "test: the cover bind is not in this build");
`else
    fork
      forever begin
        @(posedge env.rd[0].vif.clk);
        if (u_dut.u_cover.rst_n) begin
          if (u_dut.u_cover.up_q[1] && !u_dut.u_cover.scale_queue_ready) scale_full_hits++;
          if ((u_dut.u_cover.rs_drop & ~u_dut.u_cover.rs_drop_q & u_dut.u_cover.rs_held_q
               & ~u_dut.u_cover.rs_written_q) != '0) begin
            fifo_mark_hits++;
          end
        end
      end
    join_none
`endif
  endtask

  // Bytes from a block base to the end of the command's last physical page
  function longint unsigned block_span(ew_tb_cmd c);
    int unsigned top = 0;
    foreach (c.ppage[i]) if (c.ppage[i] > top) top = c.ppage[i];
    return (64'(top) + 1) << c.page_shift;
  endfunction

  // ===========================================================================
  // FP8 scale request queue full
  // ===========================================================================

  // The page bursts of a BF16 normal command are held in memory, so the
  // normal class keeps its whole tracker share on both ports. Client reads
  // count in that class, so every scale read is refused. A four-page FP8
  // high command is then let in. Its page bursts take the entries above the
  // share and land after the read latency, so its page records keep entering
  // the staging buffer, each queueing a scale read that cannot issue, and the
  // fourth record fills the queue. The holds are let go once the queue has
  // been full for a while.
  task t_scale_queue();
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    int              dhold;
    int              khold;
    int              vhold;
    int unsigned     in_flight[2];
    longint unsigned begun;
    longint unsigned full_at = 0;

    env.set_latency(SCALE_READ, SCALE_WRITE);
    setup(0, 1'b0, 4, 4, 2);
    watch_cover();

    n = make(1'b0, 1, 1, 0, SCALE_NORMAL_LEN);
    h = make(1'b1, 1, 1, 0, SCALE_HIGH_LEN);
    khold = env.mem.add_hold(n.k_base, n.k_base + block_span(n));
    vhold = env.mem.add_hold(n.v_base, n.v_base + block_span(n));
    submit_normal(n);
    submit_held_high(h, dhold);

    // Normal share taken on both ports
    begun = env.now();
    do begin
      env.wait_cycles(1);
      foreach (in_flight[p]) in_flight[p] = env.rd[p].outstanding();
      if (env.now() - begun > SCALE_WAIT) begin
        $fatal(1, "test: only %0d and %0d reads in flight, the normal share was not taken",
               in_flight[0], in_flight[1]);
      end
    end while (in_flight[0] < TB_CFG.trk_normal || in_flight[1] < TB_CFG.trk_normal);
    $display("test: %0d and %0d reads in flight at cycle %0d", in_flight[0], in_flight[1],
             env.now());

    // Scale reads refused while the high command's records go in
    release_high(dhold, h);
    begun = env.now();
    while (env.now() - begun < SCALE_WAIT) begin
      env.wait_cycles(1);
      if (scale_full_hits != 0 && full_at == 0) full_at = env.now();
      if (full_at != 0 && env.now() - full_at >= SCALE_FULL_CYCLES) break;
    end
    $display("test: scale queue full in %0d cycles, first at cycle %0d", scale_full_hits, full_at);
    if (scale_full_hits == 0) error("the scale request queue never filled");
    env.mem.release_hold(khold);
    env.mem.release_hold(vhold);

    env.wait_all();
    void'(check_suspend(n, h));
    check_counts(1, 1);
    end_test();
  endtask

  // ===========================================================================
  // Row state withdrawn while it waits in the FIFO
  // ===========================================================================

  // A row state leaves the FIFO in the cycle after its push, because merge
  // and finalize is free by then, so its mark can rise in the FIFO only when
  // the cut is first seen in exactly that cycle. The task's last row state
  // is pushed 57 cycles after its last key burst lands, whatever the second
  // high command does, so the one-cycle steps move the kept cut across the
  // push. Earlier rounds withdraw the row state from the sum, the round at 53
  // marks it in the FIFO, and later ones withdraw it from merge and
  // finalize. +RF_FIRST and +RF_STEPS replace the sweep.
  task t_rowst_fifo();
    int          first = FIFO_FIRST;
    int unsigned steps = FIFO_STEPS;
    int unsigned rounds = 0;
    void'($value$plusargs("RF_FIRST=%d", first));
    void'($value$plusargs("RF_STEPS=%d", steps));
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_cover();
    for (int unsigned i = 0; i < steps; i++) begin
      int unsigned earlier = fifo_mark_hits;
      withdraw_round(first + int'(i));
      $display("test: round offset %0d marked %0d row states in the FIFO", first + int'(i),
               fifo_mark_hits - earlier);
      if (fifo_mark_hits != earlier) rounds++;
    end
    if (rounds == 0) error("no round marked a row state held in the FIFO");
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

endclass
