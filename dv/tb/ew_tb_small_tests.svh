// =============================================================================
// ew_tb_small_tests.svh
// Sweeps sized for two command slots
// =============================================================================

class ew_tb_small_tests extends ew_tb_state_tests;

  // Slot reuse sweep. The high command is let in from REUSE_FIRST cycles
  // after the first command's first key read on, in steps of REUSE_GAP. At
  // this latency the first command ends about 520 cycles after that read.
  localparam int unsigned REUSE_READ = 40;
  localparam int unsigned REUSE_WRITE = 20;
  localparam int unsigned REUSE_FIRST = 440;
  localparam int unsigned REUSE_ROUNDS = 40;
  localparam int unsigned REUSE_GAP = 8;

  // Kept cut sweep. The second high command is let in from DRAIN_FIRST
  // cycles after the resumed values have landed, in steps of DRAIN_GAP, with
  // B held for DRAIN_HOLD cycles.
  localparam int unsigned DRAIN_ROUNDS = 8;
  localparam int unsigned DRAIN_FIRST = 0;
  localparam int unsigned DRAIN_GAP = 60;
  localparam int unsigned DRAIN_HOLD = 600;

  // Random stress with write holds, shortened
  localparam int unsigned MIX_BATCHES = 4;

  int unsigned crossed;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 6 || test_name.substr(0, 5) != "small_") begin
      super.run(test_name);
      return;
    end
    open_test(test_name);
    if (TB_CFG.cmd_slots != 2) $fatal(1, "test: %s needs a build with two command slots", name);
    case (name)
      "small_slot_reuse": t_small_reuse();
      "small_kept_b":     t_small_kept();
      "small_random":     t_wbp_random(MIX_BATCHES);
      default:            $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Slot taken by the next normal command around a suspend
  // ===========================================================================

  // Two normal commands (BF16, D = 128) are queued together. The normal
  // class holds one slot, so the second takes the first one's slot when its
  // record is queued. A one-page high command is let in `delay` cycles after
  // the first command's first key read, so from round to round its cut falls
  // on the first command, at its end, or on the second command's first pages.
  task small_reuse_round(int unsigned delay, output string summary);
    ew_tb_cmd        a = shaped(1'b0, 2, 1, 1, 48);
    ew_tb_cmd        b = shaped(1'b0, 3, 1, 1, 96);
    ew_tb_cmd        h = shaped(1'b0, 1, 1, 1, 16);
    int              hold;
    longint unsigned first;

    mark_round();
    submit_normal(a, 1'b0);
    submit_normal(b, 1'b0);
    env.ring_doorbell();
    submit_held_high(h, hold);
    wait_ar(a.key_block(a.first_page), 0, $sformatf("first key burst of tag %0d", a.tag));
    first = first_ar(a.key_block(a.first_page), 0);
    wait_until(first + 64'(delay));
    release_high(hold, h);
    env.wait_all();

    if (a.status() != 0 || b.status() != 0 || h.status() != 0) begin
      error($sformatf(
            "status %0d, %0d and %0d for tags %0d, %0d and %0d",
            a.status(),
            b.status(),
            h.status(),
            a.tag,
            b.tag,
            h.tag
            ));
    end
    if (h.accept_cycle > b.accept_cycle && b.record_aw_cycle > h.accept_cycle) crossed++;
    summary = $sformatf(
        "delay %0d, tags %0d and %0d first key at %0d, high tag %0d accepted at %0d",
        delay,
        a.tag,
        b.tag,
        first,
        h.tag,
        h.accept_cycle
    );
    $display("test: %s, tag %0d accepted at %0d, records at %0d, %0d and %0d", summary, b.tag,
             b.accept_cycle, a.record_aw_cycle, b.record_aw_cycle, h.record_aw_cycle);
  endtask

  task t_small_reuse();
    env.set_latency(REUSE_READ, REUSE_WRITE);
    setup(0, 1'b0, 4, 4, 2);
    for (int unsigned step = 0; step < REUSE_ROUNDS; step++) begin
      int unsigned bad_before = env.sb.mismatches;
      string       summary;
      small_reuse_round(REUSE_FIRST + step * REUSE_GAP, summary);
      close_round(summary, bad_before);
    end
    $display(
        "test: %0d of %0d rounds accepted the high command while the second command held the slot",
        crossed, REUSE_ROUNDS);
    if (crossed == 0) error("no round cut the command that reused the slot");
    end_sweep(REUSE_ROUNDS);
  endtask

  // ===========================================================================
  // Kept cut under write backpressure
  // ===========================================================================

  // The resumed task's last page has sent its row state to merge and
  // finalize while its last value burst is held. The second high command can
  // only take the slot that the first one frees, so the sweep steps its
  // release from the landing of the other value bursts, not from the resume.
  task t_small_kept();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int unsigned step = 0; step < DRAIN_ROUNDS; step++) begin
      int unsigned bad_before = env.sb.mismatches;
      int unsigned settle = DRAIN_FIRST + step * DRAIN_GAP;
      drain_round(1'b0, settle, DRAIN_HOLD);
      close_round($sformatf("settle %0d, B held %0d", settle, DRAIN_HOLD), bad_before);
    end
    end_sweep(DRAIN_ROUNDS);
  endtask

endclass
