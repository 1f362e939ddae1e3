// =============================================================================
// ew_tb_splitk_tests.svh
// Split-K partition tests
// =============================================================================

class ew_tb_splitk_tests extends ew_tb_fp8_tests;

  localparam int unsigned PART_RESET = 64;
  localparam longint unsigned MEAS_LIMIT = 18044;
  localparam int unsigned CANCEL_COL = 5;
  localparam int unsigned NOISE_EXP = 70;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    name = test_name;
    case (test_name)
      "splitk_p1":          t_sizes(1);
      "splitk_p2":          t_sizes(2);
      "splitk_p3":          t_sizes(3);
      "splitk_p5":          t_sizes(5);
      "splitk_default":     t_default();
      "splitk_csr_default": t_csr_default();
      "splitk_hidden":      t_hidden();
      "splitk_window_mid":  t_window_start();
      "splitk_many_rows":   t_many_rows();
      "splitk_random":      t_splitk_random();
      "splitk_meas_4k_p4":  t_splitk_measure();
      "splitk_fp8":         t_splitk_fp8();
      default:              super.run(test_name);
    endcase
  endtask

  function ew_tb_cmd part_cmd(int unsigned groups, int unsigned tokens, int unsigned dcode,
                              int unsigned len, int unsigned pages);
    ew_tb_cmd c = cmd(groups, tokens, dcode, len);
    c.part_pages = 16'(pages);
    $display("test: tag %0d partitions of %0d pages", c.tag, pages);
    return c;
  endfunction

  // The CSR and the model take the same default, and the register reads it back
  task set_part_default(int unsigned pages);
    env.csr.write(EW_CSR_PART_DEFAULT, pages);
    env.csr.expect_reg(EW_CSR_PART_DEFAULT, pages, 32'hFFFF);
    tb_model_set_part_default(pages);
  endtask

  // Column 5 cancels in pairs down to rounding noise of the wide accumulators,
  // where a change of partitioning shows in the output bits even with
  // partitions of one page. The float64 check does not apply to such outputs,
  // so these commands are compared with the model only.
  function void deep_cancel(ew_tb_cmd c);
    c.cancel_col     = CANCEL_COL;
    c.residual_exp   = NOISE_EXP;
    c.check_accuracy = 1'b0;
  endfunction

  function ew_tb_cmd cancel_cmd(int unsigned groups, int unsigned tokens, int unsigned dcode,
                                int unsigned len, int unsigned pages);
    ew_tb_cmd c = part_cmd(groups, tokens, dcode, len, pages);
    deep_cancel(c);
    return c;
  endfunction

  // ===========================================================================
  // Partition sizes
  // ===========================================================================

  // Contexts of whole partitions, one token past them, an odd length and less
  // than one partition, at each head dimension
  task t_sizes(int unsigned pages);
    int unsigned span = EW_TOKENS * pages;
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      run_one(part_cmd(8, 1, dcode, 4 * span, pages));
      run_one(part_cmd(1, 1, dcode, 3 * span + 1, pages));
      run_one(part_cmd(4, 2, dcode, 203 + 17 * dcode, pages));
      run_one(part_cmd(2, 3, dcode, span - 5, pages));
      run_one(cancel_cmd(8, 1, dcode, 5 * span + 3, pages));
    end
    run_one(part_cmd(8, 1, 1, 700, pages));
    env.finish();
  endtask

  // ===========================================================================
  // Default partition size
  // ===========================================================================

  // Field 0 with the reset value of 64 pages, on passes of 64 pages and just over
  task t_default();
    ew_tb_cmd c;
    setup();
    env.csr.expect_reg(EW_CSR_PART_DEFAULT, PART_RESET);
    tb_model_set_part_default(PART_RESET);
    run_one(part_cmd(8, 1, 0, 64 * EW_TOKENS, 0));
    run_one(part_cmd(8, 1, 0, 64 * EW_TOKENS + 1, 0));
    run_one(cancel_cmd(8, 1, 1, 64 * EW_TOKENS + 16, 0));
    run_one(part_cmd(2, 2, 1, 1500, 0));
    run_one(part_cmd(4, 1, 0, 130 * EW_TOKENS + 7, 0));

    // A window that starts past page 0 still counts from the first fetched page
    c = part_cmd(3, 2, 0, 2400, 0);
    c.window_en = 1'b1;
    c.window    = 1200;
    run_one(c);
    env.finish();
  endtask

  // PART_DEFAULT written while idle and while busy
  task t_csr_default();
    ew_tb_cmd    c[4];
    int unsigned waited = 0;
    setup();

    // Idle writes, with the descriptor field taking precedence when not 0
    set_part_default(3);
    run_one(part_cmd(8, 1, 1, 300, 0));
    run_one(part_cmd(2, 2, 0, 250, 5));
    set_part_default(1);
    run_one(part_cmd(4, 2, 2, 120, 0));
    set_part_default(1000);
    run_one(part_cmd(8, 1, 0, 900, 0));

    // Three normal commands fill the normal share of the command slots, so the
    // fourth stays in its ring until one completes
    set_part_default(2);
    for (int i = 0; i < 3; i++) begin
      c[i] = part_cmd(8, 1, 0, 1400 + 100 * i, 0);
      env.build(c[i]);
      env.submit(c[i], 1'b0);
    end
    env.ring_doorbell();
    while (!(c[0].accepted && c[1].accepted && c[2].accepted)) begin
      env.wait_cycles(1);
      if (++waited > 20000) $fatal(1, "test: the three commands were not accepted");
    end

    // The fourth is in the ring before the write and accepted after it, so the
    // model runs it with the new value
    tb_model_set_part_default(5);
    c[3] = part_cmd(4, 2, 1, 600, 0);
    env.build(c[3]);
    env.submit(c[3]);
    env.wait_cycles(50);
    env.csr.write(EW_CSR_PART_DEFAULT, 5);
    if (c[3].accepted) $fatal(1, "test: the fourth command was accepted before the CSR write");
    env.wait_all();
    env.csr.expect_reg(EW_CSR_PART_DEFAULT, 5, 32'hFFFF);
    env.finish();
  endtask

  // ===========================================================================
  // Rows that see no token of a partition
  // ===========================================================================

  localparam int unsigned HIDDEN_CASES = 7;

  // Each case with partitions of one and two pages, and with one page and a
  // cancelling column
  task t_hidden();
    setup();
    for (int index = 0; index < HIDDEN_CASES; index++) begin
      ew_tb_cmd c;
      run_one(hidden_cmd(index, 1));
      run_one(hidden_cmd(index, 2));
      c = hidden_cmd(index, 1);
      deep_cancel(c);
      run_one(c);
    end
    env.finish();
  endtask

  function ew_tb_cmd hidden_cmd(int index, int unsigned pages);
    ew_tb_cmd c;
    case (index)
      // The last page holds only the newest token, which rows 0 to 6 do not see
      0: begin
        c = part_cmd(1, 8, 1, 161, pages);
        c.mask_mode = int'(EW_MASK_CAUSAL);
      end

      // The window starts at token 12 of page 12, so tokens 4 to 7 do not see
      // the first page, and token 0 does not see the last
      1: begin
        c = part_cmd(2, 8, 1, 311, pages);
        c.window_en = 1'b1;
        c.window    = 100;
      end

      // New tokens across a page boundary, with a tree that hides one page or
      // the other, and token 5 seeing only the context
      2: begin
        c = part_cmd(2, 8, 0, 164, pages);
        c.mask_mode = int'(EW_MASK_TREE);
        c.tree = '{8'h01, 8'h03, 8'h05, 8'h0F, 8'h10, 8'h00, 8'hF0, 8'hC0};
      end

      // As above in a two-token window, where token 5 sees nothing
      3: begin
        c = part_cmd(1, 8, 2, 20, pages);
        c.mask_mode = int'(EW_MASK_TREE);
        c.window_en = 1'b1;
        c.window    = 2;
        c.tree = '{8'h01, 8'h03, 8'h05, 8'h0F, 8'h10, 8'h00, 8'hF0, 8'hC0};
      end

      // One-token window, odd tokens hide their own position and see nothing
      4: begin
        c = part_cmd(3, 8, 1, 36, pages);
        c.mask_mode = int'(EW_MASK_TREE);
        c.window_en = 1'b1;
        c.window    = 1;
        foreach (c.tree[i]) c.tree[i] = (i % 2 == 0) ? 8'(1 << i) : 8'hFE & ~8'(1 << i);
      end

      // Causal window from token 12 of page 7, and token 0 ending on page 11
      5: begin
        c = part_cmd(8, 8, 0, 199, pages);
        c.mask_mode = int'(EW_MASK_CAUSAL);
        c.window_en = 1'b1;
        c.window    = 68;
      end

      // Tokens 0 to 4 do not see page 20
      default: begin
        c = part_cmd(4, 8, 1, 323, pages);
        c.mask_mode = int'(EW_MASK_CAUSAL);
      end
    endcase
    return c;
  endfunction

  // ===========================================================================
  // Windows that start in mid-page
  // ===========================================================================

  task t_window_start();
    ew_tb_cmd c;
    setup();

    // Token 6 of page 26, partitions from page 26
    c = part_cmd(4, 2, 1, 500, 3);
    c.window_en = 1'b1;
    c.window    = 77;
    run_one(c);

    // Token 13 of page 15, causal new tokens
    c = part_cmd(2, 3, 0, 300, 1);
    c.window_en = 1'b1;
    c.window    = 45;
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_one(c);

    c = cancel_cmd(8, 1, 1, 300, 1);
    c.window_en = 1'b1;
    c.window    = 45;
    run_one(c);

    // Token 8 of page 5, short windows per token
    c = part_cmd(2, 8, 2, 100, 1);
    c.window_en = 1'b1;
    c.window    = 5;
    run_one(c);

    c = cancel_cmd(2, 8, 2, 100, 1);
    c.window_en = 1'b1;
    c.window    = 5;
    run_one(c);

    // Token 15 of page 9, so the first page holds one visible token
    c = part_cmd(8, 1, 1, 303, 2);
    c.window_en = 1'b1;
    c.window    = 144;
    run_one(c);

    // Partitions of five pages from page 37
    c = part_cmd(1, 1, 0, 800, 5);
    c.window_en = 1'b1;
    c.window    = 198;
    run_one(c);
    env.finish();
  endtask

  // ===========================================================================
  // More than eight rows
  // ===========================================================================

  task t_many_rows();
    ew_tb_cmd c;
    setup();
    run_one(part_cmd(8, 4, 1, 300, 2));
    run_one(part_cmd(3, 5, 0, 150, 1));
    run_one(cancel_cmd(3, 5, 0, 150, 1));
    run_one(cancel_cmd(8, 2, 2, 90, 1));

    c = part_cmd(8, 8, 2, 100, 3);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_one(c);

    c = part_cmd(5, 3, 1, 700, 5);
    c.window_en = 1'b1;
    c.window    = 200;
    run_one(c);

    c = part_cmd(7, 2, 0, 260, 0);
    run_one(c);
    env.finish();
  endtask

  // ===========================================================================
  // Random mix with drawn partition sizes
  // ===========================================================================

  // PART_DEFAULT changes only between batches, while no command is in flight
  task t_splitk_random();
    int unsigned batches = 6;
    setup(25, 1'b1, 3, 3);
    env.service_delay = stim_range(300);
    for (int b = 0; b < batches; b++) begin
      int unsigned n = stim_range(5, 1);
      set_part_default(draw_pages(1'b0));
      for (int i = 0; i < n; i++) begin
        ew_tb_cmd c = random_cmd();
        c.part_pages = 16'(draw_pages(1'b1));
        if (stim_range(3) == 0) deep_cancel(c);
        env.build(c);
        env.submit(c, 1'b0);
      end
      env.ring_doorbell();
      env.wait_all();
    end
    env.finish();
  endtask

  function int unsigned draw_pages(bit allow_zero);
    int unsigned pick = stim_range(9);
    case (pick)
      0:       return allow_zero ? 0 : 64;
      1:       return allow_zero ? 0 : 7;
      2:       return 1;
      3:       return 2;
      4:       return 32'hFFFF;
      5:       return stim_range(64, 17);
      default: return stim_range(8, 1);
    endcase
  endfunction

  // ===========================================================================
  // Measurement
  // ===========================================================================

  // One partition, then partitions of four pages, on the same shape
  task t_splitk_measure();
    int unsigned     pages [2] = '{256, 4};
    longint unsigned cycles[2];
    env.set_latency(200, 100);
    setup(0, 1'b0);
    foreach (pages[i]) begin
      ew_tb_cmd c = part_cmd(8, 1, 1, 4096, pages[i]);
      run_one(c);
      cycles[i] = c.record_aw_cycle - c.accept_cycle;
      $display("MEASURE bf16_4096_g8_d128_p%0d %0d %0d", pages[i], cycles[i], MEAS_LIMIT);
    end
    env.finish();
    foreach (pages[i]) begin
      if (cycles[i] > MEAS_LIMIT) begin
        $fatal(1, "test: P = %0d took %0d cycles, limit %0d", pages[i], cycles[i], MEAS_LIMIT);
      end
    end
  endtask

  // FP8 partitions, where the merge terms follow the longer FP8 output
  // pipeline, alone and queued behind BF16 partitions
  task t_splitk_fp8();
    ew_tb_fp8_cmd f;
    ew_tb_cmd     b;
    env.csr.read(EW_CSR_BUILD, build_bits);
    fp8_built = build_bits[0];
    setup();
    for (int i = 0; i < 6; i++) begin
      f = fcmd(1 + (3 * i) % 8, 1 + i % 2, i % 3, 70 + 61 * i);
      f.part_pages = 16'(1 + i % 3);
      $display("test: tag %0d partitions of %0d pages", f.tag, f.part_pages);
      run_fp8(f);
    end
    for (int i = 0; i < 4; i++) begin
      b = part_cmd(2, 1, i % 3, 100 + 37 * i, 1 + i % 2);
      env.build(b);
      env.submit(b, 1'b0);
      f = fcmd(4, 1, (i + 1) % 3, 120 + 29 * i);
      f.part_pages = 16'(2 + i % 2);
      f.build(env.mem, env.alloc);
      queue_fp8(f, 1'b0);
    end
    env.ring_doorbell();
    env.wait_all();
    finish_fp8();
  endtask

endclass
