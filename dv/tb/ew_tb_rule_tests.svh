// =============================================================================
// ew_tb_rule_tests.svh
// Error detail, ring base, partition and scale line rules
// =============================================================================

class ew_tb_rule_tests extends ew_tb_meas_tests;

  localparam bit [31:0] NRING_LO_MASK = 32'hFFFF_FF80;
  localparam bit [31:0] CRING_LO_MASK = 32'hFFFF_FFE0;
  localparam int unsigned SOURCE_DELAY = 1500;
  localparam int unsigned RING_COMMANDS = 20;

  // Read stops. No page burst of an aborted command may issue later than
  // ABORT_LAG cycles after the error response. The query rows are held until
  // QUERY_HOLD cycles after it, so the staging buffer stays full and the
  // translated jobs behind it wait in the fetch engine until then.
  localparam longint unsigned ABORT_LAG = 200;
  localparam longint unsigned QUERY_HOLD = 800;
  localparam int unsigned ABORT_LEN = 640;

  bit watching;
  longint unsigned aw_cycle[longint unsigned];  // first AW handshake by address

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 5 || test_name.substr(0, 4) != "rule_") begin
      super.run(test_name);
      return;
    end
    name = test_name;
    env.csr.read(EW_CSR_BUILD, build_bits);
    fp8_built    = build_bits[0];
    append_built = build_bits[1];
    model_append = append_built || $test$plusargs("APPEND_MODEL");
    case (name)
      "rule_wrerr_mix":     t_wrerr_mix();
      "rule_wrerr_order":   t_wrerr_order();
      "rule_wrerr_outputs": t_wrerr_outputs();
      "rule_ring_base":     t_ring_base();
      "rule_part_zero":     t_part_zero();
      "rule_scale_line":    t_scale_line();
      "rule_query_tail":    t_query_tail();
      "rule_abort_scale":   t_abort_scale();
      "rule_abort_append":  t_abort_append();
      default:              $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  // The model must give the status and detail the case was built for before
  // the engine is compared with it
  function void expect_model(ew_tb_cmd c, bit [2:0] status, bit [31:0] detail);
    if (c.status() != 32'(status) || c.rec[1] != detail) begin
      $fatal(1, "test: %s gives status %0d detail %0d in the model, built for %0d detail %0d",
             c.describe(), c.status(), c.rec[1], status, detail);
    end
  endfunction

  function void err_row(ew_tb_cmd c, int unsigned row, bit [1:0] resp);
    longint unsigned a = c.o_addr + 64'(row) * 64'(2 * c.dim);
    env.mem.add_write_error(a, a + 64'(2 * c.dim), resp);
  endfunction

  function void err_cache_row(ew_tb_cmd c, bit value_side, int unsigned pos, bit [1:0] resp);
    longint unsigned a = c.cache_row(value_side, pos);
    env.mem.add_write_error(a, a + 64'(c.dim * c.elem_bytes()), resp);
  endfunction

  // Records the first AW handshake of every address until watching is cleared
  task watch_aw();
    watching = 1'b1;
    aw_cycle.delete();
    fork
      while (watching) begin
        @(posedge env.wr.vif.clk);
        if (env.wr.vif.awvalid && env.wr.vif.awready) begin
          longint unsigned a = 64'(env.wr.vif.awaddr);
          if (!aw_cycle.exists(a)) aw_cycle[a] = env.now();
        end
      end
    join_none
  endtask

  // First AW handshake at any beat of a row, 0 when none
  function longint unsigned first_row_aw(longint unsigned row, longint unsigned bytes);
    longint unsigned first = 0;
    for (longint unsigned a = row & ~64'h3F; a < row + bytes; a += 64) begin
      if (aw_cycle.exists(a) && (first == 0 || aw_cycle[a] < first)) first = aw_cycle[a];
    end
    return first;
  endfunction

  // ===========================================================================
  // Write error detail
  // ===========================================================================

  // Append rows and outputs of one command fail with different codes, so the
  // append's code is the detail whichever code each side has
  task t_wrerr_mix();
    setup();
    env.waive_accuracy("because every command ends in a write error");
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      for (int swap = 0; swap < 2; swap++) begin
        ew_tb_cmd c;
        bit [1:0] app_resp = (swap != 0) ? EW_RESP_DECERR : EW_RESP_SLVERR;
        bit [1:0] out_resp = (swap != 0) ? EW_RESP_SLVERR : EW_RESP_DECERR;

        // A key row and an output row
        c = acmd(1'(fp8), 2, 2, 1, 70 + 9 * swap);
        build_app(c);
        err_cache_row(c, 1'b0, c.len - 1, app_resp);
        err_row(c, 1, out_resp);
        queue_app(c, 1'b1, 1'b0, EW_ST_WRERR);
        expect_model(c, EW_ST_WRERR, 32'(app_resp));

        // A value row and the LSE beat, over two passes
        c = acmd(1'(fp8), 8, 2, 0, 41 + 16 * swap);
        build_app(c);
        err_cache_row(c, 1'b1, c.len - 2, app_resp);
        env.mem.add_write_error(c.lse_addr, c.lse_addr + 64, out_resp);
        queue_app(c, 1'b1, 1'b0, EW_ST_WRERR);
        expect_model(c, EW_ST_WRERR, 32'(app_resp));
        env.wait_all();
      end
    end
    finish_app();
  endtask

  // The first key row's source beats return late, so the last value row is
  // written before it. Both rows fail, and the key row's code is the detail.
  // The delay covers every source beat of the key row, because an FP8 row
  // takes both halves of its line from two source beats.
  task t_wrerr_order();
    setup();
    env.waive_accuracy("because every command ends in a write error");
    watch_aw();
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      for (int swap = 0; swap < 2; swap++) begin
        ew_tb_cmd c;
        longint unsigned key_row;
        longint unsigned value_row;
        longint unsigned key_at;
        longint unsigned value_at;
        bit [1:0] key_resp = (swap != 0) ? EW_RESP_DECERR : EW_RESP_SLVERR;
        bit [1:0] value_resp = (swap != 0) ? EW_RESP_SLVERR : EW_RESP_DECERR;

        c = acmd(1'(fp8), 2, 4, 0, 90 + 7 * fp8 + 3 * swap);
        build_app(c);
        key_row   = c.cache_row(1'b0, c.len - c.tokens);
        value_row = c.cache_row(1'b1, c.len - 1);
        err_cache_row(c, 1'b0, c.len - c.tokens, key_resp);
        err_cache_row(c, 1'b1, c.len - 1, value_resp);
        env.mem.add_read_delay(c.app_addr, c.app_addr + 64'(2 * c.dim), SOURCE_DELAY);
        queue_app(c, 1'b1, 1'b0, EW_ST_WRERR);
        expect_model(c, EW_ST_WRERR, 32'(key_resp));
        env.wait_all();

        // The case is reached only when the value row's first AW came first
        key_at   = first_row_aw(key_row, 64'(c.dim * c.elem_bytes()));
        value_at = first_row_aw(value_row, 64'(c.dim * c.elem_bytes()));
        if (key_at == 0 || value_at == 0) begin
          error($sformatf(
                "%s appended rows %h and %h were not both written", c.describe(), key_row, value_row
                ));
        end else if (value_at >= key_at) begin
          error($sformatf(
                "%s key row AW at cycle %0d before the value row's at %0d",
                c.describe(),
                key_at,
                value_at
                ));
        end else begin
          $display("test: %s value row AW at cycle %0d, key row AW at %0d", c.describe(), value_at,
                   key_at);
        end
      end
    end
    watching = 1'b0;
    env.mem.clear_hooks();
    finish_app();
  endtask

  // Output and LSE writes with two codes and no append: the first failing
  // write in issue order, rows in order and each pass's LSE after its rows
  task t_wrerr_outputs();
    ew_tb_cmd c[6];
    bit [1:0] want[6];
    setup();
    env.waive_accuracy("because every command ends in a write error");
    foreach (c[i]) begin
      c[i] = cmd(8, 2, (i < 4) ? 1 : 0, 100 + 13 * i);
      env.build(c[i]);
    end

    // Two rows of pass 0
    err_row(c[0], 2, EW_RESP_DECERR);
    err_row(c[0], 5, EW_RESP_SLVERR);
    want[0] = EW_RESP_DECERR;
    err_row(c[1], 2, EW_RESP_SLVERR);
    err_row(c[1], 5, EW_RESP_DECERR);
    want[1] = EW_RESP_SLVERR;

    // Pass 0's LSE beat before a row of pass 1
    env.mem.add_write_error(c[2].lse_addr, c[2].lse_addr + 4, EW_RESP_DECERR);
    err_row(c[2], 9, EW_RESP_SLVERR);
    want[2] = EW_RESP_DECERR;

    // Two rows of pass 1
    err_row(c[3], 15, EW_RESP_SLVERR);
    err_row(c[3], 8, EW_RESP_DECERR);
    want[3] = EW_RESP_DECERR;

    // Rows of 128 bytes, two to a 256-byte window
    err_row(c[4], 3, EW_RESP_SLVERR);
    err_row(c[4], 2, EW_RESP_DECERR);
    want[4] = EW_RESP_DECERR;

    // Pass 1's lanes only, in the beat that pass 0's LSE shares
    env.mem.add_write_error(c[5].lse_addr + 60, c[5].lse_addr + 64, EW_RESP_SLVERR);
    err_row(c[5], 12, EW_RESP_DECERR);
    want[5] = EW_RESP_SLVERR;

    foreach (c[i]) begin
      env.submit(c[i], 1'b0);
      expect_model(c[i], EW_ST_WRERR, 32'(want[i]));
    end
    env.ring_doorbell();
    env.wait_all();
    env.finish();
  endtask

  // ===========================================================================
  // Ring base registers
  // ===========================================================================

  // Bits below each base's alignment read 0 and are ignored on write, also
  // when the rings are then used
  task t_ring_base();
    bit [11:0] rings[3] = '{EW_CSR_NRING_BASE_LO, EW_CSR_HRING_BASE_LO, EW_CSR_CRING_BASE_LO};
    bit [31:0] data;
    bit [31:0] mask;
    longint unsigned bases[3];

    env.csr.stall_pct    = 30;
    env.csr.order_random = 1'b1;
    foreach (rings[r]) begin
      mask = (r == 2) ? CRING_LO_MASK : NRING_LO_MASK;
      env.csr.write(rings[r], 32'hFFFF_FFFF);
      env.csr.expect_reg(rings[r], mask);
      env.csr.write(rings[r] + 4, 32'hFFFF_FFFF);
      env.csr.read(rings[r] + 4, data);
      if (data[15:0] != 16'hFFFF) $fatal(1, "test: %h reads %h after all ones", rings[r] + 4, data);
      $display("test: %h reads %h after all ones", rings[r] + 4, data);

      // Random patterns, and the low byte alone
      for (int i = 0; i < 8; i++) begin
        bit [31:0] pattern = stim_next();
        env.csr.write(rings[r], pattern);
        env.csr.expect_reg(rings[r], pattern & mask);
      end
      env.csr.write(rings[r], 32'h0);
      env.csr.write(rings[r], 32'hFFFF_FFFF, 4'b0001);
      env.csr.expect_reg(rings[r], mask & 32'hFF);
    end
    $display("test: ring base low bits read 0 after writes of ones");

    // Rings whose base registers were written with their low bits set
    setup(10, 1'b1, 4, 4, 3);
    bases = '{env.nring_base, env.hring_base, env.cring_base};
    env.csr.write(EW_CSR_CTRL, 0);
    foreach (rings[r]) begin
      mask = (r == 2) ? CRING_LO_MASK : NRING_LO_MASK;
      env.csr.write(rings[r], bases[r][31:0] | ~mask);
      env.csr.expect_reg(rings[r], bases[r][31:0]);
    end
    env.csr.write(EW_CSR_CTRL, 1);
    for (int i = 0; i < RING_COMMANDS; i++) begin
      ew_tb_cmd c = cmd(1 + i % 8, 1 + i % 3, i % 3, 20 + 37 * i);
      env.build(c);
      env.submit(c, 1'b1, i % 5 == 4);
      if (i % 4 == 3) env.wait_all();
    end
    env.wait_all();
    env.finish();
  endtask

  // ===========================================================================
  // PART_DEFAULT of 0
  // ===========================================================================

  // Descriptors with part_pages 0 take one partition per pass. The cancelling
  // columns show a different partitioning in the output bits.
  task t_part_zero();
    ew_tb_cmd c;
    ew_tb_fp8_cmd f;
    setup();
    set_part_default(0);
    run_one(part_cmd(8, 1, 1, 300, 0));
    run_one(cancel_cmd(8, 1, 0, 5 * EW_TOKENS + 3, 0));
    run_one(cancel_cmd(4, 2, 1, 1100, 0));
    run_one(part_cmd(8, 4, 0, 400, 0));
    run_one(part_cmd(2, 1, 2, 70 * EW_TOKENS + 9, 0));
    c = part_cmd(3, 2, 0, 2400, 0);
    c.window_en = 1'b1;
    c.window    = 1200;
    run_one(c);
    f = fcmd(8, 1, 1, 500);
    f.part_pages = 0;
    run_fp8(f);

    // The descriptor field still wins
    run_one(part_cmd(2, 2, 0, 250, 3));
    finish_fp8();
  endtask

  // ===========================================================================
  // Scale entry read errors
  // ===========================================================================

  function longint unsigned scale_entry(ew_tb_fp8_cmd c, int unsigned ppage);
    return c.scale_base + (longint'(ppage) << c.scale_shift);
  endfunction

  function bit line_fetched(ew_tb_fp8_cmd c, longint unsigned line);
    for (int unsigned lp = c.first_page; lp <= c.last_page; lp++) begin
      if (scale_entry(c, c.ppage[lp]) >> 6 == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An unused entry of the table whose line holds a fetched entry, or holds
  // none, -1 when there is no such entry
  function int unused_entry(ew_tb_fp8_cmd c, bit shared);
    int unsigned pool = 2 * (c.last_page + 1) + 8;
    for (int unsigned p = 0; p < pool; p++) begin
      if (c.fetched.exists(p)) continue;
      if (line_fetched(c, scale_entry(c, p) >> 6) == shared) return int'(p);
    end
    return -1;
  endfunction

  // Errors on one 8-byte entry that no fetched page owns. The engine reads the
  // entry's whole line, so every page whose entry shares it fails.
  task t_scale_line();
    ew_tb_fp8_cmd c[5];
    bit [2:0] want[5];
    bit shared[5] = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b0};
    bit [1:0] resp[5] = '{
        EW_RESP_SLVERR,
        EW_RESP_DECERR,
        EW_RESP_SLVERR,
        EW_RESP_OKAY,
        EW_RESP_DECERR
    };
    setup();
    c[0] = fcmd(2, 1, 1, 300);
    c[1] = fcmd(8, 2, 0, 180);
    c[2] = fcmd(4, 1, 2, EW_TOKENS);
    c[3] = fcmd(4, 2, 1, 120);
    c[4] = fcmd(1, 1, 0, 9);
    foreach (c[i]) begin
      c[i].scale_shift = 3;
      c[i].build(env.mem, env.alloc);
      want[i] = (shared[i] && resp[i] != EW_RESP_OKAY) ? EW_ST_RDERR : EW_ST_OK;
      if (resp[i] != EW_RESP_OKAY) begin
        int p = unused_entry(c[i], shared[i]);
        longint unsigned a;
        if (p < 0) $fatal(1, "test: %s has no unused entry for the case", c[i].describe());
        a = scale_entry(c[i], p);
        env.mem.add_read_error(a, a + 8, resp[i]);
        $display("test: %s error on the entry of unused page %0d at %h, %s line", c[i].describe(),
                 p, a, shared[i] ? "a fetched" : "an unfetched");
      end
    end
    foreach (c[i]) begin
      queue_fp8(c[i], 1'b0, want[i]);
      expect_model(c[i], want[i], (want[i] == EW_ST_RDERR) ? 32'(resp[i]) : 0);
    end
    env.ring_doorbell();
    env.wait_all();
    finish_fp8();
  endtask

  // ===========================================================================
  // Query read beats
  // ===========================================================================

  // An error on the beat after a pass's last query row, inside the same
  // 256-byte window, belongs to no structure of the command
  task t_query_tail();
    ew_tb_cmd c[3];
    int unsigned groups[3] = '{1, 3, 5};
    setup();
    foreach (c[i]) begin
      longint unsigned a;
      c[i] = cmd(groups[i], 1, 0, 40 + i);
      env.build(c[i]);
      a = c[i].q_addr + 64'(c[i].rows * 2 * c[i].dim);
      env.mem.add_read_error(a, a + 64, EW_RESP_SLVERR);
      env.submit(c[i], 1'b0);
      expect_model(c[i], EW_ST_OK, 0);
    end
    env.ring_doorbell();
    env.wait_all();
    foreach (c[i]) begin
      foreach (env.rd[p]) begin
        foreach (env.rd[p].ar_log[j]) begin
          longint unsigned a = env.rd[p].ar_log[j].addr;
          if (a >= c[i].q_addr && a < c[i].q_addr + 64'(c[i].rows * 2 * c[i].dim)) begin
            $display("test: %s query read at %h, %0d beats, rows end at %h", c[i].describe(), a,
                     env.rd[p].ar_log[j].len + 1, c[i].q_addr + 64'(c[i].rows * 2 * c[i].dim));
          end
        end
      end
    end
    env.finish();
  endtask

  // ===========================================================================
  // Read stops after a scale read error or a failed append
  // ===========================================================================

  // First R beat in an address range after a cycle, of any response when
  // any_resp is set and of an error response otherwise, 0 when none
  function longint unsigned first_landing(longint unsigned lo, longint unsigned hi,
                                          longint unsigned after, bit any_resp);
    longint unsigned best = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        ew_tb_axi_rd::xfer_t x = env.rd[p].done_log[i];
        if ((any_resp || x.resp != EW_RESP_OKAY) && x.addr < hi
            && x.addr + 64 * (64'(x.len) + 1) > lo && x.cycle > after
            && (best == 0 || x.cycle < best)) begin
          best = x.cycle;
        end
      end
    end
    return best;
  endfunction

  // Queues a command with its query rows held, waits for the response in
  // [lo, hi) that aborts it, releases the rows QUERY_HOLD cycles later and
  // checks the command's page bursts against the error response
  task abort_case(ew_tb_cmd c, string what, bit [2:0] want, longint unsigned lo,
                  longint unsigned hi, bit any_resp);
    ew_tb_fp8_cmd    f;
    kv_ar_t          list  [$];
    int              hold;
    longint unsigned begun;
    longint unsigned failed;
    longint unsigned last = 0;
    int unsigned     after = 0;
    int unsigned     late = 0;
    hold = env.mem.add_hold(c.q_addr, c.q_addr + 64'(c.rows * 2 * c.dim));
    if ($cast(f, c)) queue_fp8(f, 1'b1, want);
    else queue_app(c, 1'b1, 1'b0, want);
    begun  = env.now();
    failed = 0;
    while (failed == 0) begin
      env.wait_cycles(4);
      failed = first_landing(lo, hi, c.accept_cycle, any_resp);
      if (env.now() - begun > WAIT_LIMIT) $fatal(1, "test: %s never failed", what);
    end
    env.wait_cycles(int'(QUERY_HOLD));
    env.mem.release_hold(hold);
    env.wait_all();
    kv_reads(c, list);
    foreach (list[i]) begin
      if (list[i].cycle > failed) after++;
      if (list[i].cycle > failed + ABORT_LAG) late++;
      if (list[i].cycle > last) last = list[i].cycle;
    end
    $display(
        "test: %s: %s answered at cycle %0d, %0d page bursts after it, the last %0d cycles after it, %0d later than %0d cycles, record status %0d detail %0d",
        c.describe(), what, failed, after, (last > failed) ? last - failed : 0, late, ABORT_LAG,
        c.status(), c.rec[1]);
    if (late != 0) begin
      error($sformatf("%s: %0d page bursts more than %0d cycles after the %s", c.describe(), late,
                      ABORT_LAG, what));
    end
  endtask

  // FP8 commands whose scale entry of a page past the inline ones fails while
  // the pages after it are translated and wait for staging space
  task t_abort_scale();
    ew_tb_fp8_cmd          c;
    longint unsigned       a;
    int unsigned           pages[3] = '{6, 5, 4};
    bit              [1:0] resp [3] = '{EW_RESP_SLVERR, EW_RESP_DECERR, EW_RESP_SLVERR};
    env.set_latency(200, 100);
    setup(0, 1'b0);
    env.waive_accuracy("because every command ends in a read error");
    foreach (pages[i]) begin
      c = fcmd(8, 1, i, ABORT_LEN);
      c.scale_shift = 6;
      c.build(env.mem, env.alloc);
      a = scale_entry(c, c.ppage[pages[i]]);
      env.mem.add_read_error(a, a + 8, resp[i]);
      abort_case(c, $sformatf("scale entry of page %0d", pages[i]), EW_ST_RDERR, a, a + 64, 1'b0);
      expect_model(c, EW_ST_RDERR, 32'(resp[i]));
    end
    end_test();
  endtask

  // Appends whose tail page faults, whose tail page's block-table line fails
  // or whose source beat fails, while the context's pages are translated and
  // wait for staging space
  task t_abort_append();
    ew_tb_cmd        c;
    longint unsigned line;
    longint unsigned beat;
    int unsigned     tail = (ABORT_LEN - 1) / EW_TOKENS;
    env.set_latency(200, 100);
    setup(0, 1'b0);
    env.waive_accuracy("because every command ends in an error");
    stop_unless_built();
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      // All-ones entry of the tail page, found when its line is read
      c = acmd(1'(fp8), 8, 1, 1 - fp8, ABORT_LEN);
      c.fault_lpage = int'(tail);
      c.app_no_write = 1'b1;
      if (fp8 != 0) pow2_inverse(c, -2, 3);
      build_app(c);
      line = (c.bt_base + 64'(4 * tail)) & ~64'h3F;
      abort_case(c, "tail page translation", EW_ST_PAGEFAULT, line, line + 64, 1'b1);
      expect_model(c, EW_ST_PAGEFAULT, tail);

      // Error response on the tail page's line
      c = acmd(1'(fp8), 4, 2, fp8, ABORT_LEN);
      c.app_no_write = 1'b1;
      if (fp8 != 0) pow2_inverse(c, -2, 3);
      build_app(c);
      line = (c.bt_base + 64'(4 * tail)) & ~64'h3F;
      env.mem.add_read_error(line, line + 64, EW_RESP_DECERR);
      abort_case(c, "tail page's line", EW_ST_RDERR, line, line + 64, 1'b0);
      expect_model(c, EW_ST_RDERR, 32'(EW_RESP_DECERR));

      // Error response on a source beat of the first value row
      c = acmd(1'(fp8), 8, 1, 1, ABORT_LEN);
      c.app_skip_rows = 1'b1;
      if (fp8 != 0) pow2_inverse(c, -2, 3);
      build_app(c);
      beat = c.app_addr + 64'(2 * c.dim);
      env.mem.add_read_error(beat, beat + 64, EW_RESP_SLVERR);
      abort_case(c, "source read", EW_ST_RDERR, c.app_addr, c.app_addr + c.source_bytes(), 1'b0);
      expect_model(c, EW_ST_RDERR, 32'(EW_RESP_SLVERR));
    end
    finish_app();
  endtask

endclass
