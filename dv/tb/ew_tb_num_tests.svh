// =============================================================================
// ew_tb_num_tests.svh
// Wide-add cases of the number pipeline
// =============================================================================

class ew_tb_num_tests extends ew_tb_closure_tests;

  localparam int unsigned WADD_COL = 3;
  localparam bit [15:0] BF16_ONE = 16'h3F80;
  localparam bit [15:0] BF16_MINUS_ONE = 16'hBF80;
  localparam bit [15:0] BF16_SMALL = 16'h2680;  // 2^-50

  function new(ew_tb_env environment);
    super.new(environment);
  endfunction

  virtual task run(string test_name);
    case (test_name)
      "num_wadd_cancel": begin
        name = test_name;
        t_wadd_cancel();
      end
      default: super.run(test_name);
    endcase
  endtask

  // ===========================================================================
  // Exactly cancelled partial
  // ===========================================================================

  // Zero queries give every token p = 1. Column 3 holds +1 and -1 at two
  // tokens of one accumulator and 2^-50 at a token of another, so the final
  // or the merge add meets a partial at zero beside a small one, and the exact
  // output of the column is 2^-50 / L.
  function void shape_cancel(ew_tb_cmd c, int unsigned pos_one, int unsigned neg_one,
                             int unsigned pos_small);
    for (int unsigned r = 0; r < c.rows; r++) begin
      for (int unsigned l = 0; l < 2 * c.dim / 64; l++) begin
        env.mem.put_line(c.q_addr + 64'(r * 2 * c.dim) + 64'(64 * l), '0);
      end
    end
    for (int unsigned pos = 0; pos < c.len; pos++) begin
      c.put16(env.mem, c.value_addr(pos) + 2 * WADD_COL, 16'h0000);
    end
    c.put16(env.mem, c.value_addr(pos_one) + 2 * WADD_COL, BF16_ONE);
    c.put16(env.mem, c.value_addr(neg_one) + 2 * WADD_COL, BF16_MINUS_ONE);
    c.put16(env.mem, c.value_addr(pos_small) + 2 * WADD_COL, BF16_SMALL);
  endfunction

  task run_cancel(int unsigned dcode, int unsigned len, int unsigned pages, int unsigned pos_one,
                  int unsigned neg_one, int unsigned pos_small);
    ew_tb_cmd c = cmd(2, 1, dcode, len);
    c.part_pages = 16'(pages);
    $display("test: tag %0d L %0d partitions of %0d pages, +1 at %0d, -1 at %0d, 2^-50 at %0d",
             c.tag, len, pages, pos_one, neg_one, pos_small);
    env.build(c);
    shape_cancel(c, pos_one, neg_one, pos_small);
    env.submit(c);
    env.wait_all();
  endtask

  // The single page meets the cancelled partial in the final adds, partitions
  // of one page in the merge bank on either side
  task t_wadd_cancel();
    setup();
    for (int unsigned dcode = 0; dcode <= 1; dcode++) begin
      run_cancel(dcode, 5, 256, 0, 4, 1);
      run_cancel(dcode, 5, 1, 0, 4, 1);
      run_cancel(dcode, EW_TOKENS + 1, 1, 0, 4, EW_TOKENS);
      run_cancel(dcode, EW_TOKENS + 5, 1, EW_TOKENS, EW_TOKENS + 4, 0);
    end
    env.finish();
  endtask

endclass
