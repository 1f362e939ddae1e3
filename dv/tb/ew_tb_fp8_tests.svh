// =============================================================================
// ew_tb_fp8_tests.svh
// FP8 cache tests and measurements
// =============================================================================

class ew_tb_fp8_tests extends ew_tb_csr_tests;

  localparam bit [31:0] FP32_ONE = 32'h3F80_0000;
  localparam bit [31:0] FP32_POS_INF = 32'h7F80_0000;
  localparam bit [31:0] FP32_NEG_INF = 32'hFF80_0000;
  localparam bit [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam bit [31:0] FP32_SNAN = 32'h7F80_0001;
  localparam bit [31:0] FP32_NEG_NAN = 32'hFFFF_FFFF;
  localparam bit [31:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam bit [31:0] FP32_MIN_SUB = 32'h0000_0001;
  localparam bit [31:0] FP32_NEG_MAX_SUB = 32'h807F_FFFF;

  bit [31:0] build_bits;
  bit fp8_built;
  ew_tb_fp8_cmd fp8_cmds[$];

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.substr(0, 3) != "fp8_") begin
      super.run(test_name);
      return;
    end
    name = test_name;
    env.csr.read(EW_CSR_BUILD, build_bits);
    fp8_built = build_bits[0];
    case (name)
      "fp8_d64":          t_fp8_dim(0);
      "fp8_d128":         t_fp8_dim(1);
      "fp8_d256":         t_fp8_dim(2);
      "fp8_shapes":       t_fp8_shapes();
      "fp8_ctx_one":      t_fp8_ctx_one();
      "fp8_tail_one":     t_fp8_tail_one();
      "fp8_window_mid":   t_fp8_window_mid();
      "fp8_masks":        t_fp8_masks();
      "fp8_nan":          t_fp8_nan();
      "fp8_scales":       t_fp8_scales();
      "fp8_largest":      t_fp8_largest();
      "fp8_errors":       t_fp8_errors();
      "fp8_reset_mid":    t_fp8_reset_mid();
      "fp8_back2back":    t_fp8_back2back();
      "fp8_random":       t_fp8_random();
      "fp8_meas_256":     t_fp8_measure("fp8_256_g8_d128", 1, 256, 1450);
      "fp8_meas_4k_d128": t_fp8_measure("fp8_4096_g8_d128", 1, 4096, 9197);
      "fp8_meas_4k_p4":   t_fp8_measure("fp8_4096_g8_d128_p4", 1, 4096, 9197, 4);
      "fp8_meas_4k_p3":   t_fp8_measure("fp8_4096_g8_d128_p3", 1, 4096, 9197, 3);
      "fp8_meas_4k_p2":   t_fp8_measure("fp8_4096_g8_d128_p2", 1, 4096, 9197, 2);
      "fp8_meas_4k_p1":   t_fp8_measure("fp8_4096_g8_d128_p1", 1, 4096, 9197, 1);
      "fp8_meas_4k_d64":  t_fp8_measure("fp8_4096_g8_d64", 0, 4096, 0);
      "fp8_meas_4k_d256": t_fp8_measure("fp8_4096_g8_d256", 2, 4096, 0);
      default:            $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  function ew_tb_fp8_cmd fcmd(int unsigned groups, int unsigned tokens, int unsigned dcode,
                              int unsigned len);
    ew_tb_fp8_cmd c = new(env.next_tag, groups, tokens, dcode, len);
    env.next_tag++;
    return c;
  endfunction

  task submit_fp8(ew_tb_fp8_cmd c, bit doorbell = 1'b1);
    c.build(env.mem, env.alloc);
    queue_fp8(c, doorbell);
  endtask

  // Queues a built FP8 command and checks that the model gives the status the
  // case was built for
  task queue_fp8(ew_tb_fp8_cmd c, bit doorbell = 1'b1, bit [2:0] want = EW_ST_OK);
    env.submit(c, doorbell);
    fp8_cmds.push_back(c);
    if (!fp8_built && (c.status() != 32'(EW_ST_INVALID) || !c.rec[1][6])) begin
      $fatal(1, "test: %s expects status %0d detail %h without the FP8 option", c.describe(),
             c.status(), c.rec[1]);
    end
    if (fp8_built && c.status() != 32'(want)) begin
      $fatal(1, "test: %s gives status %0d detail %h in the model, built for status %0d",
             c.describe(), c.status(), c.rec[1], want);
    end
  endtask

  // A NaN flag of 0 or 1 is what the case was built to give, and the model
  // must agree before the engine is compared with it
  task run_fp8(ew_tb_fp8_cmd c, int nan_flag = -1);
    submit_fp8(c);
    if (fp8_built && nan_flag >= 0 && c.rec[0][24] != 1'(nan_flag)) begin
      $fatal(1, "test: %s was built for NaN flag %0d, the model gives %0d", c.describe(), nan_flag,
             c.rec[0][24]);
    end
    env.wait_all();
  endtask

  // Dumps the FP8 commands that the float64 reference can check, then fails
  // when BUILD does not offer FP8, because none of them ran
  task finish_fp8();
    int unsigned checked = 0;
    foreach (fp8_cmds[i]) begin
      ew_tb_fp8_cmd c = fp8_cmds[i];
      if (c.dumped) continue;
      if (c.float64_wanted()) begin
        c.dump(env.sb.dump_fd, env.mem);
        checked++;
      end else if (c.status() == 0) begin
        $display("fp8: %s has nonfinite inputs, random scales or is outside the accurate domain",
                 c.describe());
      end
    end
    $display("fp8: %0d of %0d FP8 commands go to the float64 check on dequantized data", checked,
             fp8_cmds.size());
    env.sb.dumped_cmds += checked;
    if (!fp8_built) begin
      $fatal(1, "test: BUILD reads %h without the FP8 option, so no FP8 command ran", build_bits);
    end
    env.finish();
  endtask

  // ===========================================================================
  // Shapes
  // ===========================================================================

  task t_fp8_dim(int unsigned dcode);
    ew_tb_fp8_cmd c;
    setup();
    run_fp8(fcmd(8, 1, dcode, 200));
    run_fp8(fcmd(1, 1, dcode, 50));

    // Wide scale-table stride and a page stride above the block size
    c = fcmd(4, 2, dcode, 130);
    c.scale_shift = 9;
    c.extra_shift = 1;
    run_fp8(c);

    // Scales with full FP32 significands, compared with the model only
    c = fcmd(2, 1, dcode, 90);
    c.scale_mode = ew_tb_fp8_cmd::SCALE_RANDOM;
    run_fp8(c);

    // E4M3 subnormals and the top exponent
    c = fcmd(3, 1, dcode, 70);
    c.k8_emin = 0;
    c.k8_emax = 2;
    c.v8_emin = 0;
    c.v8_emax = 15;
    c.ks_pow_min = 4;
    c.ks_pow_max = 6;
    run_fp8(c);
    finish_fp8();
  endtask

  task t_fp8_shapes();
    int unsigned g[8] = '{3, 8, 1, 2, 5, 7, 8, 4};
    int unsigned t[8] = '{3, 4, 8, 5, 1, 2, 8, 3};
    setup();
    for (int i = 0; i < 8; i++) begin
      int unsigned  len = stim_range(400, 20);
      ew_tb_fp8_cmd c = fcmd(g[i], t[i], stim_range(2), len);
      c.sharpness   = 4.0;
      c.scale_shift = stim_range(6, 3);
      run_fp8(c);
    end
    finish_fp8();
  endtask

  task t_fp8_ctx_one();
    setup();
    run_fp8(fcmd(1, 1, 1, 1));
    run_fp8(fcmd(8, 1, 0, 1));
    run_fp8(fcmd(3, 1, 2, 1));
    finish_fp8();
  endtask

  // Positions past L on the tail page hold NaN codes
  task t_fp8_tail_one();
    setup();
    run_fp8(fcmd(2, 1, 1, 33));
    run_fp8(fcmd(8, 1, 0, 17));
    run_fp8(fcmd(1, 1, 2, 65));
    run_fp8(fcmd(4, 1, 1, 4081));
    finish_fp8();
  endtask

  // ===========================================================================
  // Masks
  // ===========================================================================

  task t_fp8_window_mid();
    ew_tb_fp8_cmd c;
    setup();

    // Window starts at token 6 of page 26
    c = fcmd(4, 2, 1, 500);
    c.window_en = 1'b1;
    c.window    = 77;
    run_fp8(c);

    // Window with causal new tokens, D = 64
    c = fcmd(2, 3, 0, 300);
    c.window_en = 1'b1;
    c.window    = 45;
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_fp8(c);

    // Window starting at token 15 of a page, D = 256
    c = fcmd(1, 1, 2, 200);
    c.window_en = 1'b1;
    c.window    = 57;
    run_fp8(c);

    // Window wider than the context
    c = fcmd(8, 1, 2, 90);
    c.window_en = 1'b1;
    c.window    = 1000;
    run_fp8(c);
    finish_fp8();
  endtask

  task t_fp8_masks();
    ew_tb_fp8_cmd c;
    setup();

    // Causal new tokens
    c = fcmd(2, 4, 1, 100);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_fp8(c);
    c = fcmd(1, 8, 1, 8);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_fp8(c);
    c = fcmd(3, 3, 2, 47);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_fp8(c);
    c = fcmd(8, 4, 0, 70);
    c.mask_mode = int'(EW_MASK_CAUSAL);
    run_fp8(c);

    // Random tree masks
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      c = fcmd(2, 4, dcode, 60 + 9 * dcode);
      c.mask_mode = int'(EW_MASK_TREE);
      foreach (c.tree[i]) c.tree[i] = 8'(stim_next());
      run_fp8(c);
    end

    // Only the new tokens exist, and token 2 sees none of them
    c = fcmd(2, 4, 1, 4);
    c.mask_mode = int'(EW_MASK_TREE);
    c.tree = '{8'h01, 8'h03, 8'h00, 8'h0F, 8'hFF, 8'hFF, 8'hFF, 8'hFF};
    run_fp8(c);
    finish_fp8();
  endtask

  // ===========================================================================
  // NaN codes in the caches
  // ===========================================================================

  function ew_tb_fp8_cmd::spot_t spot(int unsigned pos, int unsigned elem, bit [7:0] code);
    ew_tb_fp8_cmd::spot_t s;
    s.pos  = pos;
    s.elem = elem;
    s.code = code;
    return s;
  endfunction

  task t_fp8_nan();
    ew_tb_fp8_cmd c;
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      int unsigned dim = 64 << dcode;

      // Visible key NaN: every row turns NaN
      c = fcmd(4, 1, dcode, 100);
      c.key_spots.push_back(spot(37, stim_range(dim - 1), ew_tb_fp8_cmd::FP8_NAN_POS));
      run_fp8(c, 1);

      // Visible value NaN: one column turns NaN
      c = fcmd(2, 1, dcode, 100);
      c.value_spots.push_back(spot(5, 17, ew_tb_fp8_cmd::FP8_NAN_NEG));
      c.value_spots.push_back(spot(99, dim - 1, ew_tb_fp8_cmd::FP8_NAN_POS));
      run_fp8(c, 1);

      // NaN key and value on a new token that no tree row sees
      c = fcmd(2, 4, dcode, 40);
      c.mask_mode = int'(EW_MASK_TREE);
      c.tree = '{8'h01, 8'h03, 8'h0B, 8'h09, 8'h00, 8'h00, 8'h00, 8'h00};
      c.key_spots.push_back(spot(38, 0, ew_tb_fp8_cmd::FP8_NAN_NEG));
      c.value_spots.push_back(spot(38, dim - 1, ew_tb_fp8_cmd::FP8_NAN_POS));
      run_fp8(c, 0);

      // NaN on token 3 of a causal mask, which only the last token's rows see
      c = fcmd(2, 4, dcode, 40);
      c.mask_mode = int'(EW_MASK_CAUSAL);
      c.key_spots.push_back(spot(39, 3, ew_tb_fp8_cmd::FP8_NAN_POS));
      c.value_spots.push_back(spot(39, 4, ew_tb_fp8_cmd::FP8_NAN_NEG));
      run_fp8(c, 1);

      // NaN before a window that starts mid-page, and past L on the tail page
      c = fcmd(2, 1, dcode, 123);
      c.window_en = 1'b1;
      c.window    = 50;
      c.key_spots.push_back(spot(72, 1, ew_tb_fp8_cmd::FP8_NAN_POS));
      c.value_spots.push_back(spot(64, 2, ew_tb_fp8_cmd::FP8_NAN_NEG));
      run_fp8(c, 0);
    end
    finish_fp8();
  endtask

  // ===========================================================================
  // Zero, subnormal and nonfinite scales
  // ===========================================================================

  task scale_cmd(int unsigned dcode, int unsigned len, int unsigned page, bit [31:0] ks,
                 bit [31:0] vs, bit set_k, bit set_v, bit nan_flag);
    ew_tb_fp8_cmd c = fcmd(4, 1, dcode, len);
    int unsigned  pages = (len - 1) / EW_TOKENS + 1;
    c.kscale = new[pages];
    c.vscale = new[pages];
    for (int unsigned lp = 0; lp < pages; lp++) begin
      c.kscale[lp] = c.pow2_fp32(c.ks_pow_min, c.ks_pow_max);
      c.vscale[lp] = c.pow2_fp32(c.vs_pow_min, c.vs_pow_max);
    end
    if (set_k) c.kscale[page] = ks;
    if (set_v) c.vscale[page] = vs;
    run_fp8(c, int'(nan_flag));
  endtask

  task t_fp8_scales();
    ew_tb_fp8_cmd c;
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      // Zero and flushed scales
      scale_cmd(dcode, 60, 1, '0, '0, 1'b1, 1'b0, 1'b0);
      scale_cmd(dcode, 60, 2, '0, FP32_NEG_ZERO, 1'b0, 1'b1, 1'b0);
      scale_cmd(dcode, 60, 0, FP32_NEG_ZERO, FP32_MIN_SUB, 1'b1, 1'b1, 1'b0);
      scale_cmd(dcode, 60, 3, FP32_MIN_SUB, FP32_NEG_MAX_SUB, 1'b1, 1'b1, 1'b0);

      // Nonfinite K scales make the rows NaN
      scale_cmd(dcode, 60, 0, FP32_POS_INF, '0, 1'b1, 1'b0, 1'b1);
      scale_cmd(dcode, 60, 3, FP32_QNAN, '0, 1'b1, 1'b0, 1'b1);

      // Nonfinite V scales make the columns NaN
      scale_cmd(dcode, 60, 1, '0, FP32_NEG_INF, 1'b0, 1'b1, 1'b1);
      scale_cmd(dcode, 60, 2, '0, FP32_SNAN, 1'b0, 1'b1, 1'b1);
      scale_cmd(dcode, 60, 2, FP32_NEG_NAN, FP32_POS_INF, 1'b1, 1'b1, 1'b1);
    end

    // Every page at zero scales
    c = fcmd(2, 1, 1, 70);
    c.scale_mode = ew_tb_fp8_cmd::SCALE_FIXED;
    c.ks_fixed = '0;
    c.vs_fixed = '0;
    run_fp8(c, 0);

    // Negative power-of-two scales
    c = fcmd(2, 2, 0, 80);
    c.scale_mode = ew_tb_fp8_cmd::SCALE_FIXED;
    c.ks_fixed = 32'hBF00_0000;
    c.vs_fixed = 32'hC080_0000;
    run_fp8(c, 0);

    // Nonfinite scales on a page that no row sees: the new tokens fill page 1
    // and the tree hides all of them
    c = fcmd(2, 4, 1, 20);
    c.mask_mode = int'(EW_MASK_TREE);
    c.tree = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    c.kscale = new[2];
    c.vscale = new[2];
    c.kscale[0] = FP32_ONE;
    c.vscale[0] = FP32_ONE;
    c.kscale[1] = FP32_QNAN;
    c.vscale[1] = FP32_POS_INF;
    run_fp8(c, 0);
    finish_fp8();
  endtask

  // ===========================================================================
  // Errors and descriptor rules
  // ===========================================================================

  // Scale entries on their own 64-byte lines, so an error range hits one page
  task t_fp8_errors();
    ew_tb_fp8_cmd       c   [11];
    bit           [2:0] want[11];
    setup();
    foreach (c[i]) begin
      c[i] = fcmd((i % 2 == 1) ? 8 : 2, (i == 3) ? 2 : 1, i % 3, 180);
      c[i].scale_shift = 6;
      want[i] = EW_ST_OK;
    end
    c[3].fault_lpage = 4;
    want[3] = EW_ST_PAGEFAULT;
    foreach (c[i]) c[i].build(env.mem, env.alloc);

    // SLVERR on the scale entry of logical page 5, DECERR on the first page's
    err_scale(c[1], 5, EW_RESP_SLVERR);
    err_scale(c[2], 0, EW_RESP_DECERR);
    want[1] = EW_ST_RDERR;
    want[2] = EW_ST_RDERR;

    // Errors on one burst of a value block and of a key block
    err_fp8_block(c[4], c[4].v_base, 7, c[4].block_bytes / 256 - 1, EW_RESP_SLVERR);
    err_fp8_block(c[5], c[5].k_base, 2, 0, EW_RESP_DECERR);
    want[4] = EW_ST_RDERR;
    want[5] = EW_ST_RDERR;

    // Page stride below the FP8 block, a misaligned scale table and a scale
    // table above the 48-bit space
    c[6].words[EW_DW_SHAPE][21:16] = c[6].words[EW_DW_SHAPE][21:16] - 6'd1;
    c[7].words[EW_DW_SBASE] = c[7].words[EW_DW_SBASE] + 32'h4;
    c[8].words[EW_DW_SBASE+1] = c[8].words[EW_DW_SBASE+1] | 32'h0001_0000;
    want[6] = EW_ST_INVALID;
    want[7] = EW_ST_INVALID;
    want[8] = EW_ST_INVALID;

    foreach (c[i]) queue_fp8(c[i], 1'b0, want[i]);
    env.ring_doorbell();
    env.wait_all();
    finish_fp8();
  endtask

  function void err_scale(ew_tb_fp8_cmd c, int unsigned lpage, bit [1:0] resp);
    longint unsigned a = c.scale_base + (longint'(c.ppage[lpage]) << c.scale_shift);
    env.mem.add_read_error(a, a + 8, resp);
  endfunction

  function void err_fp8_block(ew_tb_fp8_cmd c, longint unsigned base, int unsigned lpage,
                              int unsigned burst, bit [1:0] resp);
    longint unsigned a = base + (longint'(c.ppage[lpage]) << c.page_shift) + 256 * burst;
    env.mem.add_read_error(a, a + 256, resp);
  endfunction

  // FP8 commands in flight at a reset, BUILD read in the first cycle after it
  task t_fp8_reset_mid();
    bit [31:0] after;
    int unsigned at = stim_range(1500, 300);
    setup();
    for (int i = 0; i < 4; i++) submit_fp8(fcmd(8, 2, i % 3, 200), 1'b0);
    env.ring_doorbell();
    env.wait_cycles(at);
    if (env.sb.outstanding() == 0) $fatal(1, "test: no command in flight at the reset");
    $display("test: reset at cycle %0d with %0d commands and %0d reads in flight", env.now(),
             env.sb.outstanding(), env.rd[0].outstanding() + env.rd[1].outstanding());

    env.reset_dut(6);
    fp8_cmds.delete();
    env.csr.read(EW_CSR_BUILD, after);
    if (after != build_bits)
      $fatal(1, "test: BUILD reads %h after reset, %h before", after, build_bits);

    env.init_rings();
    run_fp8(fcmd(4, 2, 1, 150));
    run_fp8(fcmd(8, 1, 0, 40));
    finish_fp8();
  endtask

  // ===========================================================================
  // Largest finite values
  // ===========================================================================

  task t_fp8_largest();
    ew_tb_fp8_cmd c;
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      // Every key and value element is +-448 with unit scales
      c            = fcmd(4, 1, dcode, 100);
      c.k8_largest = 1'b1;
      c.v8_largest = 1'b1;
      c.scale_mode = ew_tb_fp8_cmd::SCALE_FIXED;
      c.q_emin     = 118;
      c.q_emax     = 122;
      run_fp8(c);

      // Values of 448 under a large V scale
      c = fcmd(2, 1, dcode, 50);
      c.v8_largest = 1'b1;
      c.scale_mode = ew_tb_fp8_cmd::SCALE_FIXED;
      c.vs_fixed = 32'h7000_0000;
      run_fp8(c);

      // Keys of 448 under a K scale that saturates the scores, outside the
      // accurate domain, so the model alone decides
      c = fcmd(2, 1, dcode, 50);
      c.k8_largest = 1'b1;
      c.scale_mode = ew_tb_fp8_cmd::SCALE_FIXED;
      c.ks_fixed   = 32'h4780_0000;
      c.float64    = 1'b0;
      run_fp8(c);
    end
    finish_fp8();
  endtask

  // ===========================================================================
  // FP8 and BF16 together
  // ===========================================================================

  task t_fp8_back2back();
    ew_tb_fp8_cmd f;
    ew_tb_cmd     b;
    setup();
    for (int i = 0; i < 10; i++) begin
      int unsigned dcode = stim_range(2);
      int unsigned len = stim_range(300, 1);
      if (i % 2 == 0) begin
        f = fcmd(stim_range(8, 1), 1, dcode, len);
        submit_fp8(f, 1'b0);
      end else begin
        b = cmd(stim_range(8, 1), 1, dcode, len);
        env.build(b);
        env.submit(b, 1'b0);
      end
      if (i % 4 == 3) env.ring_doorbell();
    end
    env.ring_doorbell();
    env.wait_all();
    finish_fp8();
  endtask

  task t_fp8_random();
    int unsigned batches = 6;
    setup(25, 1'b1, 3, 3);
    env.service_delay = stim_range(300);
    for (int b = 0; b < batches; b++) begin
      int unsigned n = stim_range(5, 1);
      for (int i = 0; i < n; i++) begin
        if (stim_range(2) != 0) begin
          submit_fp8(random_fp8_cmd(), 1'b0);
        end else begin
          ew_tb_cmd c = random_cmd();
          env.build(c);
          env.submit(c, 1'b0);
        end
      end
      env.ring_doorbell();
      if (stim_range(1) == 1) env.wait_all();
      else env.wait_cycles(stim_range(2000));
    end
    env.wait_all();
    finish_fp8();
  endtask

  function ew_tb_fp8_cmd random_fp8_cmd();
    int unsigned  tokens = stim_range(8, 1);
    int unsigned  len = (stim_range(1) == 1) ? stim_range(64, tokens) : stim_range(700, tokens);
    ew_tb_fp8_cmd c = fcmd(stim_range(8, 1), tokens, stim_range(2), len);
    c.mask_mode = stim_range(2);
    foreach (c.tree[i]) c.tree[i] = 8'(stim_next());
    if (stim_range(3) == 0) begin
      c.window_en = 1'b1;
      c.window    = stim_range(300, 1);
    end
    c.sharpness   = 1.0 * (1 << stim_range(4));
    c.extra_shift = stim_range(1);
    c.scale_shift = stim_range(8, 3);
    c.k8_emin     = stim_range(6);
    c.k8_emax     = stim_range(11, c.k8_emin);
    c.v8_emin     = stim_range(8);
    c.v8_emax     = stim_range(15, c.v8_emin);
    if (stim_range(3) == 0) c.scale_mode = ew_tb_fp8_cmd::SCALE_RANDOM;
    return c;
  endfunction

  // ===========================================================================
  // Measurements
  // ===========================================================================

  task t_fp8_measure(string label, int unsigned dcode, int unsigned len, longint unsigned limit,
                     int unsigned part_pages = 0);
    ew_tb_fp8_cmd    c;
    longint unsigned cycles;
    env.set_latency(200, 100);
    setup(0, 1'b0);
    c = fcmd(8, 1, dcode, len);
    if (part_pages != 0) c.part_pages = 16'(part_pages);
    run_fp8(c);
    if (!fp8_built) begin
      $fatal(1, "test: BUILD reads %h without the FP8 option, so %s was not measured", build_bits,
             label);
    end
    cycles = c.record_aw_cycle - c.accept_cycle;
    if (limit != 0) begin
      $display("MEASURE %s %0d %0d", label, cycles, limit);
    end else begin
      $display("MEASURE %s %0d none", label, cycles);
    end
    finish_fp8();
    if (limit != 0 && cycles > limit) begin
      $fatal(1, "test: %s took %0d cycles, limit %0d", label, cycles, limit);
    end
  endtask

endclass
