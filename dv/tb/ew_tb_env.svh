// =============================================================================
// ew_tb_env.svh
// Memory model, CSR driver and ring management
// =============================================================================

class ew_tb_env;

  virtual ew_tb_axil_if csr_vif;

  ew_tb_mem mem;
  ew_tb_alloc alloc;
  ew_tb_scoreboard sb;
  ew_tb_axi_rd rd[2];
  ew_tb_axi_wr wr;
  ew_tb_jitter jitter[3];  // read port 0, read port 1, write port
  ew_tb_axil_drv csr;

  // Software view of the rings
  longint unsigned nring_base;
  int unsigned nring_log2;
  int unsigned ntail;
  int unsigned nhead;
  longint unsigned hring_base;
  int unsigned hring_log2;
  int unsigned htail;
  int unsigned hhead;
  longint unsigned cring_base;
  int unsigned cring_log2;
  int unsigned chead;

  // Service knobs
  bit use_irq = 1'b1;
  int unsigned poll_interval = 200;
  int unsigned service_delay = 0;  // cycles software waits before reading records
  bit [15:0] next_tag = 16'h100;
  string dump_path;
  bit dumping;
  string accuracy_waiver;  // why no command of the test suits the float64 check
  // Set by the top and read by the tests through the handle
  // verilator lint_off UNUSEDSIGNAL
  bit [31:0] build_reg;  // BUILD as read after the first reset
  // verilator lint_on UNUSEDSIGNAL

  function new(virtual ew_tb_axil_if axil_vif, virtual ew_tb_axi_if rd0_vif,
               virtual ew_tb_axi_if rd1_vif, virtual ew_tb_axi_if wr_vif);
    csr_vif = axil_vif;
    mem   = new();
    alloc = new(64'h0000_0A50_0000_0000);
    sb    = new(mem);
    init_jitter();
    rd[0] = new(rd0_vif, mem, sb, 0, jitter[0]);
    rd[1] = new(rd1_vif, mem, sb, 1, jitter[1]);
    wr    = new(wr_vif, mem, sb, jitter[2]);
    csr   = new(csr_vif);
    init_write_holds();
    tb_model_reset();
  endfunction

  // ===========================================================================
  // Memory timing jitter
  // ===========================================================================

  // +MEM_JITTER selects the preset below, and each +JITTER_* plusarg then
  // overrides one knob on every port
  function void init_jitter();
    int unsigned seed;
    int unsigned value;
    bit          preset = $test$plusargs("MEM_JITTER");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    foreach (jitter[i]) begin
      jitter[i] = new(seed, i);
      if (preset) begin
        jitter[i].read_max  = 300;
        jitter[i].gap_pct   = 15;
        jitter[i].stall_pct = 3;
        jitter[i].stall_max = 16;
        jitter[i].b_max     = 200;
      end
      if ($value$plusargs("JITTER_READ=%d", value)) jitter[i].read_max = value;
      if ($value$plusargs("JITTER_GAP=%d", value)) jitter[i].gap_pct = value;
      if ($value$plusargs("JITTER_STALL=%d", value)) jitter[i].stall_pct = value;
      if ($value$plusargs("JITTER_STALL_MAX=%d", value))
        jitter[i].stall_max = (value > 0) ? value : 1;
      if ($value$plusargs("JITTER_B=%d", value)) jitter[i].b_max = value;
    end
    if (jitter[0].active()) $display("env: memory jitter %s", jitter[0].describe());
  endfunction

  // Drawn write holds, off unless +WR_HOLD_MAX is given or a test sets them
  function void init_write_holds();
    int unsigned seed;
    int unsigned value;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    wr.hold_draws = new(seed, 3);
    if ($value$plusargs("WR_HOLD_MAX=%d", value)) wr.hold_max = value;
    if ($value$plusargs("WR_HOLD_GAP=%d", value)) wr.hold_gap = value;
  endfunction

  task start();
    csr.idle();
    fork
      rd[0].run();
      rd[1].run();
      wr.run();
    join_none
  endtask

  function longint unsigned now();
    return csr_vif.cycle;
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge csr_vif.clk);
  endtask

  // ===========================================================================
  // Knobs applied to every port
  // ===========================================================================

  function void set_latency(int unsigned read_cycles, int unsigned write_cycles);
    rd[0].latency = read_cycles;
    rd[1].latency = read_cycles;
    wr.latency    = write_cycles;
  endfunction

  function void set_backpressure(int unsigned pct);
    rd[0].ar_stall_pct = pct;
    rd[1].ar_stall_pct = pct;
    wr.aw_stall_pct    = pct;
    wr.w_stall_pct     = pct;
  endfunction

  function void set_disorder(bit on);
    foreach (rd[i]) begin
      rd[i].reorder    = on;
      rd[i].interleave = on;
    end
    csr.order_random = on;
  endfunction

  function void open_dump(string path);
    dump_path  = path;
    sb.dump_fd = $fopen(path, "w");
    if (sb.dump_fd == 0) $fatal(1, "env: cannot open %s", path);
    dumping = 1'b1;
  endfunction

  // A test whose every command is outside the float64 check states why. The
  // check still runs if a command was dumped after all.
  function void waive_accuracy(string reason);
    accuracy_waiver = reason;
  endfunction

  // ===========================================================================
  // Reset and ring set-up
  // ===========================================================================

  // Returns in the cycle rst_ni rises, so the caller can access a port at once
  task reset_dut(int unsigned cycles = 8);
    @(posedge csr_vif.clk);
    csr_vif.rst_n <= 1'b0;
    csr.idle();
    repeat (cycles) @(posedge csr_vif.clk);
    csr_vif.rst_n <= 1'b1;
    sb.reset();
  endtask

  // A high ring is set up only when h_log2 is not 0
  task init_rings(int unsigned n_log2 = 4, int unsigned c_log2 = 4, int unsigned h_log2 = 0);
    nring_log2 = n_log2;
    cring_log2 = c_log2;
    hring_log2 = h_log2;
    nring_base = alloc.get(128 << n_log2, 128);
    cring_base = alloc.get(32 << c_log2, 32);
    hring_base = (h_log2 != 0) ? alloc.get(128 << h_log2, 128) : 0;
    ntail = 0;
    nhead = 0;
    htail = 0;
    hhead = 0;
    chead = 0;

    // Completion slots start as sentinels, so a stale record is never taken as new
    for (int unsigned i = 0; i < (1 << c_log2); i++) clear_record(i);

    csr.write(EW_CSR_CTRL, 0);
    csr.write(EW_CSR_NRING_BASE_LO, nring_base[31:0]);
    csr.write(EW_CSR_NRING_BASE_HI, 32'(nring_base[47:32]));
    csr.write(EW_CSR_NRING_SIZE, n_log2);
    csr.write(EW_CSR_CRING_BASE_LO, cring_base[31:0]);
    csr.write(EW_CSR_CRING_BASE_HI, 32'(cring_base[47:32]));
    csr.write(EW_CSR_CRING_SIZE, c_log2);
    if (h_log2 != 0) begin
      csr.write(EW_CSR_HRING_BASE_LO, hring_base[31:0]);
      csr.write(EW_CSR_HRING_BASE_HI, 32'(hring_base[47:32]));
      csr.write(EW_CSR_HRING_SIZE, h_log2);
    end
    csr.write(EW_CSR_IRQ_ENABLE, 32'h7);
    csr.write(EW_CSR_CTRL, 1);

    sb.set_rings(nring_base, 1 << n_log2, hring_base, (h_log2 != 0) ? 1 << h_log2 : 0, cring_base,
                 1 << c_log2);
  endtask

  function void clear_record(int unsigned slot);
    longint unsigned a = cring_base + 32 * slot;
    line_t line = mem.lines.exists(line_idx_t'(a >> 6)) ? mem.lines[line_idx_t'(a>>6)] : '0;
    line[256*a[5]+:256] = {8{32'hDEAD_BEEF}};
    mem.lines[line_idx_t'(a>>6)] = line;
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================

  function ew_tb_cmd new_cmd(int unsigned groups, int unsigned tokens, int unsigned dcode,
                             int unsigned len);
    ew_tb_cmd c = new(next_tag, groups, tokens, dcode, len);
    next_tag++;
    return c;
  endfunction

  function void build(ew_tb_cmd c);
    c.build(mem, alloc);
  endfunction

  // Places the descriptor, runs the model and rings the doorbell
  task submit(ew_tb_cmd c, bit doorbell = 1'b1, bit high = 1'b0);
    bit [31:0] head;
    int unsigned entries = 1 << (high ? hring_log2 : nring_log2);
    int unsigned waited = 0;

    if (high && hring_log2 == 0) $fatal(1, "env: no high ring was set up");
    while ((ring_tail(
        high
    ) + 1) % entries == ring_head(
        high
    )) begin
      csr.read(high ? EW_CSR_HRING_HEAD : EW_CSR_NRING_HEAD, head);
      if (high) hhead = head;
      else nhead = head;
      if ((ring_tail(high) + 1) % entries == ring_head(high)) begin
        service_ready();
        wait_cycles(20);
        if (++waited > 5000) $fatal(1, "env: command ring stays full");
      end
    end

    c.high = high;
    c.place(mem, (high ? hring_base : nring_base) + 128 * ring_tail(high));
    sb.expect_cmd(c);
    if (high) htail = (htail + 1) % entries;
    else ntail = (ntail + 1) % entries;
    if (doorbell) ring_doorbell(high);
  endtask

  function int unsigned ring_tail(bit high);
    return high ? htail : ntail;
  endfunction

  function int unsigned ring_head(bit high);
    return high ? hhead : nhead;
  endfunction

  task ring_doorbell(bit high = 1'b0);
    if (high) csr.write(EW_CSR_HRING_TAIL, htail);
    else csr.write(EW_CSR_NRING_TAIL, ntail);
  endtask

  // ===========================================================================
  // Completions
  // ===========================================================================

  // Reads every record the engine has written, then frees their slots
  task service_ready();
    bit [31:0] tail;
    bit [31:0] rec[8];
    int unsigned entries = 1 << cring_log2;

    csr.write(EW_CSR_IRQ_STATUS, 32'h1);
    csr.read(EW_CSR_CRING_TAIL, tail);
    if (tail == chead) return;
    if (service_delay != 0) wait_cycles(service_delay);
    while (chead != tail) begin
      longint unsigned a = cring_base + 32 * chead;
      for (int i = 0; i < 8; i++) rec[i] = mem.get32(a + 4 * i);
      sb.on_record(rec);
      clear_record(chead);
      chead = (chead + 1) % entries;
    end
    csr.write(EW_CSR_CRING_HEAD, chead);
    sb.sw_head = chead;
  endtask

  task wait_all(longint unsigned limit = 2_000_000);
    longint unsigned begun = now();
    while (sb.outstanding() != 0) begin
      int unsigned waited = 0;
      while (waited < poll_interval && !(use_irq && csr_vif.irq)) begin
        @(posedge csr_vif.clk);
        waited++;
      end
      service_ready();
      if (now() - begun > limit) begin
        $fatal(1, "env: %0d commands still in flight after %0d cycles", sb.outstanding(), limit);
      end
    end
  endtask

  // ===========================================================================
  // End of test
  // ===========================================================================

  task finish();
    int accuracy_rc;
    wait_cycles(20);
    foreach (rd[i]) begin
      if (rd[i].outstanding() != 0) begin
        $fatal(1, "env: %0d reads outstanding on port %0d at the end", rd[i].outstanding(), i);
      end
    end
    if (wr.outstanding() != 0) $fatal(1, "env: write transfers outstanding at the end");
    csr.expect_reg(EW_CSR_STATUS, 0, 32'h1);
    csr.expect_reg(EW_CSR_CRING_TAIL, chead);
    csr.expect_reg(EW_CSR_STAT_DONE, sb.records);
    csr.expect_reg(EW_CSR_STAT_ERR, sb.error_records);

    // Interrupt drops once every status bit is cleared
    csr.write(EW_CSR_IRQ_STATUS, 32'h7);
    wait_cycles(2);
    csr.expect_reg(EW_CSR_IRQ_STATUS, 0);
    if (csr_vif.irq !== 1'b0) $fatal(1, "env: irq_o high with IRQ_STATUS clear");
    $display("env: %0d records (%0d with errors), reads %0d/%0d bursts, writes %0d bursts",
             sb.records, sb.error_records, rd[0].bursts, rd[1].bursts, wr.bursts);
    if (mem.uninit_reads != 0) begin
      $display("env: note: %0d read beats of unwritten memory", mem.uninit_reads);
    end
    accuracy_rc = 0;
    if (dumping && sb.dumped_cmds == 0 && accuracy_waiver != "") begin
      $fclose(sb.dump_fd);
      sb.dump_fd = 0;
      $display("env: float64 accuracy check not run, %s", accuracy_waiver);
    end else if (dumping) begin
      accuracy_rc = check_accuracy();
    end
    if (sb.mismatches != 0 || accuracy_rc != 0) begin
      $fatal(1, "env: %0d mismatches against the model, accuracy check exit %0d", sb.mismatches,
             accuracy_rc);
    end
  endtask

  function int check_accuracy();
    string script;
    string python;
    string cmdline;
    int    rc;
    $fclose(sb.dump_fd);
    sb.dump_fd = 0;
    if (!$value$plusargs("ACC_SCRIPT=%s", script)) script = "dv/tb/ew_tb_accuracy.py";
    if (!$value$plusargs("PYTHON=%s", python)) python = "python3";
    cmdline = $sformatf("%s %s %s", python, script, dump_path);
    $display("env: %s", cmdline);
    rc = $system(cmdline);
    return rc;
  endfunction

endclass
