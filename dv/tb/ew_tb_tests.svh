// =============================================================================
// ew_tb_tests.svh
// Directed, random and measurement tests
// =============================================================================

class ew_tb_tests;

  ew_tb_env env;
  string    name;

  function new(ew_tb_env environment);
    env = environment;
  endfunction

  virtual task run(string test_name);
    name = test_name;
    case (name)
      "bf16_d64":      t_dim(0);
      "bf16_d128":     t_dim(1);
      "bf16_d256":     t_dim(2);
      "shapes":        t_shapes();
      "ctx_one":       t_ctx_one();
      "tail_one":      t_tail_one();
      "masked_row":    t_masked_row();
      "window_mid":    t_window_mid();
      "causal":        t_causal();
      "back2back":     t_back2back();
      "page_fault":    t_page_fault();
      "read_error":    t_read_error();
      "write_error":   t_write_error();
      "invalid_desc":  t_invalid_desc();
      "cring_full":    t_cring_full();
      "reset_mid":     t_reset_mid();
      "random":        t_random();
      "meas_256":      t_measure("bf16_256_g8_d128", 1, 256, 100, 1450);
      "meas_256_b200": t_measure("bf16_256_g8_d128_b200", 1, 256, 200, 0);
      "meas_4k_d128":  t_measure("bf16_4096_g8_d128", 1, 4096, 100, 18044);
      "meas_4k_d64":   t_measure("bf16_4096_g8_d64", 0, 4096, 100, 0);
      "meas_4k_d256":  t_measure("bf16_4096_g8_d256", 2, 4096, 100, 0);
      "num_big_q":     t_limits(LIMIT_BIG_Q);
      "num_small_q":   t_limits(LIMIT_SMALL_Q);
      "num_big_v":     t_limits(LIMIT_BIG_V);
      "num_small_v":   t_limits(LIMIT_SMALL_V);
      "num_dominant":  t_limits(LIMIT_DOMINANT);
      "num_saturate":  t_limits(LIMIT_SATURATE);
      "num_cancel":    t_limits(LIMIT_CANCEL);
      "num_scale":     t_scale();
      "num_one_seen":  t_one_seen();
      default:         $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  // Functional tests run with light backpressure and out-of-order returns
  task setup(int unsigned pct = 10, bit disorder = 1'b1, int unsigned n_log2 = 4,
             int unsigned c_log2 = 4, int unsigned h_log2 = 0);
    string       path;
    int unsigned seed;
    env.set_backpressure(pct);
    env.set_disorder(disorder);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("DUMP=%s", path)) path = $sformatf("build/tb/%s_%0d.dump", name, seed);
    env.open_dump(path);
    env.init_rings(n_log2, c_log2, h_log2);
  endtask

  task run_one(ew_tb_cmd c);
    env.build(c);
    env.submit(c);
    env.wait_all();
  endtask

  function ew_tb_cmd cmd(int unsigned groups, int unsigned tokens, int unsigned dcode,
                         int unsigned len);
    return env.new_cmd(groups, tokens, dcode, len);
  endfunction

  // ===========================================================================
  // Shapes
  // ===========================================================================

  task t_dim(int unsigned dcode);
    setup();
    run_one(cmd(8, 1, dcode, 200));
    run_one(cmd(1, 1, dcode, 50));
    run_one(cmd(4, 2, dcode, 130));
    env.finish();
  endtask

  task t_shapes();
    int unsigned g[8] = '{3, 8, 1, 2, 5, 7, 8, 4};
    int unsigned t[8] = '{3, 4, 8, 5, 1, 2, 8, 3};
    setup();
    for (int i = 0; i < 8; i++) begin
      int unsigned len = stim_range(400, 20);
      ew_tb_cmd c = cmd(g[i], t[i], stim_range(2), len);
      c.sharpness = 4.0;
      run_one(c);
    end
    env.finish();
  endtask

  task t_ctx_one();
    setup();
    run_one(cmd(1, 1, 1, 1));
    run_one(cmd(8, 1, 0, 1));
    run_one(cmd(3, 1, 2, 1));
    env.finish();
  endtask

  task t_tail_one();
    setup();
    run_one(cmd(2, 1, 1, 33));
    run_one(cmd(8, 1, 0, 17));
    run_one(cmd(1, 1, 2, 65));
    env.finish();
  endtask

  // ===========================================================================
  // Masks
  // ===========================================================================

  task t_masked_row();
    ew_tb_cmd c;
    setup();

    // Only the new tokens exist, and token 2 sees none of them
    c = cmd(2, 4, 1, 4);
    c.mask_mode = int'(EW_MASK_TREE);
    c.tree = '{8'h01, 8'h03, 8'h00, 8'h0F, 8'hFF, 8'hFF, 8'hFF, 8'hFF};
    run_one(c);

    // A one-token window hides everything from token 1, whose own tree bit is clear
    c = cmd(2, 3, 1, 40);
    c.mask_mode = int'(EW_MASK_TREE);
    c.window_en = 1'b1;
    c.window    = 1;
    c.tree = '{8'h01, 8'h01, 8'h07, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    run_one(c);
    env.finish();
  endtask

  task t_window_mid();
    ew_tb_cmd c;
    setup();

    // Window starts at token 6 of page 26
    c = cmd(4, 2, 1, 500);
    c.window_en = 1'b1;
    c.window    = 77;
    run_one(c);

    // Window with causal new tokens, D = 64
    c = cmd(2, 3, 0, 300);
    c.window_en = 1'b1;
    c.window    = 45;
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_one(c);

    // Window wider than the context
    c = cmd(8, 1, 2, 90);
    c.window_en = 1'b1;
    c.window    = 1000;
    run_one(c);
    env.finish();
  endtask

  task t_causal();
    ew_tb_cmd c;
    setup();
    c = cmd(2, 4, 1, 100);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_one(c);
    c = cmd(1, 8, 1, 8);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_one(c);
    c = cmd(3, 3, 2, 47);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_one(c);
    c = cmd(8, 4, 0, 70);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_one(c);
    env.finish();
  endtask

  // ===========================================================================
  // Queues
  // ===========================================================================

  task t_back2back();
    ew_tb_cmd c[6];
    setup();
    c[0] = cmd(8, 1, 1, 256);
    c[1] = cmd(1, 1, 0, 40);
    c[2] = cmd(3, 3, 2, 77);
    c[3] = cmd(8, 4, 0, 130);
    c[4] = cmd(1, 2, 1, 2);
    c[5] = cmd(2, 1, 2, 300);
    c[3].mask_mode = int'(EW_MASK_CAUSAL);
    foreach (c[i]) begin
      env.build(c[i]);
      env.submit(c[i], 1'b0);
    end
    env.ring_doorbell();
    env.wait_all();
    env.finish();
  endtask

  // ===========================================================================
  // Errors
  // ===========================================================================

  task t_page_fault();
    ew_tb_cmd c[4];
    setup();
    c[0] = cmd(4, 1, 1, 200);
    c[1] = cmd(8, 2, 1, 300);
    c[1].fault_lpage = 9;
    c[2] = cmd(2, 1, 0, 150);
    c[3] = cmd(1, 1, 2, 100);
    c[3].fault_lpage = 5;
    foreach (c[i]) begin
      env.build(c[i]);
      env.submit(c[i], 1'b0);
    end
    env.ring_doorbell();
    env.wait_all();
    env.finish();
  endtask

  task t_read_error();
    ew_tb_cmd c[8];
    setup();
    foreach (c[i]) begin
      c[i] = cmd((i % 2 == 1) ? 8 : 2, 1, 1, 180);
      env.build(c[i]);
    end

    // SLVERR on one key burst of logical page 5
    err_block(c[1], c[1].k_base, 5, 1, EW_RESP_SLVERR);

    // DECERR on one value burst of logical page 2
    err_block(c[3], c[3].v_base, 2, 2, EW_RESP_DECERR);

    // The other response on each block
    err_block(c[6], c[6].v_base, 3, 0, EW_RESP_SLVERR);
    err_block(c[7], c[7].k_base, 6, 3, EW_RESP_DECERR);

    // SLVERR on the query rows
    env.mem.add_read_error(c[4].q_addr, c[4].q_addr + 64, EW_RESP_SLVERR);

    // DECERR on the block-table line read for the first page past the inline ones
    env.mem.add_read_error(c[5].bt_base, c[5].bt_base + 64, EW_RESP_DECERR);

    foreach (c[i]) env.submit(c[i], 1'b0);
    env.ring_doorbell();
    env.wait_all();
    env.finish();
  endtask

  // One 256-byte burst of a page block
  function void err_block(ew_tb_cmd c, longint unsigned base, int unsigned lpage,
                          int unsigned burst, bit [1:0] resp);
    longint unsigned a = base + (longint'(c.ppage[lpage]) << c.page_shift) + 256 * burst;
    env.mem.add_read_error(a, a + 256, resp);
  endfunction

  task t_write_error();
    ew_tb_cmd c[4];
    setup();
    foreach (c[i]) begin
      c[i] = cmd(8, 2, i % 3, 120);
      env.build(c[i]);
    end

    // SLVERR on one output row, DECERR on the LSE beat
    env.mem.add_write_error(c[1].o_addr + 3 * 2 * c[1].dim, c[1].o_addr + 4 * 2 * c[1].dim,
                            EW_RESP_SLVERR);
    env.mem.add_write_error(c[2].lse_addr, c[2].lse_addr + 64, EW_RESP_DECERR);

    foreach (c[i]) env.submit(c[i], 1'b0);
    env.ring_doorbell();
    env.wait_all();
    env.finish();
  endtask

  // One descriptor per rule, with good commands in between
  task t_invalid_desc();
    ew_tb_cmd c;
    setup();
    for (int rule = 0; rule <= 13; rule++) begin
      c = cmd(2, 2, 1, 60);
      env.build(c);
      case (rule)
        0:  c.words[EW_DW_HDR][31:24] = 8'h02;
        1:  c.words[EW_DW_SHAPE][9:8] = 2'd3;
        2:  c.words[EW_DW_SHAPE][3:0] = 4'd0;
        3:  c.words[EW_DW_SHAPE][7:4] = 4'd9;
        4:  c.words[EW_DW_LEN] = 0;
        5:  c.words[EW_DW_LEN] = 131073;
        6:  c.words[EW_DW_HDR][18:17] = 2'd3;
        7:  c.words[EW_DW_HDR][19] = 1'b1;
        8:  c.words[EW_DW_PAGES][15:0] = 16'd1;
        9:  c.words[EW_DW_OADDR] = c.words[EW_DW_OADDR] + 32'h40;
        10: c.words[EW_DW_SHAPE][21:16] = 6'd11;
        11: c.words[EW_DW_KBASE+1] = 32'h0001_0000;
        12: begin
          c.words[EW_DW_SHAPE][7:4] = 4'd3;
          c.words[EW_DW_LEN] = 2;
        end
        13: begin
          c.words[EW_DW_HDR][31:24] = 8'h00;
          c.words[EW_DW_SHAPE][3:0] = 4'd12;
          c.words[EW_DW_LEN] = 1;
        end
      endcase
      env.submit(c, 1'b0);
      if (rule % 4 == 3) env.submit(good(), 1'b0);
      if (rule % 3 == 2) env.ring_doorbell();
    end
    env.ring_doorbell();
    env.wait_all();
    env.finish();
  endtask

  function ew_tb_cmd good();
    ew_tb_cmd c = cmd(1, 1, 0, 20);
    env.build(c);
    return c;
  endfunction

  // ===========================================================================
  // Completion ring full and reset
  // ===========================================================================

  task t_cring_full();
    ew_tb_cmd c;
    setup(10, 1'b1, 4, 2);
    env.use_irq       = 1'b0;
    env.poll_interval = 1500;
    env.service_delay = 800;
    for (int i = 0; i < 10; i++) begin
      c = cmd(1 + i % 3, 1, i % 3, 17 + 13 * i);
      env.build(c);
      env.submit(c, 1'b0);
      if (i == 5) env.ring_doorbell();
    end
    env.ring_doorbell();
    env.wait_all();
    if (env.sb.ring_full_seen == 0) $fatal(1, "test: the completion ring never filled");
    $display("test: completion ring full after %0d records", env.sb.ring_full_seen);
    env.finish();
  endtask

  task t_reset_mid();
    ew_tb_cmd c;
    bit [31:0] id;
    int unsigned at = stim_range(1500, 300);
    setup();
    for (int i = 0; i < 4; i++) begin
      c = cmd(8, 2, i % 3, 200);
      env.build(c);
      env.submit(c, 1'b0);
    end
    env.ring_doorbell();
    env.wait_cycles(at);
    if (env.sb.outstanding() == 0) $fatal(1, "test: no command in flight at the reset");
    $display("test: reset at cycle %0d with %0d commands and %0d reads in flight", env.now(),
             env.sb.outstanding(), env.rd[0].outstanding() + env.rd[1].outstanding());

    // The ID read is presented in the first cycle after rst_ni rises
    env.reset_dut(6);
    env.csr.read(EW_CSR_ID, id);
    if (id != EW_ID_VALUE) $fatal(1, "test: ID after reset reads %h", id);
    env.csr.expect_reg(EW_CSR_CTRL, 0);
    env.csr.expect_reg(EW_CSR_STATUS, 0);
    env.csr.expect_reg(EW_CSR_NRING_HEAD, 0);
    env.csr.expect_reg(EW_CSR_NRING_TAIL, 0);
    env.csr.expect_reg(EW_CSR_CRING_TAIL, 0);
    env.csr.expect_reg(EW_CSR_IRQ_STATUS, 0);
    env.csr.expect_reg(EW_CSR_STAT_DONE, 0);
    env.csr.expect_reg(EW_CSR_PART_DEFAULT, 64);

    // A correct command afterwards
    env.init_rings();
    run_one(cmd(4, 2, 1, 150));
    run_one(cmd(8, 1, 0, 40));
    env.finish();
  endtask

  // ===========================================================================
  // Random mix
  // ===========================================================================

  task t_random();
    int unsigned batches = 5;
    setup(25, 1'b1, 3, 3);
    env.service_delay = stim_range(300);
    for (int b = 0; b < batches; b++) begin
      int unsigned n = stim_range(5, 1);
      for (int i = 0; i < n; i++) begin
        ew_tb_cmd c = random_cmd();
        env.build(c);
        env.submit(c, 1'b0);
      end
      env.ring_doorbell();
      if (stim_range(1) == 1) env.wait_all();
      else env.wait_cycles(stim_range(2000));
    end
    env.wait_all();
    env.finish();
  endtask

  function ew_tb_cmd random_cmd();
    int unsigned tokens = stim_range(8, 1);
    int unsigned len = (stim_range(1) == 1) ? stim_range(64, tokens) : stim_range(700, tokens);
    ew_tb_cmd c = cmd(stim_range(8, 1), tokens, stim_range(2), len);

    // Tree masks only where BUILD offers them, with the same number of draws
    c.mask_mode = stim_range(env.build_reg[2] ? 2 : 1);
    foreach (c.tree[i]) c.tree[i] = 8'(stim_next());
    if (stim_range(3) == 0) begin
      c.window_en = 1'b1;
      c.window    = stim_range(300, 1);
    end
    c.sharpness   = 1.0 * (1 << stim_range(4));
    c.extra_shift = stim_range(1);
    return c;
  endfunction

  // ===========================================================================
  // Number-pipeline limits
  // ===========================================================================

  typedef enum int {
    LIMIT_BIG_Q,
    LIMIT_SMALL_Q,
    LIMIT_BIG_V,
    LIMIT_SMALL_V,
    LIMIT_DOMINANT,
    LIMIT_SATURATE,
    LIMIT_CANCEL
  } limit_e;

  localparam int unsigned LIMIT_LENGTHS[3] = '{1, 17, 300};

  // Every head dimension at contexts of 1, 17 and 300 tokens
  task t_limits(limit_e limit);
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      foreach (LIMIT_LENGTHS[i]) begin
        ew_tb_cmd c = cmd(4, 1, dcode, LIMIT_LENGTHS[i]);
        shape_limit(c, limit, i);
        run_one(c);
      end
    end
    env.finish();
  endtask

  function void shape_limit(ew_tb_cmd c, limit_e limit, int unsigned index);
    case (limit)
      // q up to the largest BF16 exponent against keys down to the smallest
      LIMIT_BIG_Q: begin
        c.q_emin = 246;
        c.q_emax = 254;
        c.k_emin = 1;
        c.k_emax = 7;
      end

      // q' near 2^-122 against keys up to the largest BF16 exponent
      LIMIT_SMALL_Q: begin
        c.q_emin = 6;
        c.q_emax = 10;
        c.k_emin = 248;
        c.k_emax = 254;
      end

      // Values up to the largest BF16 exponent, so partial sums pass 2^128
      LIMIT_BIG_V: begin
        c.v_emin = 247;
        c.v_emax = 254;
      end

      // Positive values near 2^-118, so p x v falls below 2^-126 for small p
      LIMIT_SMALL_V: begin
        c.v_emin     = 8;
        c.v_emax     = 12;
        c.v_positive = 1'b1;
      end

      // One key scores near 2^10 for row 0, which flushes every other p
      LIMIT_DOMINANT: begin
        c.dominant     = int'(c.len) - 1 - int'(index) * int'(c.len) / 3;
        c.dominant_exp = 133;
      end

      // One key scores past the 16.32 range for row 0 and saturates
      LIMIT_SATURATE: begin
        c.dominant     = int'(index) * int'(c.len) / 3;
        c.dominant_exp = 160;
      end

      // Column 5 cancels in pairs around a residual of 2^-20
      LIMIT_CANCEL: begin
        c.cancel_col   = 5;
        c.residual_exp = 107;
      end
      default: ;
    endcase
  endfunction

  // Softmax scales that overflow, flush or zero q'
  task t_scale();
    bit [31:0] scales[6] = '{
        32'h7F00_0000,  // 2^127, q' overflows for |q| >= 2
        32'h7F80_0000,  // infinity
        32'h0380_0000,  // 2^-120, part of q' flushes
        32'h0080_0000,  // 2^-126, every q' flushes
        32'h0000_0000,  // zero
        32'h6400_0000  // 2^73, large but finite q'
    };
    setup();
    foreach (scales[i]) begin
      for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
        ew_tb_cmd c = cmd(2, 1, dcode, LIMIT_LENGTHS[(i+dcode)%3]);
        c.set_scale(scales[i]);

        // Keys near 2^-70 keep the 2^73 scores in range
        if (i == 5) begin
          c.k_emin = 54;
          c.k_emax = 58;
        end

        // A nonfinite q' row is NaN by rule, where float64 has a finite answer
        c.check_accuracy = i >= 2;
        run_one(c);
      end
    end
    env.finish();
  endtask

  // Every token masked but one
  task t_one_seen();
    ew_tb_cmd c;
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      // A one-token window over a long context
      c = cmd(8, 1, dcode, 300);
      c.window_en = 1'b1;
      c.window    = 1;
      run_one(c);

      // A one-token window reaching into the previous page
      c = cmd(3, 2, dcode, 17);
      c.window_en = 1'b1;
      c.window    = 1;
      run_one(c);

      // Only new tokens, each seeing itself
      c = cmd(1, 8, dcode, 8);
      c.mask_mode = int'(EW_MASK_TREE);
      foreach (c.tree[i]) c.tree[i] = 8'(1 << i);
      run_one(c);

      // The first token of the context alone
      c = cmd(2, 1, dcode, 1);
      run_one(c);
    end
    env.finish();
  endtask

  // ===========================================================================
  // Measurements
  // ===========================================================================

  task t_measure(string label, int unsigned dcode, int unsigned len, int unsigned write_latency,
                 longint unsigned limit);
    ew_tb_cmd        c;
    longint unsigned cycles;
    env.set_latency(200, write_latency);
    setup(0, 1'b0);
    c = cmd(8, 1, dcode, len);
    run_one(c);
    cycles = c.record_aw_cycle - c.accept_cycle;
    if (limit != 0) begin
      $display("MEASURE %s %0d %0d", label, cycles, limit);
    end else begin
      $display("MEASURE %s %0d none", label, cycles);
    end
    env.finish();
    if (limit != 0 && cycles > limit) begin
      $fatal(1, "test: %s took %0d cycles, limit %0d", label, cycles, limit);
    end
  endtask

endclass
