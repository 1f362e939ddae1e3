// =============================================================================
// tb_query_load.sv
// Query loader unit testbench against the C++ model
// =============================================================================

module tb_query_load;
  import ew_pkg::*;

  // ===========================================================================
  // Model interface
  // ===========================================================================

  typedef bit [255:0][15:0] qrow_t;
  typedef logic [15:0]      bf16_t;

  import "DPI-C" function int tb_max_exp16(input qrow_t q, input int d);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int PASSES   = 60;
  localparam int WATCHDOG = 400000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                                         pass_valid;
  logic                                         pass_ready;
  ew_pass_t                                     pass;
  logic                                         rd_req_valid;
  logic                                         rd_req_ready;
  ew_rd_req_t                                   rd_req;
  logic [1:0]                                   rd_rsp_valid;
  ew_rd_rsp_t [1:0]                             rd_rsp;
  logic                                         q_valid;
  ew_qinfo_t                                    q_info;
  logic [1:0]                                   q_chunk_sel;
  logic [EW_ROWS-1:0][EW_LANES-1:0][15:0]       q_chunk;
  logic [EW_ROWS-1:0][7:0]                      q_exp;
  logic [EW_ROWS-1:0]                           q_nonfinite;
  logic [EW_LPAGE_W-1:0]                        mask_lpage;
  logic [EW_ROWS-1:0][EW_TOKENS-1:0]            mask;
  logic                                         q_release;
  logic [(1<<EW_CMD_W)-1:0]                     abort;
  ew_cut_t                                      cut;

  ew_query_load #(
    .CFG      (EW_CFG_DEFAULT),
    .pass_t   (ew_pass_t),
    .qinfo_t  (ew_qinfo_t),
    .rd_req_t (ew_rd_req_t),
    .rd_rsp_t (ew_rd_rsp_t)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .pass_valid_i   (pass_valid),
    .pass_ready_o   (pass_ready),
    .pass_i         (pass),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready),
    .rd_req_o       (rd_req),
    .rd_rsp_valid_i (rd_rsp_valid),
    .rd_rsp_i       (rd_rsp),
    .q_valid_o      (q_valid),
    .q_info_o       (q_info),
    .q_chunk_sel_i  (q_chunk_sel),
    .q_chunk_o      (q_chunk),
    .q_exp_o        (q_exp),
    .q_nonfinite_o  (q_nonfinite),
    .mask_lpage_i   (mask_lpage),
    .mask_o         (mask),
    .q_release_i    (q_release),
    .cut_i          (cut),
    .abort_o        (abort)
  );

  // Abort pulses per command slot since the slot's last pass was checked
  int abort_count [1<<EW_CMD_W];
  int aborts_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (abort_count[s]) abort_count[s] = 0;
    end else begin
      foreach (abort_count[s]) if (abort[s]) abort_count[s]++;
    end
  end

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  int unsigned rng_state = 32'h0BAD_5EED;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned n);
    return rnd() % n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd_below(100) < percent;
  endfunction

  // ===========================================================================
  // Passes and expected query store contents
  // ===========================================================================

  ew_pass_t    pass_tab   [PASSES];
  int          first_row  [PASSES];
  bf16_t       expect_q   [PASSES][EW_ROWS][256];
  logic [7:0]  expect_exp [PASSES][EW_ROWS];
  logic        expect_nf  [PASSES][EW_ROWS];
  logic [1:0]  expect_resp[PASSES];

  logic [EW_DATA_W-1:0] mem      [longint];
  logic [1:0]           mem_resp [longint];

  function automatic logic [15:0] gen_q(int mode);
    logic [15:0] x;
    x = 16'(rnd());
    case (mode)
      0: return {x[15], 8'(120 + rnd_below(16)), x[6:0]};
      1: return {x[15], 8'(1 + rnd_below(254)), x[6:0]};
      2: return chance(50) ? {x[15], 8'd0, x[6:0]} : {x[15], 8'(120 + rnd_below(16)), x[6:0]};
      3: begin
        if (chance(5)) return chance(50) ? {x[15], 8'hFF, 7'd0} : {x[15], 8'hFF, x[6:1], 1'b1};
        return {x[15], 8'(120 + rnd_below(16)), x[6:0]};
      end
      // Exponent edges
      5: begin
        case (rnd_below(4))
          0:       return {x[15], 8'd1, x[6:0]};
          1:       return {x[15], 8'd2, x[6:0]};
          2:       return {x[15], 8'd253, x[6:0]};
          default: return {x[15], 8'd254, x[6:0]};
        endcase
      end
      default: return {x[15], 15'd0};
    endcase
  endfunction

  function automatic logic [31:0] gen_scale(int mode);
    logic [31:0] x;
    x = rnd();
    if (mode == 5) begin
      case (rnd_below(6))
        0:       return 32'h3F80_0000;  // 1.0
        1:       return 32'h3F7F_FFFF;  // just below 1.0
        2:       return 32'h3F80_0001;  // just above 1.0
        3:       return {x[31], 8'd127, x[22:0]};
        4:       return {x[31], 8'd126, x[22:0]};
        default: return {x[31], 8'd128, x[22:0]};
      endcase
    end
    case (rnd_below(10))
      0: return {x[31], 8'(200 + rnd_below(55)), x[22:0]};
      1: return {x[31], 8'(1 + rnd_below(20)), x[22:0]};
      2: return chance(50) ? {x[31], 31'd0} : {x[31], 8'hFF, 23'd0};
      3: return chance(50) ? 32'h7FC0_0000 : {1'b0, 8'd127, 23'd0};
      default: return {1'b0, 8'(118 + rnd_below(12)), x[22:0]};
    endcase
  endfunction

  // Query values at the format limits
  int seen_top_exp;
  int seen_bottom_exp;
  int seen_nonfinite;
  int seen_flush;

  function automatic void count_class(bf16_t q);
    if (q[14:7] == 8'd254) seen_top_exp++;
    if (q[14:7] == 8'd1) seen_bottom_exp++;
    if (q[14:7] == 8'hFF) seen_nonfinite++;
    if (q[14:7] == 8'd0 && q[6:0] != '0) seen_flush++;
  endfunction

  function automatic void gen_pass(int n);
    ew_pass_t p;
    int       groups;
    int       tokens;
    int       total_rows;
    int       pass_no;
    int       d;
    int       bytes;
    int       mode;
    longint   base;

    groups     = 1 + rnd_below(8);
    tokens     = 1 + rnd_below(8);
    total_rows = groups * tokens;
    pass_no    = rnd_below((total_rows + 7) / 8);
    first_row[n] = 8 * pass_no;

    p           = '0;
    p.cmd       = EW_CMD_W'(n);
    p.pass      = EW_PASS_W'(pass_no);
    p.rows      = 4'((total_rows - 8 * pass_no > 8) ? 8 : total_rows - 8 * pass_no);
    p.tok0      = 3'(first_row[n] / groups);
    p.head0     = 3'(first_row[n] % groups);
    p.groups    = 4'(groups);
    p.tokens    = 4'(tokens);
    p.dcode     = 2'(rnd_below(3));
    p.len       = EW_LEN_W'(chance(50) ? tokens + rnd_below(60) : tokens + rnd_below(131072 - tokens + 1));
    p.mask_mode = ew_mask_mode_e'(rnd_below(3));
    p.window_en = chance(50);
    p.window    = EW_LEN_W'(chance(50) ? 1 + rnd_below(40) : 1 + rnd_below(131072));
    for (int i = 0; i < 8; i++) p.tree[i] = 8'(rnd());
    mode        = rnd_below(6);
    p.scale_c   = gen_scale(mode);
    base        = 64'h1_0000_0000 + longint'(n) * 8192 + longint'(rnd_below(16)) * 256;
    p.q_addr    = EW_ADDR_W'(base);
    pass_tab[n] = p;

    // Query rows in memory
    d     = 64 << p.dcode;
    bytes = int'(p.rows) * d * 2;
    for (int row = 0; row < EW_ROWS; row++) begin
      qrow_t qrow;
      qrow = '0;
      expect_nf[n][row] = 1'b0;
      for (int e = 0; e < 256; e++) begin
        bf16_t  q;
        longint addr;
        q = '0;
        if (row < int'(p.rows) && e < d) begin
          q    = gen_q(mode);
          addr = base + longint'(row * d * 2 + e * 2);
          if (!mem.exists(addr >> 6)) mem[addr >> 6] = '0;
          mem[addr >> 6][16 * ((addr >> 1) % 32) +: 16] = q;
          if (bf16_nonfinite(q)) expect_nf[n][row] = 1'b1;
          count_class(q);
        end
        expect_q[n][row][e] = q;
        qrow[e]             = q;
      end
      expect_exp[n][row] = (row < int'(p.rows)) ? 8'(tb_max_exp16(qrow, d)) : 8'd0;
    end

    // A failing burst on some passes
    expect_resp[n] = EW_RESP_OKAY;
    if (chance(12)) begin
      int burst;
      burst          = rnd_below((bytes + 255) / 256);
      expect_resp[n] = chance(50) ? EW_RESP_SLVERR : EW_RESP_DECERR;
      mem_resp[(base >> 8) + burst] = expect_resp[n];
      cut_wanted[n]  = chance(40);
    end
  endfunction

  // Section 4.8 visibility, written from the rule
  function automatic bit expect_vis(int n, int row, int pos);
    ew_pass_t p;
    int       len;
    int       tokens;
    int       tok;
    int       last_pos;
    int       j;
    p        = pass_tab[n];
    len      = int'(p.len);
    tokens   = int'(p.tokens);
    tok      = (first_row[n] + row) / int'(p.groups);
    last_pos = len - tokens + tok;
    if (row >= int'(p.rows)) return 1'b0;
    if (pos >= len) return 1'b0;
    if (p.window_en && pos < last_pos - int'(p.window) + 1) return 1'b0;
    if (pos < len - tokens || p.mask_mode == EW_MASK_NONE) return 1'b1;
    j = pos - (len - tokens);
    if (p.mask_mode == EW_MASK_CAUSAL) return j <= tok;
    return p.tree[tok][j];
  endfunction

  // ===========================================================================
  // Pass driver
  // ===========================================================================

  int  passes_sent;
  int  passes_made;
  int  restart_at;
  int  cycle;

  // A failed pass may be placed after the cut of its command while its reads
  // are out, as a pass of a suspended task is, and must then abort nothing
  bit  cut_wanted [PASSES];
  bit  cut_applied[PASSES];
  int  cut_owner;
  int  cuts_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");
    if (!rst_n) begin
      pass_valid  <= 1'b0;
      passes_sent <= restart_at;
      cut         <= '0;
      cut_owner   = -1;
    end else begin
      int next;
      next = passes_sent;
      if (pass_valid && pass_ready) begin
        int index;
        index = passes_sent;
        next  = passes_sent + 1;
        cut_applied[index] = 1'b0;
        if (cut_wanted[index] && cut_owner < 0) begin
          ew_cut_t c;
          c       = '0;
          c.valid = 1'b1;
          c.cmd   = pass_tab[index].cmd;
          c.none  = (pass_tab[index].pass == '0) || chance(30);
          c.pass  = c.none ? '0 : pass_tab[index].pass - 1'b1;
          cut     <= c;
          cut_owner = index;
          cut_applied[index] = 1'b1;
        end
      end
      passes_sent <= next;
      if (!pass_valid || pass_ready) begin
        pass_valid <= (next < passes_made) && !chance(20);
        pass       <= pass_tab[next % PASSES];
      end
    end
  end

  // ===========================================================================
  // Read responder: any burst order, each burst on the port of its address
  // bit 8, random latency
  // ===========================================================================

  typedef struct {
    longint     addr;
    int         beats;
    logic [7:0] tag;
    int         due;
  } burst_t;

  burst_t pending[$];
  burst_t active [2];
  bit     busy   [2];
  int     beat_no[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= '0;
      pending.delete();
      busy[0] <= 1'b0;
      busy[1] <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        burst_t b;
        b.addr  = longint'(rd_req.addr);
        b.beats = int'(rd_req.len) + 1;
        b.tag   = rd_req.tag;
        b.due   = cycle + 4 + rnd_below(60);
        if (b.addr % 256 != 0) $fatal(1, "unaligned burst %h", b.addr);
        pending.push_back(b);
      end
      rd_req_ready <= chance(70);

      for (int port = 0; port < 2; port++) begin
        bit go;
        go = busy[port];
        if (!busy[port] && pending.size() != 0 && chance(60)) begin
          int pick;
          pick = rnd_below(pending.size());
          if ((pending[pick].due <= cycle) && (((pending[pick].addr >> 8) & 1) == longint'(port)))
          begin
            active[port] = pending[pick];
            pending.delete(pick);
            beat_no[port] = 0;
            go = 1'b1;
          end
        end
        busy[port] <= go;
        rd_rsp_valid[port] <= 1'b0;
        if (go && !chance(20)) begin
          longint addr;
          addr = active[port].addr + 64 * beat_no[port];
          rd_rsp_valid[port]      <= 1'b1;
          last_beat_cycle[active[port].tag[4]] <= cycle + 1;
          rd_rsp[port].tag        <= active[port].tag;
          rd_rsp[port].beat       <= 2'(beat_no[port]);
          rd_rsp[port].last       <= (beat_no[port] == active[port].beats - 1);
          rd_rsp[port].resp       <= mem_resp.exists(active[port].addr >> 8) ?
                                     mem_resp[active[port].addr >> 8] : EW_RESP_OKAY;
          rd_rsp[port].data       <= mem.exists(addr >> 6) ? mem[addr >> 6] : 'x;
          beat_no[port] = beat_no[port] + 1;
          if (beat_no[port] == active[port].beats) busy[port] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Buffer checks, as the score array reads them
  // ===========================================================================

  int last_beat_cycle [2];
  int ready_latency_min;
  int ready_latency_max;
  int checked_elems;
  int checked_masks;
  int seen_visible;
  int seen_masked;

  task automatic check_pass(int n);
    ew_pass_t p;
    int       pages [$];
    int       new_page;
    p = pass_tab[n];

    if (!q_valid) begin
      int latency;
      while (!q_valid) @(negedge clk);
      // Cycles from the last beat on the response port to the buffer turning valid
      latency = cycle - last_beat_cycle[n % 2];
      if (latency < ready_latency_min) ready_latency_min = latency;
      if (latency > ready_latency_max) ready_latency_max = latency;
    end
    if (q_info.cmd != p.cmd || q_info.pass != p.pass || q_info.rows != p.rows ||
        q_info.scale_c != p.scale_c)
      $fatal(1, "pass %0d: buffer holds cmd %0d pass %0d rows %0d c %h", n, q_info.cmd,
             q_info.pass, q_info.rows, q_info.scale_c);
    if (expect_resp[n] == EW_RESP_OKAY) begin
      if (q_info.err != EW_ST_OK) $fatal(1, "pass %0d: unexpected error", n);
    end else if (q_info.err != EW_ST_RDERR || q_info.err_detail != 32'(expect_resp[n])) begin
      $fatal(1, "pass %0d: error %0d detail %0d, want read error %0d", n, q_info.err,
             q_info.err_detail, expect_resp[n]);
    end

    // A failed pass aborts its command, and only then, unless a cut has
    // placed it after the suspend point
    if (((expect_resp[n] != EW_RESP_OKAY) && !cut_applied[n]) != (abort_count[p.cmd] != 0))
      $fatal(1, "pass %0d: %0d abort pulses for command slot %0d, read %0s, cut %0d", n,
             abort_count[p.cmd], p.cmd, (expect_resp[n] == EW_RESP_OKAY) ? "good" : "failed",
             cut_applied[n]);
    if (expect_resp[n] != EW_RESP_OKAY) begin
      if (cut_applied[n]) cuts_checked++;
      else aborts_checked++;
    end
    abort_count[p.cmd] = 0;

    // Query rows, bounds and nonfinite flags. Data of a failed burst is not
    // defined.
    for (int chunk = 0; chunk < (1 << p.dcode); chunk++) begin
      q_chunk_sel = 2'(chunk);
      #1;
      for (int row = 0; row < EW_ROWS; row++) begin
        if (expect_resp[n] == EW_RESP_OKAY) begin
          for (int lane = 0; lane < EW_LANES; lane++) begin
            if (q_chunk[row][lane] !== expect_q[n][row][64 * chunk + lane])
              $fatal(1, "pass %0d row %0d element %0d: q %h, want %h", n, row,
                     64 * chunk + lane, q_chunk[row][lane], expect_q[n][row][64 * chunk + lane]);
            checked_elems++;
          end
        end
      end
    end
    for (int row = 0; row < EW_ROWS; row++) begin
      if (expect_resp[n] == EW_RESP_OKAY &&
          (q_exp[row] !== expect_exp[n][row] || q_nonfinite[row] !== expect_nf[n][row]))
        $fatal(1, "pass %0d row %0d: bound %0d nonfinite %b, want %0d %b", n, row, q_exp[row],
               q_nonfinite[row], expect_exp[n][row], expect_nf[n][row]);
    end

    // Masks around the tail, the new tokens and the window start
    new_page = (int'(p.len) - int'(p.tokens)) / 16;
    pages = {0, 1, new_page - 1, new_page, new_page + 1, new_page + 2, (int'(p.len) - 1) / 16,
             (int'(p.len) - 1) / 16 + 1, int'(rnd_below(8192))};
    for (int row = 0; row < EW_ROWS; row += 3) begin
      int lo;
      lo = int'(p.len) - int'(p.tokens) + (first_row[n] + row) / int'(p.groups)
         - int'(p.window) + 1;
      pages.push_back(lo / 16);
      pages.push_back(lo / 16 + 1);
    end
    foreach (pages[k]) begin
      if (pages[k] < 0 || pages[k] >= (1 << EW_LPAGE_W)) continue;
      mask_lpage = EW_LPAGE_W'(pages[k]);
      #1;
      for (int row = 0; row < EW_ROWS; row++) begin
        for (int t = 0; t < EW_TOKENS; t++) begin
          bit want;
          want = expect_vis(n, row, 16 * pages[k] + t);
          if (mask[row][t] !== want)
            $fatal(1, "pass %0d row %0d page %0d token %0d: mask %b, want %b", n, row, pages[k],
                   t, mask[row][t], want);
          checked_masks++;
          if (want) seen_visible++;
          else seen_masked++;
        end
      end
    end

    // Hold the buffer a while so the next one fills behind it
    @(negedge clk);
    repeat (rnd_below(40)) @(negedge clk);
    q_release = 1'b1;
    if (cut_owner == n) begin
      cut       = '0;
      cut_owner = -1;
    end
    @(negedge clk);
    q_release = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (32'(seed) * 32'h9E37_79B9);
    rst_n        = 1'b1;
    pass_valid   = 1'b0;
    rd_req_ready = 1'b0;
    rd_rsp_valid = '0;
    q_release    = 1'b0;
    q_chunk_sel  = '0;
    mask_lpage   = '0;
    passes_made  = 0;
    restart_at   = 0;
    cycle        = 0;
    checked_elems = 0;
    aborts_checked = 0;
    cuts_checked   = 0;
    cut_owner      = -1;
    cut            = '0;
    ready_latency_min = 1000000;
    ready_latency_max = 0;
    checked_masks = 0;
    seen_visible  = 0;
    seen_masked   = 0;
    seen_top_exp    = 0;
    seen_bottom_exp = 0;
    seen_nonfinite  = 0;
    seen_flush      = 0;
    for (int n = 0; n < PASSES; n++) gen_pass(n);

    // Reset falls after time zero so the asynchronous reset sees an edge
    #1 rst_n = 1'b0;

    repeat (3) @(negedge clk);
    if (pass_ready || rd_req_valid || q_valid) $fatal(1, "outputs active in reset");
    rst_n = 1'b1;

    // Every pass in order
    passes_made = PASSES - 8;
    for (int n = 0; n < PASSES - 8; n++) check_pass(n);
    $display("%0d passes checked, %0d query elements, %0d mask bits (%0d visible)", PASSES - 8,
             checked_elems, checked_masks, seen_visible);

    // Reset while reads are in flight, then the remaining passes
    passes_made = PASSES - 4;
    repeat (30) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (pass_ready || rd_req_valid || q_valid) $fatal(1, "outputs active in reset");
    restart_at  = PASSES - 4;
    passes_made = PASSES;
    @(negedge clk);
    rst_n = 1'b1;
    for (int n = PASSES - 4; n < PASSES; n++) check_pass(n);

    if (seen_visible == 0 || seen_masked == 0) $fatal(1, "masks never varied");
    if (aborts_checked == 0 || cuts_checked == 0)
      $fatal(1, "no failed query pass was generated with and without a cut");
    $display("%0d failed query passes aborted their command, %0d behind a cut did not",
             aborts_checked, cuts_checked);
    $display("query classes: %0d at exponent 254, %0d at exponent 1, %0d nonfinite, %0d flushed",
             seen_top_exp, seen_bottom_exp, seen_nonfinite, seen_flush);
    if (seen_top_exp == 0 || seen_bottom_exp == 0 || seen_nonfinite == 0 || seen_flush == 0)
      $fatal(1, "a query class at the format limits was never generated");
    $display("%0d query elements and %0d mask bits checked", checked_elems, checked_masks);
    $display("MEASURE query_load last response beat to q_valid: %0d to %0d cycles",
             ready_latency_min, ready_latency_max);
    $display("TEST PASSED");
    $finish;
  end

endmodule
