// =============================================================================
// ew_tb_ver_tests.svh
// Queue fill, ordering rule and reset tests
// =============================================================================

class ew_tb_ver_tests extends ew_tb_verif_tests;

  // Record FIFO of the fetch planner
  localparam int unsigned RECORD_LEN = 1280;
  localparam int unsigned RECORD_FILL = 1500;
  localparam int unsigned RECORD_HOLD = 600;

  // Append failing while its command is suspended
  localparam int unsigned SUSPEND_STREAM = 600;
  localparam int unsigned SUSPEND_RELEASE = 200;

  // Reused block table, 17 pages so that the walker reads two lines
  localparam int unsigned REUSE_LEN = 260;

  // Failed command when a high command arrives
  localparam int unsigned FAILED_WAIT = 300;
  localparam int unsigned FAILED_PAGE = 2;

  // Value error on the cut page
  localparam int unsigned CUT_ERROR_PAGE = 4;
  localparam int unsigned CUT_ERROR_BURST = 2;

  // Reset with the append store and the first-key buffer loaded
  localparam int unsigned RESET_LEN = 640;
  localparam int unsigned RESET_SHORT = 32;
  localparam int unsigned RESET_SETTLE = 50;

  typedef ew_tb_axi_rd::xfer_t xfer_t;

  typedef struct {
    longint unsigned addr;
    line_t           data;
    strb_t           strb;
  } beat_t;

  // W beats paired with their AW, kept for the watched ranges
  beat_t           beat_log  [$];
  longint unsigned watch_lo  [$];
  longint unsigned watch_hi  [$];
  aw_pending_t     aw_queue  [$];
  line_t           data_queue[$];
  strb_t           strb_queue[$];
  bit              beat_watching;

  // B handshakes with the address of their burst, in AW order
  longint unsigned b_order  [$];
  aw_event_t       b_log    [$];
  bit              b_watching;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 4 || test_name.substr(0, 3) != "ver_") begin
      super.run(test_name);
      return;
    end
    open_test(test_name);
    case (name)
      "ver_fetch_records":     t_fetch_records_cut();
      "ver_ring_order":        t_ring_order();
      "ver_same_bytes":        t_same_bytes();
      "ver_table_reuse":       t_table_reuse();
      "ver_append_suspended":  t_append_suspended();
      "ver_append_order":      t_append_order();
      "ver_failed_high":       t_failed_high();
      "ver_cut_error_stop":    t_cut_error_stop();
      "ver_reset_held":        t_reset_held();
      default:                 $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Write beats
  // ===========================================================================

  function bit watched(longint unsigned addr);
    foreach (watch_lo[i]) if (addr >= watch_lo[i] && addr < watch_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  task watch_beats();
    if (beat_watching) return;
    beat_watching = 1'b1;
    fork
      forever begin
        @(posedge env.wr.vif.clk);
        if (env.wr.vif.rst_n && env.wr.vif.awvalid && env.wr.vif.awready) begin
          aw_queue.push_back('{addr: 64'(env.wr.vif.awaddr), len: 32'(env.wr.vif.awlen)});
        end
        if (env.wr.vif.rst_n && env.wr.vif.wvalid && env.wr.vif.wready) begin
          data_queue.push_back(env.wr.vif.wdata);
          strb_queue.push_back(env.wr.vif.wstrb);
        end
        while (aw_queue.size() > 0 && data_queue.size() > aw_queue[0].len) begin
          aw_pending_t a = aw_queue.pop_front();
          for (int unsigned i = 0; i <= a.len; i++) begin
            beat_t b;
            b.addr = a.addr + 64 * i;
            b.data = data_queue.pop_front();
            b.strb = strb_queue.pop_front();
            if (watched(b.addr)) beat_log.push_back(b);
          end
        end
      end
    join_none
  endtask

  // Model image of a byte range, one entry per line
  function void model_lines(longint unsigned lo, longint unsigned hi,
                            ref line_t image[longint unsigned]);
    for (longint unsigned a = lo & ~64'h3F; a < hi; a += 64) begin
      line_t line;
      tb_model_read_line(a, line);
      image[a] = line;
    end
  endfunction

  // ===========================================================================
  // Fetch planner record FIFO
  // ===========================================================================

  // An 80-page FP8 command at D = 64 fills every staging page record while
  // its scale table is held, because a record is not reused before its scale
  // read returns. A high command then cuts it before any page is
  // accumulated, so its pages go stale and free their units at once while the
  // records stay taken. The high command's jobs find units but no record, so
  // the planner's records wait in its FIFO.
  task record_case(int unsigned dcode_high);
    ew_tb_fp8_cmd    f;
    ew_tb_cmd        h;
    int              hold;
    longint unsigned span;
    stats_t          start_stats;
    stats_t          end_stats;
    snapshot(1'b0, start_stats);
    f = fcmd(8, 1, 0, RECORD_LEN);
    f.scale_shift = 9;
    f.build(env.mem, env.alloc);
    span = (2 * (64'(f.last_page) + 1) + 8) << f.scale_shift;
    hold = env.mem.add_hold(f.scale_base, f.scale_base + span);
    queue_fp8(f);
    normals.push_back(f);
    wait_ar(f.key_block(f.first_page), 0, "first key burst");
    env.wait_cycles(RECORD_FILL);

    h = make(1'b0, 8, 1, dcode_high, 400);
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    while (!h.accepted) env.wait_cycles(1);
    env.wait_cycles(RECORD_HOLD);
    $display("test: %s scale table held for %0d cycles, high tag %0d accepted at cycle %0d",
             f.describe(), env.now() - f.accept_cycle, h.tag, h.accept_cycle);
    env.mem.release_hold(hold);
    env.wait_all();

    // Nothing of the task was accumulated, so it starts again at its first page
    void'(check_suspend(f, h, -1));
    snapshot(1'b0, end_stats);
    if (end_stats[EW_STAT_PREEMPT] - start_stats[EW_STAT_PREEMPT] != 1 ||
        end_stats[EW_STAT_RESUME] - start_stats[EW_STAT_RESUME] != 1) begin
      error($sformatf("%0d suspends and %0d resumes, expected one each",
                      end_stats[EW_STAT_PREEMPT] - start_stats[EW_STAT_PREEMPT],
                      end_stats[EW_STAT_RESUME] - start_stats[EW_STAT_RESUME]));
    end
  endtask

  task t_fetch_records_cut();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    record_case(0);
    record_case(1);
    end_test();
  endtask

  // ===========================================================================
  // Both command rings hold descriptors
  // ===========================================================================

  // Descriptor reads of one ring after a cycle, in AR order
  function void ring_reads(longint unsigned base, int unsigned entries, longint unsigned after,
                           ref xfer_t list[$]);
    list.delete();
    foreach (env.rd[p]) begin
      foreach (env.rd[p].ar_log[i]) begin
        xfer_t x = env.rd[p].ar_log[i];
        if (x.cycle >= after && x.addr >= base && x.addr < base + 128 * entries) list.push_back(x);
      end
    end
    list.sort() with (item.cycle);
  endfunction

  // Cycle of the last beat of the descriptor read at an address, 0 when none
  function longint unsigned ring_landed(longint unsigned addr, longint unsigned after);
    foreach (env.rd[p]) begin
      foreach (env.rd[p].done_log[i]) begin
        if (env.rd[p].done_log[i].addr == addr && env.rd[p].done_log[i].cycle >= after) begin
          return env.rd[p].done_log[i].cycle;
        end
      end
    end
    return 0;
  endfunction

  // Reads of one ring go in ring order, one at a time
  function void check_ring(string what, xfer_t list[$], longint unsigned base,
                           int unsigned count, longint unsigned after);
    if (list.size() != count) begin
      error($sformatf("%s ring: %0d descriptor reads, expected %0d", what, list.size(), count));
      return;
    end
    foreach (list[i]) begin
      if (list[i].addr != base + 128 * i) begin
        error($sformatf("%s ring: read %0d at %h, expected entry %0d", what, i, list[i].addr, i));
      end
      if (i > 0 && list[i].cycle <= ring_landed(list[i-1].addr, after)) begin
        error($sformatf("%s ring: entry %0d read at cycle %0d before entry %0d landed at %0d", what,
                        i, list[i].cycle, i - 1, ring_landed(list[i-1].addr, after)));
      end
    end
  endfunction

  // Three normal and two high descriptors wait while CTRL.enable is clear.
  // Once it is set, the first descriptor read is of the high ring, each ring
  // is read in order with one read in flight, and the second high descriptor
  // is read before the third normal one, which would otherwise take the last
  // free command slot.
  task ring_round(int unsigned dcode);
    ew_tb_cmd            n     [3];
    ew_tb_cmd            h     [2];
    xfer_t               nlist [$];
    xfer_t               hlist [$];
    longint unsigned     nbase = env.nring_base + 128 * env.ntail;
    longint unsigned     hbase = env.hring_base + 128 * env.htail;
    longint unsigned     enabled;

    env.csr.write(EW_CSR_CTRL, 0);
    foreach (n[i]) begin
      n[i] = make(1'b0, 2 + i, 1, dcode, 150 + 40 * i);
      submit_normal(n[i]);
    end
    foreach (h[i]) begin
      h[i] = make(1'b0, 4, 1, dcode, 60 + 30 * i);
      env.submit(h[i], 1'b1, 1'b1);
      highs.push_back(h[i]);
    end
    env.wait_cycles(50);
    if (env.rd[0].outstanding() + env.rd[1].outstanding() != 0) begin
      error("descriptors read while CTRL.enable is clear");
    end
    enabled = env.now();
    env.csr.write(EW_CSR_CTRL, 1);
    env.wait_all();

    ring_reads(env.nring_base, 1 << env.nring_log2, enabled, nlist);
    ring_reads(env.hring_base, 1 << env.hring_log2, enabled, hlist);
    check_ring("normal", nlist, nbase, 3, enabled);
    check_ring("high", hlist, hbase, 2, enabled);
    if (nlist.size() == 3 && hlist.size() == 2) begin
      $display("test: D %0d descriptor reads: high %0d %0d, normal %0d %0d %0d", 64 << dcode,
               hlist[0].cycle - enabled, hlist[1].cycle - enabled, nlist[0].cycle - enabled,
               nlist[1].cycle - enabled, nlist[2].cycle - enabled);
      if (nlist[0].cycle < hlist[0].cycle) begin
        error($sformatf("normal descriptor read at cycle %0d before the high one at %0d",
                        nlist[0].cycle, hlist[0].cycle));
      end
      if (nlist[2].cycle < hlist[1].cycle) begin
        error($sformatf("third normal descriptor read at cycle %0d before the second high one at %0d",
                        nlist[2].cycle, hlist[1].cycle));
      end
    end
  endtask

  task t_ring_order();
    env.set_latency(200, 100);
    setup(10, 1'b1, 4, 4, 2);
    ring_round(1);
    ring_round(0);
    end_test();
  endtask

  // ===========================================================================
  // Two commands write the same bytes
  // ===========================================================================

  // The second command's outputs and LSE go to the first one's addresses.
  // Every byte they share must be written exactly twice, first with the first
  // command's model value and then with the second's. The scoreboard compares
  // the second command's record with memory, and the first one's outputs are
  // taken from the bus.
  task same_round(int unsigned groups, int unsigned tokens, int unsigned dcode, int unsigned len1,
                  int unsigned len2);
    ew_tb_cmd                     c1;
    ew_tb_cmd                     c2;
    line_t                        want1 [longint unsigned];
    line_t                        want2 [longint unsigned];
    bit               [7:0]       seen  [longint unsigned][$];
    longint unsigned              out_hi;
    longint unsigned              lse_hi;
    int unsigned                  bad = 0;
    int unsigned                  bytes = 0;

    c1 = make(1'b0, groups, tokens, dcode, len1);
    c2 = make(1'b0, groups, tokens, dcode, len2);
    c2.o_addr   = c1.o_addr;
    c2.lse_addr = c1.lse_addr;
    c2.set_addr(EW_DW_OADDR, c2.o_addr);
    c2.set_addr(EW_DW_LSEADDR, c2.lse_addr);
    out_hi = c1.o_addr + 64'(c1.rows * 2 * c1.dim);
    lse_hi = c1.lse_addr + 64'(4 * c1.rows);

    beat_log.delete();
    watch_lo = '{c1.o_addr, c1.lse_addr};
    watch_hi = '{out_hi, lse_hi};
    submit_normal(c1, 1'b0);
    model_lines(c1.o_addr, out_hi, want1);
    model_lines(c1.lse_addr, lse_hi, want1);
    submit_normal(c2, 1'b0);
    model_lines(c1.o_addr, out_hi, want2);
    model_lines(c1.lse_addr, lse_hi, want2);
    c1.out_span       = 0;
    c1.lse_span       = 0;
    c1.check_accuracy = 1'b0;
    env.ring_doorbell();
    env.wait_all();

    foreach (beat_log[i]) begin
      for (int b = 0; b < 64; b++) begin
        longint unsigned a = beat_log[i].addr + 64'(b);
        if (!beat_log[i].strb[b]) continue;
        if ((a >= c1.o_addr && a < out_hi) || (a >= c1.lse_addr && a < lse_hi)) begin
          seen[a].push_back(beat_log[i].data[8*b+:8]);
        end
      end
    end
    for (longint unsigned a = c1.o_addr; a < out_hi; a++) check_byte(a, want1, want2, seen, bad);
    for (longint unsigned a = c1.lse_addr; a < lse_hi; a++) check_byte(a, want1, want2, seen, bad);
    bytes = 32'(out_hi - c1.o_addr + lse_hi - c1.lse_addr);
    $display("test: tags %0d and %0d share %0d output and LSE bytes, %0d out of order or wrong",
             c1.tag, c2.tag, bytes, bad);
    if (bad != 0) error($sformatf("tags %0d and %0d: %0d shared bytes wrong", c1.tag, c2.tag, bad));
  endtask

  function void check_byte(longint unsigned a, ref line_t want1[longint unsigned],
                           ref line_t want2[longint unsigned],
                           ref bit [7:0] seen[longint unsigned][$], ref int unsigned bad);
    longint unsigned line = a & ~64'h3F;
    bit [7:0] first = want1[line][8*a[5:0]+:8];
    bit [7:0] second = want2[line][8*a[5:0]+:8];
    if (!seen.exists(a) || seen[a].size() != 2 || seen[a][0] != first || seen[a][1] != second) begin
      if (bad < 4) begin
        string got = "";
        if (seen.exists(a)) foreach (seen[a][i]) got = {got, $sformatf(" %h", seen[a][i])};
        $display("ERROR test: byte %h written%s, expected %h then %h", a, got, first, second);
      end
      bad++;
    end
  endfunction

  task t_same_bytes();
    setup();
    watch_beats();
    same_round(8, 2, 1, 300, 40);
    same_round(4, 1, 0, 500, 17);
    same_round(3, 3, 2, 33, 120);
    end_test();
  endtask

  // ===========================================================================
  // Block table reused by the next command
  // ===========================================================================

  // The second command reads the first one's table, which software rewrites
  // after the first record. Pages past the inline ones come from lines the
  // walker read for the first command, so a line kept from it would fetch the
  // wrong pages.
  task table_round(int unsigned dcode, bit high);
    ew_tb_cmd    c1 = make(1'b0, 4, 1, dcode, REUSE_LEN);
    ew_tb_cmd    c2 = make(1'b0, 2, 2, dcode, REUSE_LEN);
    int unsigned moved = 0;
    submit_normal(c1);
    env.wait_all();
    for (int unsigned lp = c2.first_page; lp <= c2.last_page; lp++) begin
      env.mem.put32(c1.bt_base + 4 * lp, c2.ppage[lp]);
      if (c2.ppage[lp] != c1.ppage[lp]) moved++;
    end
    env.mem.fill(c2.bt_base, round_up(4 * (64'(c2.last_page) + 1), 64), 32'hFFFF_FFFF);
    c2.bt_base = c1.bt_base;
    c2.set_addr(EW_DW_BT, c2.bt_base);
    if (high) begin
      env.submit(c2, 1'b1, 1'b1);
      highs.push_back(c2);
    end else begin
      submit_normal(c2);
    end
    env.wait_all();
    $display("test: table at %h reused by tag %0d, %0d of %0d entries changed", c1.bt_base, c2.tag,
             moved, c2.last_page + 1);
  endtask

  task t_table_reuse();
    setup(10, 1'b1, 4, 4, 2);
    table_round(0, 1'b0);
    table_round(1, 1'b0);
    table_round(1, 1'b1);
    end_test();
  endtask

  // ===========================================================================
  // Append failing while its command is suspended
  // ===========================================================================

  // A normal command's append source is held with an error response on one
  // beat. A high command cuts the command while it streams, and the source is
  // then released, so the append fails while the command is suspended. The
  // resumed command reads no page and writes no output or LSE, and its record
  // carries the append's read error.
  task suspended_round(bit fp8, int unsigned dcode, bit last_beat, bit [1:0] resp);
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    int              hold;
    longint unsigned beat;
    longint unsigned from;
    kv_ar_t          list [$];
    int unsigned     late = 0;
    int unsigned     writes;
    stats_t          start_stats;
    stats_t          end_stats;

    snapshot(1'b0, start_stats);
    n = acmd(fp8, 8, 2, dcode, 640);
    n.app_skip_rows = 1'b1;
    build_app(n);
    beat = last_beat ? n.source_bytes() - 64 : 0;
    env.mem.add_read_error(n.app_addr + beat, n.app_addr + beat + 64, resp);
    hold = env.mem.add_hold(n.app_addr, n.app_addr + n.source_bytes());
    queue_app(n, 1'b1, 1'b0, EW_ST_RDERR);
    stop_unless_built();
    if (n.rec[1] != 32'(resp)) begin
      error($sformatf("%s: the model gives detail %0d, response %0d", n.describe(), n.rec[1], resp
            ));
    end
    wait_streaming(n, SUSPEND_STREAM);
    h = make(1'b0, 8, 1, 1, 400);
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    while (!h.accepted) env.wait_cycles(1);
    env.wait_cycles(SUSPEND_RELEASE);
    env.mem.release_hold(hold);
    env.wait_all();

    from = h.accept_cycle + CUT_SLACK;
    kv_reads(n, list);
    foreach (list[i]) if (list[i].cycle > from) late++;
    writes = writes_in(n.o_addr, n.o_addr + n.out_span) +
        writes_in(n.lse_addr & ~64'h3F, n.lse_addr + n.lse_span);
    snapshot(1'b0, end_stats);
    $display(
        "test: %s append released %0d cycles after high tag %0d, %0d page bursts after the cut, %0d output writes, %0d suspends, %0d resumes",
        n.describe(), SUSPEND_RELEASE, h.tag, late, writes,
        end_stats[EW_STAT_PREEMPT] - start_stats[EW_STAT_PREEMPT],
        end_stats[EW_STAT_RESUME] - start_stats[EW_STAT_RESUME]);
    if (late != 0) error($sformatf("%s: %0d page bursts after the cut", n.describe(), late));
    if (writes != 0) error($sformatf("%s: %0d output or LSE writes", n.describe(), writes));
    if (end_stats[EW_STAT_PREEMPT] - start_stats[EW_STAT_PREEMPT] != 1 ||
        end_stats[EW_STAT_RESUME] - start_stats[EW_STAT_RESUME] != 1) begin
      error($sformatf("%s: %0d suspends and %0d resumes, expected one each", n.describe(),
                      end_stats[EW_STAT_PREEMPT] - start_stats[EW_STAT_PREEMPT],
                      end_stats[EW_STAT_RESUME] - start_stats[EW_STAT_RESUME]));
    end
  endtask

  task t_append_suspended();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_writes();
    suspended_round(1'b0, 1, 1'b0, EW_RESP_SLVERR);
    suspended_round(1'b1, 0, 1'b1, EW_RESP_DECERR);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    finish_app();
  endtask

  // ===========================================================================
  // Two append commands of one class
  // ===========================================================================

  task watch_b();
    if (b_watching) return;
    b_watching = 1'b1;
    fork
      forever begin
        @(posedge env.wr.vif.clk);
        if (env.wr.vif.rst_n && env.wr.vif.bvalid && env.wr.vif.bready) begin
          b_log.push_back('{cycle: env.wr.vif.cycle, addr: b_order.pop_front()});
        end
        if (env.wr.vif.rst_n && env.wr.vif.awvalid && env.wr.vif.awready) begin
          b_order.push_back(64'(env.wr.vif.awaddr));
        end
      end
    join_none
  endtask

  // Last B of a command's output, LSE and appended row writes
  function longint unsigned last_b(ew_tb_cmd c);
    longint unsigned last = 0;
    foreach (b_log[i]) begin
      longint unsigned a = b_log[i].addr;
      if ((a >= c.o_addr && a < c.o_addr + c.out_span) ||
          (a >= (c.lse_addr & ~64'h3F) && a < c.lse_addr + c.lse_span) ||
          c.append_row_byte(a) || c.append_row_byte(a + 32)) begin
        if (b_log[i].cycle > last) last = b_log[i].cycle;
      end
    end
    return last;
  endfunction

  // First source read of an append command, 0 when none
  function longint unsigned first_source_ar(ew_tb_cmd c);
    longint unsigned first = 0;
    foreach (env.rd[p]) begin
      foreach (env.rd[p].ar_log[i]) begin
        longint unsigned a = env.rd[p].ar_log[i].addr;
        if (a >= c.app_addr && a < c.app_addr + c.source_bytes() &&
            (first == 0 || env.rd[p].ar_log[i].cycle < first)) begin
          first = env.rd[p].ar_log[i].cycle;
        end
      end
    end
    return first;
  endfunction

  // Three append commands of one class in one doorbell. Each one's first
  // source read must follow the last B of the one before, since that
  // command's record is queued only after its last B.
  task order_round(bit high);
    ew_tb_cmd c[3];
    foreach (c[i]) begin
      c[i] = acmd(1'(i == 1), 2 + i, 8 - 2 * i, i, 24 + 37 * i);
      build_app(c[i]);
      queue_app(c[i], 1'b0, high);
    end
    env.ring_doorbell(high);
    env.wait_all();
    for (int i = 1; i < 3; i++) begin
      longint unsigned done = last_b(c[i-1]);
      longint unsigned start = first_source_ar(c[i]);
      $display("test: %s class, tag %0d last B at cycle %0d, tag %0d first source read at %0d",
               high ? "high" : "normal", c[i-1].tag, done, c[i].tag, start);
      if (done == 0 || start == 0) begin
        error($sformatf("tag %0d or %0d shows no write or no source read", c[i-1].tag, c[i].tag));
      end else if (start <= done) begin
        error($sformatf("tag %0d read its source at cycle %0d, before the last B of tag %0d at %0d",
                        c[i].tag, start, c[i-1].tag, done));
      end
    end
  endtask

  task t_append_order();
    setup(10, 1'b1, 4, 4, 3);
    watch_b();
    order_round(1'b0);
    order_round(1'b1);
    finish_app();
  endtask

  // ===========================================================================
  // High command while a command has failed
  // ===========================================================================

  // A normal command fails at a page while the values of an earlier page are
  // held, so it is still in flight when a high command arrives. It is not
  // suspended and reads no page after the high command's acceptance.
  task failed_round(bit fault);
    ew_tb_cmd        n;
    ew_tb_cmd        h;
    int              hold;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned failed;
    longint unsigned held;
    kv_ar_t          list        [$];
    int unsigned     late = 0;
    stats_t          start_stats;
    stats_t          end_stats;

    snapshot(1'b0, start_stats);
    n = cmd(8, 1, 1, 640);
    if (fault) n.fault_lpage = 6;
    env.build(n);
    if (fault) begin
      lo = n.bt_base;
      hi = n.bt_base + 64;
    end else begin
      lo = n.key_block(5);
      hi = lo + 256;
      env.mem.add_read_error(lo, hi, EW_RESP_SLVERR);
    end
    held = n.value_block(FAILED_PAGE);
    hold = env.mem.add_hold(held, held + 64'(n.block_bytes));
    submit_normal(n);
    if (fault) begin
      wait_landed(lo, hi, 1, "block-table line");
      failed = env.now();
    end else begin
      wait_error(n, lo, hi, "key burst of page 5", failed);
    end
    env.wait_cycles(FAILED_WAIT);

    h = make(1'b0, 4, 1, 1, 200);
    env.submit(h, 1'b1, 1'b1);
    highs.push_back(h);
    while (!h.accepted) env.wait_cycles(1);
    env.wait_cycles(FAILED_WAIT);
    if (n.record_aw_cycle != 0) error($sformatf("tag %0d completed before the release", n.tag));
    env.mem.release_hold(hold);
    env.wait_all();

    kv_reads(n, list);
    foreach (list[i]) if (list[i].cycle > h.accept_cycle) late++;
    snapshot(1'b0, end_stats);
    $display(
        "test: %s %s at cycle %0d, high tag %0d accepted at %0d, %0d page bursts after it, status %0d detail %0d",
        n.describe(), fault ? "page fault" : "read error", failed, h.tag, h.accept_cycle, late,
        n.status(), n.rec[1]);
    if (n.status() != (fault ? 32'(EW_ST_PAGEFAULT) : 32'(EW_ST_RDERR))) begin
      error($sformatf("%s: the model gives status %0d", n.describe(), n.status()));
    end
    if (late != 0) begin
      error($sformatf("%s: %0d page bursts after the high acceptance", n.describe(), late));
    end
    if (end_stats[EW_STAT_PREEMPT] != start_stats[EW_STAT_PREEMPT] ||
        end_stats[EW_STAT_RESUME] != start_stats[EW_STAT_RESUME]) begin
      error($sformatf("%s: failed command suspended %0d times, resumed %0d times", n.describe(),
                      end_stats[EW_STAT_PREEMPT] - start_stats[EW_STAT_PREEMPT],
                      end_stats[EW_STAT_RESUME] - start_stats[EW_STAT_RESUME]));
    end
  endtask

  task t_failed_high();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    failed_round(1'b0);
    failed_round(1'b1);
    end_test();
  endtask


  // ===========================================================================
  // Error on a page up to the suspend point
  // ===========================================================================

  // Value bursts of page 4 from burst 2 on are held, and burst 2 answers
  // SLVERR. A high command is let in once the earlier value bursts and the
  // next page's keys have landed, and the values are released after it, so
  // the error lands on the cut page after the cut is fixed. The resumed task
  // reads no page and writes nothing. Where the cut lies before page 4, the
  // task reads page 4 again, and only the record is checked.
  task cut_error_round(int unsigned dcode);
    ew_tb_cmd        n = make(1'b0, 8, 1, dcode, 400);
    ew_tb_cmd        h = make(1'b0, 4, 1, 1, 200);
    int              cut;
    longint unsigned bad = n.value_block(CUT_ERROR_PAGE) + 256 * CUT_ERROR_BURST;
    kv_ar_t          list [$];
    kv_ar_t          late [$];
    int unsigned     writes;
    env.mem.add_read_error(bad, bad + 256, EW_RESP_SLVERR);
    preempt_at(n, h, CUT_ERROR_PAGE, CUT_ERROR_BURST, 0, 1'b1, cut);
    env.wait_all();

    kv_reads(n, list);
    foreach (list[i]) if (list[i].cycle > h.accept_cycle + CUT_SLACK) late.push_back(list[i]);
    writes = writes_in(n.o_addr, n.o_addr + n.out_span) +
        writes_in(n.lse_addr & ~64'h3F, n.lse_addr + n.lse_span);
    $display("test: %s value error on page %0d, cut request at %0d, %0d page bursts after the cut, %0d output writes",
             n.describe(), CUT_ERROR_PAGE, cut, late.size(), writes);
    if (n.status() != 32'(EW_ST_RDERR) || n.rec[1] != 32'(EW_RESP_SLVERR)) begin
      error($sformatf("%s: the model gives status %0d detail %0d", n.describe(), n.status(),
                      n.rec[1]));
    end
    if (writes != 0) error($sformatf("%s: %0d output or LSE writes", n.describe(), writes));
    if (late.size() != 0 && late[0].key && late[0].page <= int'(CUT_ERROR_PAGE)) begin
      $display("test: tag %0d resumed at page %0d, so its cut lay before page %0d", n.tag,
               late[0].page, CUT_ERROR_PAGE);
      lagged++;
    end else if (late.size() != 0) begin
      error($sformatf("%s: resumed at page %0d after an error up to its cut", n.describe(),
                      late[0].page));
    end
  endtask

  task t_cut_error_stop();
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    watch_writes();
    cut_error_round(1);
    cut_error_round(2);
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    end_test();
  endtask

  // ===========================================================================
  // Reset with the append store and the first-key buffer loaded
  // ===========================================================================

  function void fresh(ew_tb_cmd c);
    c.accepted        = 1'b0;
    c.key_seen        = 1'b0;
    c.accept_cycle    = 0;
    c.first_key_cycle = 0;
    c.record_aw_cycle = 0;
    c.app_last_aw     = 0;
  endfunction

  // A normal command with append streams with its source landed and a second
  // append command of its class queued for the store. Two high commands in
  // one doorbell cut it, and the second one's first key burst lands while its
  // first job waits behind the first one's pages. The reset comes then, and a
  // CSR read is presented in the first cycle after it. The same four
  // descriptors are then sent again in the same order, so they take the same
  // command slots, with a new append source and new keys in the second high
  // command's first key burst. Rows or keys kept from before the reset would
  // differ from the model.
  task t_reset_held();
    ew_tb_cmd        n1;
    ew_tb_cmd        n2;
    ew_tb_cmd        h1;
    ew_tb_cmd        h2;
    ew_tb_cmd        all  [4];
    bit       [31:0] id;
    longint unsigned first_key;

    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    n1 = acmd(1'b0, 8, 1, 1, RESET_LEN);
    n2 = acmd(1'b0, 2, 2, 1, 100);
    build_app(n1);
    build_app(n2);
    h1 = make(1'b0, 8, 1, 1, RESET_LEN);
    h2 = make(1'b0, 8, 1, 1, RESET_SHORT);
    all = '{n1, n2, h1, h2};
    if (!append_built) begin
      queue_app(n1);
      queue_app(n2);
      stop_unless_built();
    end

    env.submit(n1, 1'b0);
    env.submit(n2, 1'b0);
    env.ring_doorbell();
    wait_streaming(n1, 300);
    wait_landed(n1.app_addr, n1.app_addr + n1.source_bytes(), 1, "append source");
    env.submit(h1, 1'b0, 1'b1);
    env.submit(h2, 1'b0, 1'b1);
    env.ring_doorbell(1'b1);
    first_key = h2.key_block(h2.first_page);
    wait_landed(first_key, first_key + 256, 1, "first key burst of the second high command");
    env.wait_cycles(RESET_SETTLE);
    if (env.sb.outstanding() != 4 || h2.record_aw_cycle != 0) begin
      error($sformatf("%0d commands in flight at the reset, expected 4", env.sb.outstanding()));
    end
    $display("test: reset at cycle %0d with %0d reads and %0d writes in flight", env.now(),
             env.rd[0].outstanding() + env.rd[1].outstanding(), env.wr.outstanding());

    env.reset_dut(6);
    env.csr.read(EW_CSR_ID, id);
    if (id != EW_ID_VALUE) error($sformatf("ID read in the first cycle after reset gives %h", id));
    env.csr.expect_reg(EW_CSR_STATUS, 0);
    env.csr.expect_reg(EW_CSR_CRING_TAIL, 0);
    env.csr.expect_reg(EW_CSR_STAT_DONE, 0);
    highs.delete();
    normals.delete();

    // New source rows and new first keys
    for (longint unsigned a = 0; a < n1.source_bytes(); a += 64) begin
      n1.put_data_line(env.mem, n1.app_addr + a, 1'b0, n1.app_emin, n1.app_emax, 1'b0);
    end
    for (int unsigned l = 0; l < h2.block_bytes / 64; l++) begin
      h2.put_data_line(env.mem, first_key + 64 * l, 1'b0, h2.k_emin, h2.k_emax, 1'b0);
    end
    foreach (all[i]) fresh(all[i]);

    env.init_rings(4, 4, 2);
    queue_app(n1, 1'b0);
    queue_app(n2, 1'b0);
    env.ring_doorbell();
    wait_streaming(n1, 300);
    env.submit(h1, 1'b0, 1'b1);
    env.submit(h2, 1'b0, 1'b1);
    highs.push_back(h1);
    highs.push_back(h2);
    env.ring_doorbell(1'b1);
    env.wait_all();
    finish_app();
  endtask

endclass
