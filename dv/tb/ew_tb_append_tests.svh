// =============================================================================
// ew_tb_append_tests.svh
// Append writer tests and measurements
// =============================================================================

class ew_tb_append_tests extends ew_tb_preempt_tests;

  localparam bit [31:0] FP32_ONE = 32'h3F80_0000;
  localparam bit [31:0] FP32_NAN = 32'h7FC0_0000;
  localparam real FP8_LARGEST = 448.0;
  localparam int unsigned B2B_COMMANDS = 6;

  bit append_built;
  bit model_append;  // the model runs appends, from BUILD or +APPEND_MODEL
  ew_tb_cmd app_cmds[$];
  longint unsigned rows_expected;

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    if (test_name.len() < 7 || test_name.substr(0, 6) != "append_") begin
      super.run(test_name);
      return;
    end
    name = test_name;
    env.csr.read(EW_CSR_BUILD, build_bits);
    fp8_built    = build_bits[0];
    append_built = build_bits[1];
    model_append = append_built || $test$plusargs("APPEND_MODEL");
    case (name)
      "append_bf16_d64":     t_app_dim(1'b0, 0);
      "append_bf16_d128":    t_app_dim(1'b0, 1);
      "append_bf16_d256":    t_app_dim(1'b0, 2);
      "append_fp8_d64":      t_app_dim(1'b1, 0);
      "append_fp8_d128":     t_app_dim(1'b1, 1);
      "append_fp8_d256":     t_app_dim(1'b1, 2);
      "append_cross":        t_app_cross();
      "append_contexts":     t_app_contexts();
      "append_saturate":     t_app_saturate();
      "append_nonfinite":    t_app_nonfinite();
      "append_page_fault":   t_app_page_fault();
      "append_src_error":    t_app_src_error();
      "append_write_error":  t_app_write_error();
      "append_masks":        t_app_masks();
      "append_splitk":       t_app_splitk();
      "append_back2back":    t_app_back2back();
      "append_preempt":      t_app_preempt();
      "append_preempt_lat":  t_app_latency();
      "append_meas_256":     t_app_measure("append_bf16_256_g8_d128", 1'b0, 256, 1450);
      "append_meas_4k_bf16": t_app_measure("append_bf16_4096_g8_d128", 1'b0, 4096, 18044);
      "append_meas_4k_fp8":  t_app_measure("append_fp8_4096_g8_d128", 1'b1, 4096, 9197);
      "append_random":       t_app_random();
      default:               $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  function ew_tb_cmd acmd(bit fp8, int unsigned groups, int unsigned tokens, int unsigned dcode,
                          int unsigned len);
    ew_tb_cmd c;
    if (fp8) begin
      ew_tb_fp8_cmd f = fcmd(groups, tokens, dcode, len);
      c = f;
    end else begin
      c = cmd(groups, tokens, dcode, len);
    end
    c.append = 1'b1;
    return c;
  endfunction

  // The build of the FP8 class is not virtual, so it is called through its own handle
  function void build_app(ew_tb_cmd c);
    ew_tb_fp8_cmd f;
    if ($cast(f, c)) f.build(env.mem, env.alloc);
    else c.build(env.mem, env.alloc);
  endfunction

  // Random powers of two for the four inverse scales
  function void pow2_inverse(ew_tb_cmd c, int lo, int hi);
    foreach (c.k_inv[i]) begin
      c.k_inv[i] = {1'b0, 8'(127 + lo + int'(stim_range(hi - lo))), 23'b0};
      c.v_inv[i] = {1'b0, 8'(127 + lo + int'(stim_range(hi - lo))), 23'b0};
    end
  endfunction

  // Queues a built command and checks that the model gives the status the
  // case was built for, or rule 6 where BUILD does not offer append
  task queue_app(ew_tb_cmd c, bit doorbell = 1'b1, bit high = 1'b0, bit [2:0] want = EW_ST_OK);
    ew_tb_fp8_cmd f;
    env.submit(c, doorbell, high);
    if (high) highs.push_back(c);
    else normals.push_back(c);
    if ($cast(f, c)) fp8_cmds.push_back(f);
    if (!c.append) return;
    app_cmds.push_back(c);
    if (!model_append) begin
      if (c.status() != 32'(EW_ST_INVALID) || !c.rec[1][6]) begin
        $fatal(1, "test: %s expects status %0d detail %h without the append option", c.describe(),
               c.status(), c.rec[1]);
      end
      return;
    end
    if (c.status() != 32'(want)) begin
      $fatal(1, "test: %s gives status %0d detail %h in the model, built for status %0d",
             c.describe(), c.status(), c.rec[1], want);
    end
    if (!c.app_skip_rows && !c.app_no_write) rows_expected += 2 * c.tokens;
  endtask

  task run_app(ew_tb_cmd c, bit [2:0] want = EW_ST_OK);
    build_app(c);
    queue_app(c, 1'b1, 1'b0, want);
    env.wait_all();
  endtask

  // The common end checks, then a failure when BUILD does not offer append,
  // because every append command completed as invalid
  task finish_app();
    if (!bound_checked) check_latency("", 1'b0);
    $display("append: %0d append commands, %0d appended rows compared with the model",
             app_cmds.size(), env.sb.app_rows_compared);
    if (check_errors != 0) $display("test: %0d append checks failed", check_errors);

    // Without the option every append record is invalid, which leaves the
    // float64 check nothing to read, so the test stops here
    if (!append_built) begin
      if (env.sb.mismatches != 0)
        $fatal(1, "test: %0d mismatches against the model", env.sb.mismatches);
      $fatal(1, "test: BUILD reads %h without the append option, so no append command ran",
             build_bits);
    end
    record_after_rows();
    if (fp8_cmds.size() != 0) finish_fp8();
    else env.finish();
    if (check_errors != 0) $fatal(1, "test: %0d append checks failed", check_errors);
    if (env.sb.app_rows_compared < rows_expected) begin
      $fatal(1, "test: %0d appended rows compared, %0d expected", env.sb.app_rows_compared,
             rows_expected);
    end
  endtask

  // An invalid command never streams, so a test that waits for its reads ends
  // here without the option
  task stop_unless_built();
    if (append_built) return;
    env.wait_all();
    finish_app();
  endtask

  // A record's AW must follow the B of its last appended row, which returns no
  // earlier than the write latency after that row's AW. Two cycles cover the
  // handshake registers on each side.
  function void record_after_rows();
    foreach (app_cmds[i]) begin
      ew_tb_cmd c = app_cmds[i];
      if (c.app_last_aw == 0) continue;
      if (c.record_aw_cycle + 2 < c.app_last_aw + 64'(env.wr.latency)) begin
        error($sformatf(
              "%s record AW at cycle %0d, appended row AW at %0d with write latency %0d",
              c.describe(),
              c.record_aw_cycle,
              c.app_last_aw,
              env.wr.latency
              ));
      end
    end
  endfunction

  // ===========================================================================
  // Saturation count in float64
  // ===========================================================================

  static function real bf16_real(bit [15:0] x);
    return fp32_to_real({x, 16'b0});
  endfunction

  // Elements of the source whose product with its inverse scale is above
  // 448 in magnitude or infinite. Exact for power-of-two inverse scales.
  function int unsigned float64_saturations(ew_tb_cmd c);
    int unsigned count = 0;
    int unsigned pos0 = c.len - c.tokens;
    for (int side = 0; side < 2; side++) begin
      for (int unsigned j = 0; j < c.tokens; j++) begin
        bit pair = (pos0 + j) / EW_TOKENS != pos0 / EW_TOKENS;
        bit [31:0] inv = (side != 0) ? c.v_inv[pair] : c.k_inv[pair];
        for (int unsigned e = 0; e < c.dim; e++) begin
          int unsigned offset = 2 * c.dim * (32'(side) * c.tokens + j) + 2 * e;
          bit [15:0] x = c.get16(env.mem, c.app_addr + 64'(offset));
          real y;
          if (x[14:7] == 8'hFF && x[6:0] != 0) continue;
          if (x[14:7] == 8'hFF) begin
            count++;
            continue;
          end
          y = bf16_real(x) * fp32_to_real(inv);
          if (y > FP8_LARGEST || y < -FP8_LARGEST) count++;
        end
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Shapes
  // ===========================================================================

  // T = 1 to 8 at one head dimension, with contexts that often cross a page
  task t_app_dim(bit fp8, int unsigned dcode);
    int unsigned g[8] = '{1, 8, 3, 2, 5, 1, 4, 2};
    setup();
    for (int unsigned t = 1; t <= 8; t++) begin
      int unsigned len = (t % 2 == 0) ? EW_TOKENS * stim_range(
          20, 1
      ) + stim_range(
          t - 1
      ) : stim_range(
          300, t
      );
      ew_tb_cmd c = acmd(fp8, g[t-1], t, dcode, len);
      if (fp8) pow2_inverse(c, -2, 4);
      run_app(c);
    end
    finish_app();
  endtask

  // Different inverse scales on the two pages, power-of-two and not
  task t_app_cross();
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      for (int fp8 = 0; fp8 < 2; fp8++) begin
        ew_tb_cmd c = acmd(1'(fp8), 2, 8, dcode, 20);
        c.k_inv = '{32'h4080_0000, 32'h3F00_0000};
        c.v_inv = '{32'h3E80_0000, 32'h4100_0000};
        run_app(c);
        c = acmd(1'(fp8), 3, 4, dcode, 98);
        c.k_inv = '{32'h3FB5_04F3, 32'h3F13_CD3A};
        c.v_inv = '{32'h4049_0FDB, 32'h3E4C_CCCD};
        run_app(c);
      end
    end
    finish_app();
  endtask

  // L = 1 with T = 1, L = 20 with T = 1 over three old rows of its page, L = T,
  // and pages whose earlier rows are cache data
  task t_app_contexts();
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      for (int fp8 = 0; fp8 < 2; fp8++) begin
        run_app(acmd(1'(fp8), 4, 1, dcode, 1));
        run_app(acmd(1'(fp8), 8, 1, dcode, 20));
        run_app(acmd(1'(fp8), 1, 8, dcode, 8));
        run_app(acmd(1'(fp8), 2, 3, dcode, 3));
        run_app(acmd(1'(fp8), 3, 2, dcode, 46));
      end
    end
    finish_app();
  endtask

  // ===========================================================================
  // Saturation and nonfinite sources
  // ===========================================================================

  // Large FP8 sources saturate, and the same sources in a BF16 append do not
  task t_app_saturate();
    ew_tb_cmd               c;
    longint unsigned        sum = 0;
    stats_t                 stats;
    bit              [31:0] sat;
    setup();
    env.waive_accuracy("because every source is built past the FP8 range");
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      for (int fp8 = 0; fp8 < 2; fp8++) begin
        c          = acmd(1'(fp8), 2, 3 + dcode, dcode, 30);
        c.app_emin = 130;
        c.app_emax = 137;
        c.k_inv    = '{32'h3F80_0000, 32'h3E80_0000};
        c.v_inv    = '{32'h4000_0000, 32'h3F00_0000};

        // Values at the largest finite E4M3 and just past it
        c.app_spots.push_back('{row: 0, elem: 1, value: 16'h43E0});
        c.app_spots.push_back('{row: 0, elem: 2, value: 16'hC3E8});
        c.app_spots.push_back('{row: 0, elem: 3, value: 16'h43E4});
        c.app_spots.push_back('{row: 1, elem: 0, value: 16'h0000});
        c.app_spots.push_back('{row: 1, elem: 5, value: 16'h8000});
        c.check_accuracy = 1'b0;
        begin
          ew_tb_fp8_cmd f;
          if ($cast(f, c)) f.float64 = 1'b0;
        end
        build_app(c);
        queue_app(c);
        env.wait_all();
        if (model_append) begin
          int unsigned want = (fp8 != 0) ? float64_saturations(c) : 0;
          $display("test: %s saturates %0d elements, model %0d", c.describe(), want, c.rec[2]);
          if (c.rec[2] != want)
            error($sformatf(
                  "%s model counts %0d saturations, float64 %0d", c.describe(), c.rec[2], want));
          if (c.rec[0][25] != (want != 0))
            error($sformatf("%s saturation flag %0d", c.describe(), c.rec[0][25]));
          if (fp8 != 0 && want == 0) error("the saturation case saturates nothing");
          sum += 64'(c.rec[2]);
        end
      end
    end
    env.csr.read(EW_CSR_STAT_SAT, sat);
    snapshot(1'b0, stats);
    $display("test: STAT_SAT %0d STAT_SAT_ELEMS %0d, records %0d", sat, stats[EW_STAT_SAT_ELEMS],
             sum);
    if (64'(sat) != sum) error($sformatf("STAT_SAT is %0d, records add to %0d", sat, sum));
    if (stats[EW_STAT_SAT_ELEMS] != sum) begin
      error($sformatf("STAT_SAT_ELEMS is %0d, records add to %0d", stats[EW_STAT_SAT_ELEMS], sum));
    end
    finish_app();
  endtask

  // NaN and infinity of both signs in keys and values, and a NaN inverse scale
  task t_app_nonfinite();
    bit [15:0] specials[4] = '{16'h7FC0, 16'hFFC1, 16'h7F80, 16'hFF80};
    setup();
    env.waive_accuracy("because every command appends nonfinite data");
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      for (int fp8 = 0; fp8 < 2; fp8++) begin
        ew_tb_cmd     c = acmd(1'(fp8), 2, 4, dcode, 40 + 9 * dcode);
        ew_tb_fp8_cmd f;
        foreach (specials[i]) begin
          c.app_spots.push_back('{row: i, elem: 3 + 7 * i, value: specials[i]});
          c.app_spots.push_back('{row: 7 - i, elem: 60 - i, value: specials[3-i]});
        end
        c.check_accuracy = 1'b0;
        if ($cast(f, c)) f.float64 = 1'b0;
        run_app(c);
      end
    end

    // Every product of a NaN inverse scale is NaN
    begin
      ew_tb_cmd c = acmd(1'b1, 2, 2, 1, 31);
      ew_tb_fp8_cmd f;
      c.k_inv = '{FP32_NAN, FP32_ONE};
      c.v_inv = '{FP32_ONE, FP32_NAN};
      c.check_accuracy = 1'b0;
      if ($cast(f, c)) f.float64 = 1'b0;
      run_app(c);
    end
    finish_app();
  endtask

  // ===========================================================================
  // Errors
  // ===========================================================================

  // Tail pages past the inline ones: an all-ones entry and a failed table read
  task t_app_page_fault();
    ew_tb_cmd c;
    setup();
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      c = acmd(1'(fp8), 4, 2, 1, 100);
      c.fault_lpage = 6;
      c.app_no_write = 1'b1;
      build_app(c);
      queue_app(c, 1'b1, 1'b0, EW_ST_PAGEFAULT);
      env.wait_all();
      if (model_append && c.rec[1] != 6) error($sformatf("%s detail %0d", c.describe(), c.rec[1]));

      // The second page faults after the first translated
      c = acmd(1'(fp8), 2, 4, 2 * fp8, 97);
      c.fault_lpage = 6;
      c.app_no_write = 1'b1;
      build_app(c);
      queue_app(c, 1'b1, 1'b0, EW_ST_PAGEFAULT);
      env.wait_all();

      // DECERR on the block-table line of the tail page
      c = acmd(1'(fp8), 1, 3, 0, 150);
      c.app_no_write = 1'b1;
      build_app(c);
      env.mem.add_read_error((c.bt_base + 4 * 9) & ~64'h3F, ((c.bt_base + 4 * 9) & ~64'h3F) + 64,
                             EW_RESP_DECERR);
      queue_app(c, 1'b1, 1'b0, EW_ST_RDERR);
      env.wait_all();

      // A command without append after each failure
      run_app(good_cmd(1'(fp8)));
    end
    finish_app();
  endtask

  function ew_tb_cmd good_cmd(bit fp8);
    ew_tb_cmd c = acmd(fp8, 2, 1, 0, 40);
    c.append = 1'b0;
    return c;
  endfunction

  // SLVERR and DECERR on source beats; the rows are not compared, as decided
  task t_app_src_error();
    ew_tb_cmd c;
    setup();
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      for (int fp8 = 0; fp8 < 2; fp8++) begin
        longint unsigned beat;
        bit [1:0] resp = (dcode + fp8) % 2 == 0 ? EW_RESP_SLVERR : EW_RESP_DECERR;
        c = acmd(1'(fp8), 2, 3, dcode, 50);
        c.app_skip_rows = 1'b1;
        build_app(c);

        // The first beat of the first value row, or the last beat of the source
        beat = (dcode % 2 == 0) ? 64'(2 * c.dim * c.tokens) : c.source_bytes() - 64;
        env.mem.add_read_error(c.app_addr + beat, c.app_addr + beat + 64, resp);
        queue_app(c, 1'b1, 1'b0, EW_ST_RDERR);
        env.wait_all();
        if (model_append && c.rec[1] != 32'(resp)) begin
          error($sformatf("%s detail %0d, response %0d", c.describe(), c.rec[1], resp));
        end
      end
    end

    // The first source beat, with a command queued behind it
    c = acmd(1'b0, 8, 1, 1, 70);
    c.app_skip_rows = 1'b1;
    build_app(c);
    env.mem.add_read_error(c.app_addr, c.app_addr + 64, EW_RESP_SLVERR);
    queue_app(c, 1'b0, 1'b0, EW_ST_RDERR);
    c = acmd(1'b0, 4, 2, 2, 33);
    build_app(c);
    queue_app(c, 1'b1);
    env.wait_all();
    finish_app();
  endtask

  // SLVERR and DECERR on appended rows, outputs still written, and a page
  // fault of the passes that wins over the append write error
  task t_app_write_error();
    ew_tb_cmd c;
    setup();
    env.waive_accuracy("because every command ends in an error status");
    for (int unsigned dcode = 0; dcode <= 2; dcode++) begin
      for (int fp8 = 0; fp8 < 2; fp8++) begin
        longint unsigned row;
        longint unsigned bytes;
        c = acmd(1'(fp8), 3, 2, dcode, 60 + 5 * dcode);
        build_app(c);
        bytes = 64'(c.dim * c.elem_bytes());
        row   = c.cache_row(1'((dcode + fp8) % 2), c.len - 1);
        env.mem.add_write_error(row, row + bytes, (fp8 != 0) ? EW_RESP_DECERR : EW_RESP_SLVERR);
        queue_app(c, 1'b1, 1'b0, EW_ST_WRERR);
        env.wait_all();
      end
    end

    // One beat in the middle of a row, whose other beats are written
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      longint unsigned beat;
      c = acmd(1'(fp8), 1, 3, 2, 77);
      build_app(c);
      beat = c.cache_row(1'b1, c.len - 2) + 128;
      env.mem.add_write_error(beat, beat + 64, EW_RESP_SLVERR);
      queue_app(c, 1'b1, 1'b0, EW_ST_WRERR);
      env.wait_all();
    end

    c = acmd(1'b0, 2, 1, 1, 200);
    c.fault_lpage = 6;
    build_app(c);
    env.mem.add_write_error(c.cache_row(1'b0, c.len - 1), c.cache_row(1'b0, c.len - 1) + 256,
                            EW_RESP_SLVERR);
    queue_app(c, 1'b1, 1'b0, EW_ST_PAGEFAULT);
    env.wait_all();
    finish_app();
  endtask

  // ===========================================================================
  // Masks, windows and partitions
  // ===========================================================================

  task t_app_masks();
    ew_tb_cmd c;
    setup();
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      c = acmd(1'(fp8), 2, 4, 1, 100);
      c.mask_mode = int'(EW_MASK_CAUSAL);
      run_app(c);
      c = acmd(1'(fp8), 3, 6, 0, 35);
      c.mask_mode = int'(EW_MASK_CAUSAL);
      run_app(c);
      c = acmd(1'(fp8), 1, 5, 2, 67);
      c.mask_mode = int'(EW_MASK_TREE);
      c.tree = '{8'h01, 8'h03, 8'h05, 8'h09, 8'h13, 8'h00, 8'h00, 8'h00};
      run_app(c);
      c = acmd(1'(fp8), 4, 3, 1, 300);
      c.window_en = 1'b1;
      c.window    = 45;
      run_app(c);
      c = acmd(1'(fp8), 2, 7, 0, 130);
      c.window_en = 1'b1;
      c.window    = 5;
      c.mask_mode = int'(EW_MASK_CAUSAL);
      run_app(c);
    end
    finish_app();
  endtask

  // Split-K partitions and several passes (G x T above 8)
  task t_app_splitk();
    ew_tb_cmd c;
    int unsigned parts[3] = '{1, 2, 3};
    setup();
    for (int fp8 = 0; fp8 < 2; fp8++) begin
      foreach (parts[i]) begin
        c = acmd(1'(fp8), 4, 8, i, 90 + 17 * i);
        c.part_pages = 16'(parts[i]);
        if (i == 1) c.mask_mode = int'(EW_MASK_CAUSAL);
        run_app(c);
      end
      c = acmd(1'(fp8), 3, 6, 1, 18);
      c.part_pages = 1;
      run_app(c);
      c = acmd(1'(fp8), 8, 2, 2, 200);
      run_app(c);
    end
    finish_app();
  endtask

  // ===========================================================================
  // Queues and preemption
  // ===========================================================================

  // Append commands of one class in one doorbell serialize on the class's store
  task t_app_back2back();
    ew_tb_cmd        c     [$];
    longint unsigned first;
    longint unsigned last;
    setup(10, 1'b1, 4, 4, 3);
    for (int high = 0; high < 2; high++) begin
      c.delete();
      for (int i = 0; i < B2B_COMMANDS; i++) begin
        ew_tb_cmd x = acmd(1'(i % 2), 1 + i % 4, 1 + (3 * i) % 8, i % 3, 20 + 29 * i);
        build_app(x);
        queue_app(x, 1'b0, 1'(high));
        c.push_back(x);
      end
      env.ring_doorbell(1'(high));
      env.wait_all();
      first = c[0].accept_cycle;
      last  = 0;
      foreach (c[i]) begin
        if (c[i].accept_cycle < first) first = c[i].accept_cycle;
        if (c[i].record_aw_cycle > last) last = c[i].record_aw_cycle;
      end
      if (append_built)
        $display(
            "MEASURE append_back2back_%s %0d none", (high != 0) ? "high" : "normal", last - first
        );
    end
    finish_app();
  endtask

  // A high command with append cuts a normal command with append
  task t_app_preempt();
    ew_tb_cmd n;
    ew_tb_cmd h;
    env.set_latency(200, 100);
    setup(0, 1'b0, 4, 4, 2);
    for (int round = 0; round < 3; round++) begin
      n = acmd(1'(round == 1), 8, 2, round, 480);
      h = acmd(1'(round != 0), 4, 3, 2 - round, 34 + 40 * round);
      if (round == 2) n.append = 1'b0;
      build_app(n);
      build_app(h);
      queue_app(n);
      stop_unless_built();
      wait_streaming(n, 600 + 200 * round);
      queue_app(h, 1'b1, 1'b1);
      env.wait_all();
      void'(check_suspend(n, h));
    end
    check_latency("", 1'b1);
    bound_checked = 1'b1;
    check_counts(3, 0, 1'b0);
    finish_app();
  endtask

  // The first key read bound for a D = 256, G = 8 high command with append,
  // as the preemption latency tests
  task t_app_latency();
    ew_tb_cmd               n;
    ew_tb_cmd               h;
    int                     hold;
    int unsigned            in_flight[2];
    bit              [31:0] head;
    longint unsigned        slot;

    env.set_latency(200, 100);
    setup(0, 1'b0, 5, 5, 2);
    n = acmd(1'b0, 8, 1, 2, 1600);
    build_app(n);
    queue_app(n, 1'b0);
    for (int i = 0; i < QUEUED_NORMAL + NORMAL_SLOTS - 1; i++) begin
      ew_tb_cmd x = cmd(1 + i % 2, 1, i % 3, 20 + 3 * i);
      env.build(x);
      queue_app(x, 1'b0);
    end
    env.ring_doorbell();
    stop_unless_built();

    h = acmd(1'b0, 8, 1, 2, 160);
    build_app(h);
    slot = env.hring_base + 128 * env.htail;
    hold = env.mem.add_hold(slot, slot + 128);
    queue_app(h, 1'b1, 1'b1);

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
    if (in_flight[0] + in_flight[1] < SHARE_TAKEN) begin
      error($sformatf(
            "only %0d reads in flight, the normal share was not taken", in_flight[0] + in_flight[1]
            ));
    end

    env.wait_all(3_000_000);
    check_latency(append_built ? "append_preempt_lat_bf16_d256" : "", 1'b1);
    bound_checked = 1'b1;
    void'(check_suspend(n, h));
    check_counts(1, 1);
    finish_app();
  endtask

  // ===========================================================================
  // Measurements
  // ===========================================================================

  task t_app_measure(string label, bit fp8, int unsigned len, longint unsigned limit);
    ew_tb_cmd        c;
    longint unsigned cycles;
    env.set_latency(200, 100);
    setup(0, 1'b0);
    c = acmd(fp8, 8, 1, 1, len);
    run_app(c);
    if (!append_built) finish_app();
    cycles = c.record_aw_cycle - c.accept_cycle;
    $display("MEASURE %s %0d %0d", label, cycles, limit);
    finish_app();
    if (cycles > limit) $fatal(1, "test: %s took %0d cycles, limit %0d", label, cycles, limit);
  endtask

  // ===========================================================================
  // Random mix
  // ===========================================================================

  typedef enum int {
    FAULT_NONE,
    FAULT_SOURCE,
    FAULT_ROW_WRITE,
    FAULT_TAIL_PAGE,
    FAULT_KEY_READ
  } fault_e;

  function ew_tb_cmd random_app();
    ew_tb_cmd c;
    ew_tb_cmd shape = random_cmd();
    bit       fp8 = 1'(stim_range(1));
    c             = acmd(fp8, shape.groups, shape.tokens, shape.dcode, shape.len);
    c.append      = stim_range(2) != 0;
    c.mask_mode   = shape.mask_mode;
    c.tree        = shape.tree;
    c.window_en   = shape.window_en;
    c.window      = shape.window;
    c.sharpness   = shape.sharpness;
    c.extra_shift = shape.extra_shift;
    c.part_pages  = 16'(draw_pages(1'b1));
    if (fp8) pow2_inverse(c, -3, 5);
    // Large sources saturate FP8 rows and can push scores past the float64 domain
    if (stim_range(5) == 0) begin
      ew_tb_fp8_cmd f;
      c.app_emin = 128;
      c.app_emax = 136;
      c.check_accuracy = 1'b0;
      if ($cast(f, c)) f.float64 = 1'b0;
    end
    return c;
  endfunction

  // At most one fault per command, drawn after the build
  function bit [2:0] inject(ew_tb_cmd c);
    fault_e fault = fault_e'((stim_range(4) == 0) ? stim_range(4, 1) : 0);
    int unsigned page0 = (c.len - c.tokens) / EW_TOKENS;
    int unsigned tail_page = (c.len - 1) / EW_TOKENS;
    longint unsigned a;
    if (!c.append || !model_append) return (c.status() == 0) ? EW_ST_OK : 3'(c.status());
    case (fault)
      FAULT_SOURCE: begin
        a = c.app_addr + 64 * 64'(stim_range(32'(c.source_bytes() / 64) - 1));
        c.app_skip_rows = 1'b1;
        env.mem.add_read_error(a, a + 64, EW_RESP_SLVERR);
        return EW_ST_RDERR;
      end
      FAULT_ROW_WRITE: begin
        a = c.cache_row(1'(stim_range(1)), c.len - 1 - stim_range(c.tokens - 1));
        env.mem.add_write_error(a, a + 64'(c.dim * c.elem_bytes()), EW_RESP_DECERR);
        return EW_ST_WRERR;
      end
      FAULT_TAIL_PAGE: begin
        if (tail_page < c.first_page + 4) return EW_ST_OK;
        env.mem.put32(c.bt_base + 64'(4 * tail_page), 32'hFFFF_FFFF);
        c.app_no_write = 1'b1;
        return EW_ST_PAGEFAULT;
      end
      FAULT_KEY_READ: begin
        if (page0 == c.first_page) return EW_ST_OK;
        err_block(c, c.k_base, c.first_page, 0, EW_RESP_SLVERR);
        return EW_ST_RDERR;
      end
      default: return EW_ST_OK;
    endcase
  endfunction

  task t_app_random();
    int unsigned batches = 4;
    setup(25, 1'b1, 4, 4, 3);
    env.service_delay = stim_range(200);
    set_starve(stim_range(6000, 500), stim_range(8, 1));
    for (int b = 0; b < batches; b++) begin
      int unsigned n = stim_range(4, 1);
      for (int i = 0; i < n; i++) begin
        ew_tb_cmd c = random_app();
        bit [2:0] want;
        build_app(c);
        want = inject(c);
        submit_checked(c, 1'b0, 1'b0, want);
      end
      env.ring_doorbell();
      for (int i = 0; i < int'(stim_range(3, 1)); i++) begin
        ew_tb_cmd c = random_app();
        bit [2:0] want;
        env.wait_cycles(stim_range(1500, 100));
        build_app(c);
        want = inject(c);
        submit_checked(c, 1'b1, 1'b1, want);
      end
      if (stim_range(2) == 0) env.wait_all();
    end
    env.wait_all(3_000_000);
    finish_app();
  endtask

  // The drawn fault decides the status unless the model finds an earlier error
  task submit_checked(ew_tb_cmd c, bit doorbell, bit high, bit [2:0] want);
    ew_tb_fp8_cmd f;
    env.submit(c, doorbell, high);
    if (high) highs.push_back(c);
    else normals.push_back(c);
    if ($cast(f, c)) fp8_cmds.push_back(f);
    if (!c.append) return;
    app_cmds.push_back(c);
    if (!model_append && (c.status() != 32'(EW_ST_INVALID) || !c.rec[1][6])) begin
      $fatal(1, "test: %s expects status %0d detail %h without the append option", c.describe(),
             c.status(), c.rec[1]);
    end
    $display("test: %s append, %s, status %0d (drawn %0d) sat %0d", c.describe(),
             high ? "high" : "normal", c.status(), want, c.rec[2]);
  endtask

endclass
