// =============================================================================
// ew_tb_verif_tests.svh
// Query errors, cut errors, cover point and bound tests
// =============================================================================

class ew_tb_verif_tests extends ew_tb_num_tests;

  // Query read errors. The specification gives no cycle count for a failed
  // command to stop its page reads, so reads are counted from this long after
  // the error response.
  localparam int unsigned QUERY_MARGIN = 400;
  localparam int unsigned QUERY_LEN = 320;

  // Value errors around a cut
  localparam int unsigned VALUE_LATER = 9;  // pages from the cut page to the later error

  // Completion queue and ring
  localparam int unsigned QUIET_CYCLES = 600;

  // Write back-pressure
  localparam int unsigned WRITE_HOLD = 1500;
  localparam int unsigned SLOW_WRITE = 700;

  // Tracker of port 1
  localparam int unsigned TRACKER_LATENCY = 600;
  localparam int unsigned TRACKER_ENTRIES = TB_CFG.trk_entries;

  // Scale table held, with more pages than the staging slots hold
  localparam int unsigned SCALE_HOLD = 1500;
  localparam int unsigned FETCH_LEN = 1280;

  // Seek sweep, cycles before the resumed pass's query read
  localparam int unsigned SEEK_STEPS[4] = '{12, 30, 48, 66};
  localparam int unsigned SEEK_LATENCY = 80;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } aw_pending_t;

  // Record words seen on W, by address
  bit          [255:0] record_bus[longint unsigned];
  aw_pending_t         aw_open                      [$];
  line_t               w_open                       [$];
  bit                  bus_watching;
  bit                  seek_pass_wait;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 6 || test_name.substr(0, 5) != "verif_") begin
      super.run(test_name);
      return;
    end
    open_test(test_name);
    case (name)
      "verif_query_err":       t_query_err();
      "verif_cut_value_err":   t_cut_value_err();
      "verif_desc_err_high":   t_desc_err_high();
      "verif_record_err":      t_record_err();
      "verif_cpl_queue_full":  t_cpl_queue_full();
      "verif_write_queues":    t_write_queues();
      "verif_fetch_records":   t_fetch_records();
      "verif_tracker_port1":   t_tracker_port1();
      "verif_cut_pass_end":    t_cut_pass_end();
      "verif_preempt_seek":    t_preempt_seek(1'b1);
      "verif_seek_early":      t_preempt_seek(1'b0);
      "verif_high_lat_append": t_high_lat_append();
      default:                 $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Port helpers
  // ===========================================================================

  // Output and LSE bursts of a command in a byte range of its output rows
  function int unsigned writes_in(longint unsigned lo, longint unsigned hi);
    int unsigned count = 0;
    foreach (aw_log[i]) if (aw_log[i].addr >= lo && aw_log[i].addr < hi) count++;
    return count;
  endfunction

  // Page bursts of a command issued after a cycle, beyond the first `allowed`
  // page bursts of the command, which belong to passes before the failing one
  function int unsigned late_reads(ew_tb_cmd c, longint unsigned after, int unsigned allowed);
    kv_ar_t      list      [$];
    int unsigned early = 0;
    int unsigned keep;
    kv_reads(c, list);
    foreach (list[i]) if (list[i].cycle <= after) early++;
    keep = (early > allowed) ? early : allowed;
    return (list.size() > keep) ? list.size() - keep : 0;
  endfunction

  function int unsigned pass_bursts(ew_tb_cmd c);
    return 2 * bursts(c) * (c.last_page - c.first_page + 1);
  endfunction

  task wait_error(ew_tb_cmd c, longint unsigned lo, longint unsigned hi, string what,
                  output longint unsigned at);
    longint unsigned begun = env.now();
    at = 0;
    while (at == 0) begin
      env.wait_cycles(4);
      at = error_landing(lo, hi, 0);
      if (env.now() - begun > WAIT_LIMIT)
        $fatal(1, "test: %s of tag %0d never failed", what, c.tag);
    end
  endtask

  task run_built(ew_tb_cmd c);
    env.submit(c);
    env.wait_all();
  endtask

  // Nothing in flight on any port for a while
  task wait_idle(int unsigned cycles);
    int unsigned quiet = 0;
    longint unsigned begun = env.now();
    while (quiet < cycles) begin
      env.wait_cycles(1);
      if (env.rd[0].outstanding() + env.rd[1].outstanding() + env.wr.outstanding() == 0) quiet++;
      else quiet = 0;
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: the ports never went idle");
    end
  endtask

  // ===========================================================================
  // Query read errors
  // ===========================================================================

  // Checks a command whose query burst of pass `pass` failed: the model's
  // record, no page read of a later pass and no page read past the inline
  // pages once the margin has passed, and no output or LSE write of the
  // failing pass or after it
  function void check_query_stop(ew_tb_cmd c, int unsigned pass, bit [1:0] resp,
                                 longint unsigned failed);
    int unsigned     late;
    int unsigned     rows_after;
    int unsigned     lse_line;
    longint unsigned row_bytes = 64'(2 * c.dim);
    longint unsigned first_row = c.o_addr + row_bytes * 64'(8 * pass);
    late = late_reads(c, failed + 64'(QUERY_MARGIN), pass * pass_bursts(c) + 1);
    rows_after = writes_in(first_row, c.o_addr + row_bytes * 64'(c.rows));
    lse_line = writes_in((c.lse_addr + 64'(32 * pass)) & ~64'h3F,
                         ((c.lse_addr + 64'(32 * pass)) & ~64'h3F) + 64);
    $display(
        "test: %s query of pass %0d failed at cycle %0d, record status %0d detail %0d, %0d page bursts after the margin, %0d output bursts from pass %0d on, %0d LSE bursts on its line",
        c.describe(), pass, failed, c.status(), c.rec[1], late, rows_after, pass, lse_line);
    if (late != 0) begin
      error($sformatf(
            "%s: %0d page bursts issued more than %0d cycles after the query error",
            c.describe(),
            late,
            QUERY_MARGIN
            ));
    end
    if (rows_after != 0) begin
      error($sformatf("%s: %0d output bursts of pass %0d or later", c.describe(), rows_after, pass
            ));
    end

    // Pass 2p and 2p + 1 share an LSE line, so only pass 0's beat may be on it
    if (lse_line > ((pass % 2 == 1) ? 1 : 0)) begin
      error($sformatf("%s: %0d LSE bursts on the line of pass %0d", c.describe(), lse_line, pass));
    end
    if (c.status() != 32'(EW_ST_RDERR) || c.rec[1] != 32'(resp)) begin
      error($sformatf(
            "%s: the model gives status %0d detail %0d", c.describe(), c.status(), c.rec[1]));
    end
  endfunction

  // Pass 0's query of a normal command answers SLVERR. The block-table line of
  // pages 4 to 15 is held until the margin has passed, so no job past the
  // inline pages can be translated before the engine has seen the error.
  task query_first_pass();
    ew_tb_cmd        c;
    ew_tb_cmd        after;
    ew_tb_cmd        h;
    int              hold;
    longint unsigned failed;
    c = cmd(4, 3, 1, QUERY_LEN);
    env.build(c);
    env.mem.add_read_error(c.q_addr, c.q_addr + 64, EW_RESP_SLVERR);
    hold = env.mem.add_hold(c.bt_base, c.bt_base + 64);
    submit_normal(c, 1'b0);
    after = make(1'b0, 2, 1, 0, 60);
    submit_normal(after, 1'b0);
    env.ring_doorbell();
    wait_error(c, c.q_addr, c.q_addr + 64, "query of pass 0", failed);
    env.wait_cycles(QUERY_MARGIN);
    env.mem.release_hold(hold);

    // A high command while the failed command finishes its jobs
    h = make(1'b0, 8, 1, 1, 100);
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    env.wait_all();
    check_query_stop(c, 0, EW_RESP_SLVERR, failed);
    if (reads_from(c, 4) != 0) begin
      error($sformatf("%s: %0d page bursts past the inline pages", c.describe(), reads_from(c, 4)));
    end
  endtask

  // Pass 1's query of a normal command answers DECERR, with a normal command
  // queued behind it and a high command after the error
  task query_second_pass();
    ew_tb_cmd        c;
    ew_tb_cmd        h;
    longint unsigned failed;
    longint unsigned q1;
    c = cmd(8, 2, 1, QUERY_LEN);
    env.build(c);
    q1 = c.q_addr + 64'(8 * 2 * c.dim);
    env.mem.add_read_error(q1, q1 + 64, EW_RESP_DECERR);
    submit_normal(c, 1'b0);
    submit_normal(make(1'b0, 3, 1, 2, 90), 1'b0);
    env.ring_doorbell();
    wait_error(c, q1, q1 + 64, "query of pass 1", failed);
    env.wait_cycles(QUERY_MARGIN);
    h = make(1'b0, 4, 1, 0, 50);
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    env.wait_all();
    check_query_stop(c, 1, EW_RESP_DECERR, failed);
  endtask

  // A high command of 16 rows whose pass 1 query answers SLVERR cuts a
  // streaming normal command, which must resume and complete
  task query_high();
    ew_tb_cmd        n;
    ew_tb_cmd        c;
    int              hold;
    longint unsigned failed;
    longint unsigned q1;
    n = make(1'b0, 8, 1, 1, 400);
    c = cmd(4, 4, 0, QUERY_LEN);
    env.build(c);
    q1 = c.q_addr + 64'(8 * 2 * c.dim);
    env.mem.add_read_error(q1, q1 + 64, EW_RESP_SLVERR);
    submit_normal(n);
    submit_held_high(c, hold);
    wait_streaming(n, 300);
    release_high(hold, c);
    wait_error(c, q1, q1 + 64, "query of pass 1", failed);
    env.wait_all();
    check_query_stop(c, 1, EW_RESP_SLVERR, failed);
    void'(check_suspend(n, c));
  endtask

  task t_query_err();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_writes();
    query_first_pass();
    query_second_pass();
    query_high();
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Value errors up to a cut
  // ===========================================================================

  // Value bursts of `page` from `split` on are held, burst `split` answers
  // SLVERR, and a key and a value burst VALUE_LATER pages on answer DECERR.
  // The high descriptor is released `offset` cycles before the value hold
  // (after it when negative). The record must be that of the command alone.
  task value_round(ew_tb_cmd n, int unsigned page, int unsigned split, int offset);
    ew_tb_cmd        h = make(1'b0, 4, 1, 1, 48);
    int              vhold;
    int              dhold;
    int unsigned     per = bursts(n);
    int unsigned     later = page + VALUE_LATER;
    longint unsigned vb = n.value_block(page);
    env.mem.add_read_error(vb + 256 * split, vb + 256 * split + 256, EW_RESP_SLVERR);
    if (later <= n.last_page) begin
      env.mem.add_read_error(n.key_block(later) + 256, n.key_block(later) + 512, EW_RESP_DECERR);
      env.mem.add_read_error(n.value_block(later), n.value_block(later) + 256, EW_RESP_DECERR);
    end
    vhold = env.mem.add_hold(vb + 256 * split, vb + 64'(n.block_bytes));
    submit_normal(n);
    submit_held_high(h, dhold);
    if (split != 0) begin
      wait_landed(vb, vb + 256 * split, split, "values before the hold");
    end else begin
      wait_landed(n.value_block(page - 1), n.value_block(page - 1) + 64'(n.block_bytes), per,
                  "values of the page before");
    end
    if (page + 1 <= n.last_page) begin
      wait_landed(n.key_block(page + 1), n.key_block(page + 1) + 64'(n.block_bytes), per,
                  "keys of the next page");
    end
    env.wait_cycles(SETTLE);

    if (offset >= 0) begin
      release_high(dhold, h);
      env.wait_cycles(offset);
      env.mem.release_hold(vhold);
    end else begin
      env.mem.release_hold(vhold);
      env.wait_cycles(-offset);
      release_high(dhold, h);
    end
    env.wait_all();
    $display(
        "test: %s value error at burst %0d of page %0d, descriptor %0d cycles before the release, model status %0d detail %0d",
        n.describe(), split, page, offset, n.status(), n.rec[1]);
    if (n.status() != 32'(EW_ST_RDERR) || n.rec[1] != 32'(EW_RESP_SLVERR)) begin
      error($sformatf(
            "%s: the model gives status %0d detail %0d, not the first error",
            n.describe(),
            n.status(),
            n.rec[1]
            ));
    end
    case_counts(-1, $sformatf("value error on page %0d, offset %0d", page, offset));
  endtask

  task t_cut_value_err();
    ew_tb_cmd n;
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    env.waive_accuracy("because every normal command fails and the high commands are short");
    snapshot(1'b0, case_base);

    // Error on the cut page, landing well after the suspend
    value_round(make(1'b0, 8, 1, 1, 288), 4, 2, 40);

    // The same in pass 0 of a 16-row command at D = 64
    value_round(make(1'b0, 8, 2, 0, 176), 3, 3, 40);

    // Cut page at a partition's last page, error landing with the acceptance
    n = part_cmd(4, 1, 2, 256, 3);
    env.build(n);
    value_round(n, 5, 4, 0);

    // No token of the page landed, so the error is after the cut and is read
    // again after the resume
    value_round(make(1'b0, 8, 1, 1, 288), 5, 0, 40);

    // Error landing just before the acceptance
    value_round(make(1'b0, 8, 1, 1, 288), 4, 2, -3);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Descriptor read error on the high ring
  // ===========================================================================

  task t_desc_err_high();
    ew_tb_cmd               h                     [3];
    ew_tb_cmd               n;
    bit              [31:0] status;
    int unsigned            polls = 0;
    bit              [ 1:0] resp = EW_RESP_DECERR;
    longint unsigned        bad;
    longint unsigned        resumed;
    env.set_latency(60, 40);
    setup(10, 1'b1, 4, 4, 2);
    foreach (h[i]) h[i] = make(1'b0, 2 + i, 1, i, 30 + 20 * i);

    // The second high descriptor answers DECERR until the error is removed.
    // The model is not told, because the descriptor is read again after the
    // resume.
    bad = env.hring_base + 128;
    env.submit(h[0], 1'b0, 1'b1);
    env.mem.read_errors.push_back('{lo: bad, hi: bad + 128, resp: resp});
    env.submit(h[1], 1'b0, 1'b1);
    env.submit(h[2], 1'b0, 1'b1);
    foreach (h[i]) highs.push_back(h[i]);
    env.ring_doorbell(1'b1);
    do begin
      env.csr.read(EW_CSR_STATUS, status);
      if (++polls > 5000) $fatal(1, "test: the high ring did not halt");
    end while ((status & 32'h4) == 0);
    env.csr.expect_reg(EW_CSR_HRING_HEAD, 1);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 32'h2, 32'h2);
    env.csr.expect_reg(EW_CSR_ERR_CODE, {22'b0, resp, 8'h02});
    env.csr.expect_reg(EW_CSR_ERR_ADDR_LO, bad[31:0]);
    env.csr.expect_reg(EW_CSR_ERR_ADDR_HI, 32'(bad[47:32]));

    // The normal ring runs on while the high ring is halted
    n = make(1'b0, 4, 1, 1, 70);
    submit_normal(n);
    while (n.record_aw_cycle == 0) begin
      env.wait_cycles(20);
      if (env.now() - n.accept_cycle > WAIT_LIMIT)
        $fatal(1, "test: tag %0d never completed", n.tag);
    end
    env.csr.expect_reg(EW_CSR_STATUS, 32'h4, 32'h4);
    env.csr.expect_reg(EW_CSR_HRING_HEAD, 1);

    // Resume once the error is gone. The failed read's last beat also marks
    // the descriptor as read, so its acceptance must follow the resume.
    env.mem.read_errors.delete();
    env.csr.write(EW_CSR_IRQ_STATUS, 32'h2);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 0, 32'h2);
    resumed = env.now();
    env.csr.write(EW_CSR_RESUME, 32'h4);
    env.wait_all();
    env.csr.expect_reg(EW_CSR_STATUS, 0);
    env.csr.expect_reg(EW_CSR_HRING_HEAD, 3);
    for (int i = 1; i < 3; i++) begin
      if (h[i].accept_cycle < resumed) begin
        error($sformatf(
              "high tag %0d accepted at cycle %0d, before the resume at %0d",
              h[i].tag,
              h[i].accept_cycle,
              resumed
              ));
      end
    end
    end_test();
  endtask

  // ===========================================================================
  // Completion record write error
  // ===========================================================================

  // Pairs W beats with their AW in order and keeps the 32 bytes of every
  // record beat, since a failed record never reaches memory
  task watch_records();
    if (bus_watching) return;
    bus_watching = 1'b1;
    fork
      forever begin
        @(posedge env.wr.vif.clk);
        if (env.wr.vif.rst_n && env.wr.vif.awvalid && env.wr.vif.awready) begin
          aw_open.push_back('{addr: 64'(env.wr.vif.awaddr), len: 32'(env.wr.vif.awlen)});
        end
        if (env.wr.vif.rst_n && env.wr.vif.wvalid && env.wr.vif.wready) begin
          w_open.push_back(env.wr.vif.wdata);
        end
        while (aw_open.size() > 0 && w_open.size() > aw_open[0].len) begin
          aw_pending_t a = aw_open.pop_front();
          for (int unsigned i = 0; i <= a.len; i++) begin
            line_t w = w_open.pop_front();
            longint unsigned addr = a.addr + 64 * i;
            if (env.sb.is_record_addr(addr)) begin
              record_bus[addr] = w[255:0];
              record_bus[addr+32] = w[511:256];
            end
          end
        end
      end
    join_none
  endtask

  // Reads the records as the environment does, except the slot whose write
  // failed, which is compared from the W beat seen on the bus
  task service_failed(int unsigned bad_slot, output bit seen);
    bit [31:0] tail;
    bit [31:0] rec[8];
    int unsigned entries = 1 << env.cring_log2;
    seen = 1'b0;
    env.csr.write(EW_CSR_IRQ_STATUS, 32'h1);
    env.csr.read(EW_CSR_CRING_TAIL, tail);
    while (env.chead != tail) begin
      longint unsigned a = env.cring_base + 32 * env.chead;
      if (env.chead == bad_slot) begin
        take_failed(a);
        seen = 1'b1;
      end else begin
        for (int i = 0; i < 8; i++) rec[i] = env.mem.get32(a + 4 * i);
        env.sb.on_record(rec);
      end
      env.clear_record(env.chead);
      env.chead = (env.chead + 1) % entries;
    end
    env.csr.write(EW_CSR_CRING_HEAD, env.chead);
    env.sb.sw_head = env.chead;
  endtask

  // The slot still holds its sentinel, and the bus saw the model's record
  function void take_failed(longint unsigned a);
    bit       [255:0] bus;
    bit       [ 31:0] word;
    ew_tb_cmd         c;
    int               tag;
    for (int i = 0; i < 8; i++) begin
      if (env.mem.get32(a + 4 * i) != 32'hDEAD_BEEF) begin
        error($sformatf(
              "failed record slot at %h word %0d changed to %h", a, i, env.mem.get32(a + 4 * i)));
      end
    end
    if (!record_bus.exists(a)) begin
      error($sformatf("no record beat seen at %h", a));
      return;
    end
    bus = record_bus[a];
    tag = int'(bus[15:0]);
    if (!env.sb.live.exists(tag)) begin
      error($sformatf("failed record at %h names tag %0d, which is not in flight", a, tag));
      return;
    end
    c = env.sb.live[tag];
    for (int i = 0; i < 8; i++) begin
      word = bus[32*i+:32];
      if (word != c.rec[i]) begin
        error($sformatf("%s failed record word %0d is %h, model %h", c.describe(), i, word, c.rec[i]
              ));
      end
    end
    env.sb.compare_region(c, c.o_addr, c.out_span, "output");
    env.sb.compare_region(c, c.lse_addr, c.lse_span, "lse");
    env.sb.records++;
    if (c.status() != 0) env.sb.error_records++;
    env.sb.class_records[c.high]++;
    env.sb.live.delete(tag);
    env.sb.finished.push_back(c);
    if (env.sb.dump_fd != 0 && c.accuracy_wanted()) env.sb.dump(c);
    $display("test: %s record write failed at %h, record taken from the bus", c.describe(), a);
  endfunction

  task t_record_err();
    ew_tb_cmd               c;
    bit                     seen;
    bit              [31:0] tail;
    bit              [31:0] addr_lo;
    bit              [31:0] addr_hi;
    longint unsigned        bad;
    longint unsigned        err_addr;
    int unsigned            bad_slot = 2;
    longint unsigned        begun;
    bit              [ 1:0] resp = EW_RESP_SLVERR;
    env.set_latency(60, 40);
    setup(10, 1'b1, 4, 4, 2);
    watch_records();
    env.use_irq = 1'b0;
    run_built(make(1'b0, 2, 1, 0, 40));
    run_built(make(1'b0, 4, 1, 1, 33));

    // Slot 2's line answers SLVERR. The model is not told, because a record
    // is not a write of its command.
    bad = env.cring_base + 32 * bad_slot;
    env.mem.write_errors.push_back('{lo: bad, hi: bad + 32, resp: resp});
    c = make(1'b0, 8, 1, 1, 50);
    env.submit(c, 1'b1, 1'b1);
    highs.push_back(c);
    begun = env.now();
    do begin
      env.wait_cycles(50);
      env.csr.read(EW_CSR_CRING_TAIL, tail);
      if (env.now() - begun > WAIT_LIMIT)
        $fatal(1, "test: the failed record never advanced the tail");
    end while (tail != bad_slot + 1);
    env.mem.write_errors.delete();

    // The ring advances past the record, which is reported and counted
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 32'h4, 32'h4);
    env.csr.expect_reg(EW_CSR_ERR_CODE, {22'b0, resp, 8'h03});
    env.csr.read(EW_CSR_ERR_ADDR_LO, addr_lo);
    env.csr.read(EW_CSR_ERR_ADDR_HI, addr_hi);
    err_addr = {addr_hi, addr_lo};
    $display("test: ERR_ADDR %h, record at %h, its beat at %h", err_addr, bad, bad & ~64'h3F);
    if (err_addr != bad && err_addr != (bad & ~64'h3F)) begin
      error($sformatf("ERR_ADDR is %h, the failed record is at %h", err_addr, bad));
    end
    if (axil_irq() !== 1'b1) error("irq_o low with IRQ_STATUS[2] set and enabled");
    service_failed(bad_slot, seen);
    if (!seen) error("the failed record slot was not passed");
    env.csr.write(EW_CSR_IRQ_STATUS, 32'h4);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 0, 32'h4);
    env.csr.expect_reg(EW_CSR_STAT_DONE, env.sb.records);

    // The next slot and a wrap of the ring still work
    env.use_irq = 1'b1;
    for (int i = 0; i < 14; i++) begin
      ew_tb_cmd x = make(1'b0, 1 + i % 4, 1, i % 3, 20 + 7 * i);
      submit_normal(x, 1'b0);
      if (i % 5 == 4) env.ring_doorbell();
    end
    env.ring_doorbell();
    env.wait_all();
    end_test();
  endtask

  function logic axil_irq();
    return env.csr_vif.irq;
  endfunction

  // ===========================================================================
  // Completion queue full
  // ===========================================================================

  // A two-entry ring holds one record. Its first record fills it, and three
  // normal commands and a high command then finish while it is full, so their
  // records wait in the engine, every slot stays taken and a fourth normal
  // command is not fetched.
  task t_cpl_queue_full();
    ew_tb_cmd        first;
    ew_tb_cmd        held  [$];
    ew_tb_cmd        extra;
    ew_tb_cmd        h;
    bit       [31:0] tail;
    env.set_latency(60, 40);
    setup(0, 1'b0, 4, 1, 2);
    env.use_irq       = 1'b0;
    env.poll_interval = 100;

    first             = make(1'b0, 2, 1, 0, 24);
    submit_normal(first);
    while (env.sb.rec_tail != 1) env.wait_cycles(10);
    for (int i = 0; i < 3; i++) begin
      ew_tb_cmd n = make(1'b0, 1 + i, 1, i, 20 + 16 * i);
      submit_normal(n, 1'b0);
      held.push_back(n);
    end
    env.ring_doorbell();
    h = make(1'b0, 8, 1, 1, 40);
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    held.push_back(h);
    extra = make(1'b0, 3, 1, 1, 30);
    submit_normal(extra);
    wait_idle(QUIET_CYCLES);

    env.csr.read(EW_CSR_CRING_TAIL, tail);
    $display("test: ring full, tail %0d, %0d records waiting", tail, held.size());
    if (tail != 1) error($sformatf("CRING_TAIL moved to %0d while the ring was full", tail));
    foreach (held[i]) begin
      if (!held[i].accepted) error($sformatf("tag %0d was not accepted", held[i].tag));
    end
    if (extra.accepted) error($sformatf("tag %0d was fetched with every slot waiting", extra.tag));
    env.csr.expect_reg(EW_CSR_STATUS, 1, 1);

    // Records leave one at a time as software frees the ring
    env.wait_all();
    env.csr.expect_reg(EW_CSR_CRING_TAIL, env.chead);
    end_test();
  endtask

  // ===========================================================================
  // Write back-pressure
  // ===========================================================================

  // 64 rows in eight one-page passes with AW and W held, so finalize's write
  // queue fills, then 64 rows at D = 256 with a slow B channel, so the write
  // path's B queue fills
  task t_write_queues();
    ew_tb_cmd c;
    env.set_latency(60, 40);
    setup(0, 1'b0, 4, 4, 2);

    c = make(1'b0, 8, 8, 0, 8);
    env.wr.aw_stall_pct = 100;
    env.wr.w_stall_pct = 100;
    env.submit(c);
    env.wait_cycles(WRITE_HOLD);
    $display("test: %s held AW and W for %0d cycles, %0d writes taken", c.describe(), WRITE_HOLD,
             env.wr.bursts);
    env.wr.aw_stall_pct = 0;
    env.wr.w_stall_pct  = 0;
    env.wait_all();

    env.set_latency(60, SLOW_WRITE);
    c = make(1'b0, 8, 8, 2, 8);
    env.submit(c);
    c = make(1'b0, 8, 4, 2, 20);
    env.submit(c);
    env.wait_all();
    env.set_latency(60, 40);
    end_test();
  endtask

  // ===========================================================================
  // Fetch planner records
  // ===========================================================================

  // The scale table of a long FP8 command at D = 64 is held, so pages cannot
  // leave staging and the planner's records wait. The table is held once
  // with eight entries to a line and once with one line per page.
  task scale_hold_case(int unsigned shift);
    ew_tb_fp8_cmd    f;
    int              hold;
    longint unsigned span;
    f = fcmd(8, 1, 0, FETCH_LEN);
    f.scale_shift = shift;
    f.build(env.mem, env.alloc);
    span = (2 * (64'(f.last_page) + 1) + 8) << f.scale_shift;
    hold = env.mem.add_hold(f.scale_base, f.scale_base + span);
    queue_fp8(f);
    wait_ar(f.key_block(f.first_page), 0, "first key burst");
    env.wait_cycles(SCALE_HOLD);
    $display("test: %s scale stride %0d bytes held for %0d cycles, %0d bursts issued",
             f.describe(), 1 << shift, SCALE_HOLD, env.rd[0].bursts + env.rd[1].bursts);
    env.mem.release_hold(hold);
    env.wait_all();
  endtask

  task t_fetch_records();
    env.set_latency(200, 100);
    setup(0, 1'b0);
    scale_hold_case(3);
    scale_hold_case(9);

    // BF16 data behind them
    run_built(make(1'b0, 4, 1, 1, 100));
    end_test();
  endtask

  // ===========================================================================
  // Tracker of port 1 full
  // ===========================================================================

  // With a long read latency a streaming normal command holds its share of
  // both trackers, and the high command's page data takes the other entries.
  // Blocks of 2 KB (D = 64) keep the staging units of the stale pages from
  // limiting the high command before its trackers do. The most reads in
  // flight on each port are printed.
  task t_tracker_port1();
    ew_tb_cmd    n;
    ew_tb_cmd    h;
    int          hold;
    int unsigned in_flight[2];
    int unsigned most     [2];
    env.set_latency(TRACKER_LATENCY, 100);
    setup(0, 1'b0, 4, 4, 2);
    n = make(1'b0, 8, 1, 0, 640);
    h = make(1'b0, 8, 1, 0, 160);
    submit_normal(n);
    submit_held_high(h, hold);
    wait_streaming(n, 2 * TRACKER_LATENCY);
    foreach (in_flight[p]) in_flight[p] = env.rd[p].outstanding();
    release_high(hold, h);
    $display("test: %0d and %0d reads in flight at the acceptance", in_flight[0], in_flight[1]);
    if (in_flight[1] < 48) error($sformatf("only %0d reads in flight on port 1", in_flight[1]));
    most = '{0, 0};
    while (h.record_aw_cycle == 0) begin
      env.wait_cycles(1);
      foreach (most[p]) if (env.rd[p].outstanding() > most[p]) most[p] = env.rd[p].outstanding();
      if (env.now() - h.accept_cycle > WAIT_LIMIT)
        $fatal(1, "test: tag %0d never completed", h.tag);
    end
    $display("test: at most %0d and %0d reads in flight while high tag %0d ran", most[0], most[1],
             h.tag);

    // Port 1 never carries a first key burst, because k_base is 512-byte
    // aligned, so its last entry stays free
    if (most[1] > TRACKER_ENTRIES - 1) begin
      error($sformatf(
            "%0d reads in flight on port 1, page data must leave one of %0d entries free",
            most[1],
            TRACKER_ENTRIES
            ));
    end
    env.wait_all();
    void'(check_suspend(n, h));
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Cut at a pass end
  // ===========================================================================

  // The values of the last page of pass 0 are held after some tokens have
  // landed, so the cut is that page or one before it. The task resumes at
  // the first page of pass 1 when the cut ends pass 0.
  task pass_end_case(ew_tb_cmd n, int unsigned split);
    ew_tb_cmd h = make(1'b0, 4, 1, 1, 64);
    int       bound;
    int       cut;
    preempt_at(n, h, n.last_page, split, 0, 1'b0, bound);
    env.wait_all();
    cut = check_suspend(n, h, bound);
    if (cut == bound) $display("test: tag %0d cut at the end of pass 0", n.tag);
  endtask

  task t_cut_pass_end();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    pass_end_case(make(1'b0, 8, 2, 1, 96), 2);
    pass_end_case(make(1'b0, 4, 3, 0, 80), 4);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(2, 2);
    end_test();
  endtask

  // ===========================================================================
  // Preemption while a resumed task seeks its pass
  // ===========================================================================

  // A 64-row command is cut in pass 7, so on resume the scheduler skips seven
  // passes before its first job. The ports do not show that seek, so the
  // first round finds when the resumed pass's query is read, and later rounds
  // let a second high command in some cycles before that point.
  task seek_round(int lead, output longint unsigned query_at);
    ew_tb_cmd        n = make(1'b0, 8, 8, 0, 48);
    ew_tb_cmd        h1 = make(1'b0, 1, 1, 0, 16);
    ew_tb_cmd        h2 = make(1'b0, 2, 1, 0, 16);
    int              cut;
    int              hold;
    longint unsigned q7 = n.q_addr + 64'(7 * 8 * 2 * n.dim);
    longint unsigned due;
    preempt_at(n, h1, 1, 2, 7, 1'b1, cut);
    if (lead >= 0) begin
      submit_held_high(h2, hold);
      due = h1.accept_cycle + query_at - 64'(lead);
      while (env.now() + 2 < due) env.wait_cycles(1);
      release_high(hold, h2);
    end
    env.wait_all();
    if (lead < 0) begin
      query_at = first_ar(q7, h1.accept_cycle) - h1.accept_cycle;
      $display("test: tag %0d reads its pass 7 query again %0d cycles after the acceptance", n.tag,
               query_at);
    end else begin
      $display(
          "test: tag %0d, high tag %0d accepted %0d cycles after high tag %0d, query read at %0d",
          n.tag, h2.tag, h2.accept_cycle - h1.accept_cycle, h1.tag, first_ar(q7, h1.accept_cycle
          ) - h1.accept_cycle);
    end
    void'(check_suspend(n, h1, cut));
  endtask

  // The previous pass's first output AW shows that the output array has left
  // it. Only the seek test waits for it, so that its cut lands in pass 7 and
  // the resume skips seven passes. The cut check does not rely on the wait.
  virtual task wait_pass_start(ew_tb_cmd n, int unsigned pass);
    longint unsigned row_bytes = 64'(2 * n.dim);
    longint unsigned lo = n.o_addr + (64'(pass) - 64'd1) * 64'd8 * row_bytes;
    longint unsigned hi = lo + 64'd8 * row_bytes;
    longint unsigned begun = env.now();
    bit              seen = 1'b0;
    if (!seek_pass_wait || pass == 0) return;
    while (!seen) begin
      foreach (aw_log[i]) if (aw_log[i].addr >= lo && aw_log[i].addr < hi) seen = 1'b1;
      if (!seen && env.now() - begun > WAIT_LIMIT) begin
        $fatal(1, "test: tag %0d wrote no output of pass %0d", n.tag, pass - 1);
      end
      if (!seen) env.wait_cycles(1);
    end
    env.wait_cycles(SETTLE);
  endtask

  // Without the pass wait the output array may still be in pass 6 when the
  // high command is accepted, and the cut check must follow it there
  task t_preempt_seek(bit pass_wait);
    longint unsigned query_at;
    watch_writes();
    seek_pass_wait = pass_wait;
    env.set_latency(SEEK_LATENCY, 40);
    setup(0, 1'b0, 4, 4, 3);
    seek_round(-1, query_at);
    if (query_at == 0 || query_at > 64'(WAIT_LIMIT))
      $fatal(1, "test: the resumed query was not seen");
    foreach (SEEK_STEPS[i]) seek_round(int'(SEEK_STEPS[i]), query_at);
    check_latency("", 1'b0);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // First key read bound with append
  // ===========================================================================

  // A normal command at D = 256 and G = 8 streams with its tracker share on
  // both ports while 15 normal commands wait in the ring. A D = 256, G = 8
  // high command with append is let in, and its first key burst must issue
  // within the bound.
  task t_high_lat_append();
    ew_tb_cmd               n;
    ew_tb_cmd               h;
    int                     hold;
    int unsigned            in_flight[2];
    bit              [31:0] head;
    longint unsigned        slot;
    longint                 cycles;

    env.set_latency(200, 100);
    setup(0, 1'b0, 5, 5, 2);
    n = cmd(8, 1, 2, 320);
    env.build(n);
    queue_app(n, 1'b0);
    for (int i = 0; i < QUEUED_NORMAL + NORMAL_SLOTS - 1; i++) begin
      ew_tb_cmd x = cmd(1, 1, 0, 1 + i % 3);
      env.build(x);
      queue_app(x, 1'b0);
    end
    env.ring_doorbell();

    h = acmd(1'b0, 8, 2, 2, 40);
    build_app(h);
    slot = env.hring_base + 128 * env.htail;
    hold = env.mem.add_hold(slot, slot + 128);
    queue_app(h, 1'b1, 1'b1);
    stop_unless_built();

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
    foreach (in_flight[p]) begin
      if (in_flight[p] < 48) begin
        error($sformatf("only %0d reads in flight on port %0d, not saturated", in_flight[p], p));
      end
    end

    env.wait_all(3_000_000);
    cycles = latency_of(h);
    $display("MEASURE verif_high_lat_append_d256 %0d %0d", cycles, HIGH_BOUND);
    if (cycles < 0 || cycles > longint'(HIGH_BOUND)) begin
      error($sformatf(
            "high tag %0d first key read after %0d cycles, bound %0d", h.tag, cycles, HIGH_BOUND));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    void'(check_suspend(n, h));
    check_counts(1, 1);
    finish_app();
  endtask

endclass
