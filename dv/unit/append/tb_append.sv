// =============================================================================
// tb_append.sv
// Append writer unit testbench against the C++ model
// =============================================================================

module tb_append;
  import ew_pkg::*;

  import "DPI-C" function int tb_bf16_to_fp8(
    input int x_bf16,
    input int inv_fp32
  );

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CMDS = 600;
  localparam int SLOTS = 4;
  localparam int WATCHDOG = 2000000;
  localparam int ROW_BITS = 4096;  // one quantized row, at most 512 bytes

  typedef logic [ROW_BITS-1:0] row_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                         cmd_valid;
  logic                         cmd_ready;
  ew_cmd_t                      cmd;
  logic                         done_valid;
  logic                         done_ready;
  ew_done_t                     done;
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  ew_rd_req_t                   rd_req;
  logic          [         1:0] rd_rsp_valid;
  ew_rd_rsp_t    [         1:0] rd_rsp;
  logic                         app_start_valid;
  logic          [EW_CMD_W-1:0] app_start_cmd;
  logic                         app_claim_valid;
  logic                         app_claim_high;
  logic                         app_wr_valid;
  ew_app_wr_t                   app_wr;
  logic                         app_ready_valid;
  ew_app_ready_t                app_ready;
  logic          [   SLOTS-1:0] abort;
  logic                         wr_valid;
  logic                         wr_ready;
  ew_wr_req_t                   wr;

  ew_append #(
      .CFG        (EW_CFG_DEFAULT),
      .cmd_t      (ew_cmd_t),
      .done_t     (ew_done_t),
      .rd_req_t   (ew_rd_req_t),
      .rd_rsp_t   (ew_rd_rsp_t),
      .wr_req_t   (ew_wr_req_t),
      .app_wr_t   (ew_app_wr_t),
      .app_ready_t(ew_app_ready_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_i      (cmd_ready),
      .cmd_i            (cmd),
      .done_valid_i     (done_valid),
      .done_ready_i     (done_ready),
      .done_i           (done),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .app_start_valid_o(app_start_valid),
      .app_start_cmd_o  (app_start_cmd),
      .app_claim_valid_o(app_claim_valid),
      .app_claim_high_o (app_claim_high),
      .app_wr_valid_o   (app_wr_valid),
      .app_wr_o         (app_wr),
      .app_ready_valid_o(app_ready_valid),
      .app_ready_o      (app_ready),
      .abort_o          (abort),
      .wr_valid_o       (wr_valid),
      .wr_ready_i       (wr_ready),
      .wr_o             (wr)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  int unsigned rng_state = 32'h5EED_A99D;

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
  // Memory
  // ===========================================================================

  logic [EW_DATA_W-1:0] mem     [longint];
  logic [          1:0] mem_resp[longint];

  function automatic void mem_put16(longint addr, logic [15:0] x);
    if (!mem.exists(addr >> 6)) mem[addr>>6] = '0;
    mem[addr>>6][8*(addr%64)+:16] = x;
  endfunction

  function automatic void mem_put32(longint addr, logic [31:0] x);
    if (!mem.exists(addr >> 6)) mem[addr>>6] = '0;
    mem[addr>>6][8*(addr%64)+:32] = x;
  endfunction

  function automatic logic [1:0] line_resp(longint line);
    return mem_resp.exists(line) ? mem_resp[line] : EW_RESP_OKAY;
  endfunction

  // ===========================================================================
  // Commands and their expected results
  // ===========================================================================

  ew_desc_t                    desc_tab          [CMDS];
  bit                          high_tab          [CMDS];
  bit                          app_tab           [CMDS];
  ew_status_e                  exp_status        [CMDS];
  int unsigned                 exp_detail        [CMDS];
  int unsigned                 exp_sat           [CMDS];
  bit                          exp_trans_ok      [CMDS];
  row_t                        exp_row           [CMDS] [2]       [8];
  int                          exp_writes        [CMDS];

  // Expected cache writes by command, keyed by address plus 32 for an upper half
  logic        [EW_DATA_W-1:0] wr_data_tab       [CMDS] [longint];
  logic        [EW_STRB_W-1:0] wr_strb_tab       [CMDS] [longint];
  bit                          wr_seen_tab       [CMDS] [longint];

  // Coverage counters
  int                          seen_fp8;
  int                          seen_bf16;
  int                          seen_two_page_fp8;
  int                          seen_sat;
  int                          seen_src_err;
  int                          seen_bt_err;
  int                          seen_fault;
  int                          seen_inline;
  int                          seen_bt;
  int                          seen_tokens       [   9];
  int                          seen_dcode        [   3];
  int                          seen_stall;
  int                          seen_high;
  int                          seen_partial;
  int                          seen_tie;
  int                          seen_two_err;
  int                          seen_both;
  int                          seen_early;
  int                          seen_release;
  int                          seen_release_wait;
  int                          seen_abort_xlate;
  int                          seen_abort_src;
  int                          abort_lag_max;

  // First failing response of the class's current append, and its abort
  localparam int ABORT_LAG = 3;
  longint                      fail_at           [   2];
  bit                          abort_seen        [   2];
  int                          bt_count          [   2];

  function automatic logic [15:0] gen_x(int mode);
    logic [15:0] x;
    int unsigned pick;
    x = 16'(rnd());
    case (mode)
      0: return {x[15], 8'(118 + rnd_below(20)), x[6:0]};
      1: return {x[15], 8'(rnd_below(256)), x[6:0]};
      default: begin
        pick = rnd_below(8);
        case (pick)
          0:       return {x[15], 8'hFF, 7'd0};
          1:       return {x[15], 8'hFF, x[6:1], 1'b1};
          2:       return {x[15], 8'd0, x[6:0]};
          3:       return {x[15], 8'(130 + rnd_below(10)), x[6:0]};
          4:       return {x[15], 8'(105 + rnd_below(20)), x[6:0]};
          default: return {x[15], 8'(120 + rnd_below(16)), x[6:0]};
        endcase
      end
    endcase
  endfunction

  function automatic logic [31:0] gen_inv();
    logic [31:0] x;
    int unsigned pick;
    x = rnd();
    pick = rnd_below(12);
    case (pick)
      0:       return {x[31], 31'd0};
      1:       return {x[31], 8'hFF, 23'd0};
      2:       return 32'h7FC0_0000;
      3:       return {1'b0, 8'(200 + rnd_below(55)), x[22:0]};
      4:       return {1'b0, 8'(1 + rnd_below(30)), x[22:0]};
      5:       return 32'h3F80_0000;
      6:       return {1'b0, 8'(133 + rnd_below(6)), x[22:0]};
      default: return {1'b0, 8'(120 + rnd_below(12)), x[22:0]};
    endcase
  endfunction

  // Significand pairs whose product is an exact FP32 rounding tie that lands
  // on an E4M3 tie, so the two roundings must both be nearest even
  logic [ 7:0] tie_x  [$];
  logic [23:0] tie_inv[$];

  function automatic void find_ties();
    for (int top = 0; top < 2; top++) begin
      for (int q = 0; q < 4; q++) begin
        longint keep;
        longint prod;
        keep = (longint'(1) << 23) | (longint'(q) << 21) | longint'(20'h8_0000);
        prod = top ? ((keep << 8) | 'h80) : ((keep << 7) | 'h40);
        for (int x = 128; x < 256; x++) begin
          if (prod % x == 0 && prod / x >= (1 << 23) && prod / x < (1 << 24)) begin
            tie_x.push_back(8'(x));
            tie_inv.push_back(24'(prod / x));
          end
        end
      end
    end
    if (tie_x.size() == 0) $fatal(1, "no rounding tie pair found");
  endfunction

  function automatic void gen_cmd(int n);
    ew_desc_t d;
    int       t;
    int       dim;
    int       beats;
    int       pos0;
    int       len;
    int       page0;
    int       page1;
    int       row_bytes;
    int       mode;
    longint   app;
    longint   bt;
    int       tie_pair;
    int       pick;

    d           = '0;
    app_tab[n]  = !chance(10);
    high_tab[n] = chance(35);
    t           = 1 + rnd_below(8);
    d.tokens    = 4'(t);
    d.dcode     = 2'(rnd_below(3));
    d.fp8       = chance(55);
    d.append    = app_tab[n];
    d.groups    = 4'd1;
    dim         = 64 << d.dcode;
    beats       = 2 * t * dim / 32;

    // Tail position, often across a page boundary
    pick        = rnd_below(4);
    case (pick)
      0:       pos0 = rnd_below(64);
      1:       pos0 = rnd_below(131072 - t + 1);
      default: pos0 = 16 * rnd_below(8190) + 16 - ((t > 1) ? 1 + rnd_below(t - 1) : 1);
    endcase
    len   = pos0 + t;
    page0 = pos0 / 16;
    page1 = (len - 1) / 16;
    d.len = 32'(len);

    // Inline pages, the block table or a mix
    pick  = rnd_below(6);
    case (pick)
      0, 1:    d.first_page = 16'(page0);
      2:       d.first_page = 16'((page0 >= 3) ? page0 - 3 : 0);
      3:       d.first_page = 16'((page0 >= 8) ? page0 - 4 - rnd_below(4) : 0);
      4:       d.first_page = 16'(page0 + 1);
      default: d.first_page = 16'(rnd_below(page0 + 1));
    endcase
    for (int i = 0; i < 4; i++) d.inline_page[i] = 32'(rnd_below(65536));

    row_bytes    = dim * (d.fp8 ? 1 : 2);
    d.page_shift = 6'($clog2(16 * row_bytes) + rnd_below(5));
    d.k_base     = EW_ADDR_W'({longint'(rnd_below(256)), 32'h0} | longint'(rnd_below(8)) << 9);
    d.v_base     = EW_ADDR_W'({longint'(256 + rnd_below(256)), 32'h0});
    bt           = 64'h2_0000_0000 + longint'(n) * 64'h1_0000;
    app          = 64'h1_0000_0000 + longint'(n) * 64'h4000 + 64 * longint'(rnd_below(64));
    d.bt_base    = EW_ADDR_W'(bt);
    d.app_addr   = EW_ADDR_W'(app);
    for (int p = 0; p < 2; p++) begin
      d.k_inv[p] = gen_inv();
      d.v_inv[p] = gen_inv();
    end

    // Source rows, keys then values
    mode = rnd_below(4);
    if (mode == 3) begin
      tie_pair = rnd_below(tie_x.size());
      for (int p = 0; p < 2; p++) begin
        d.k_inv[p] = {1'b0, 8'd127, tie_inv[tie_pair][22:0]};
        d.v_inv[p] = {1'b0, 8'd127, tie_inv[tie_pair][22:0]};
      end
      seen_tie++;
    end
    for (int j = 0; j < 2 * t; j++) begin
      for (int e = 0; e < dim; e++) begin
        logic [15:0] x;
        x = gen_x(mode);
        if (mode == 3 && chance(50)) x = {x[15], 8'(124 + rnd_below(8)), tie_x[tie_pair][6:0]};
        mem_put16(app + longint'(j) * 2 * dim + 2 * e, x);
      end
    end

    // Block-table entries, faults and line errors
    for (int page = page0; page <= page1; page++) begin
      longint entry;
      entry = bt + 4 * longint'(page);
      mem_put32(entry, chance(8) ? 32'hFFFF_FFFF : 32'(rnd_below(65536)));
      if (chance(5)) mem_resp[entry>>6] = chance(50) ? EW_RESP_SLVERR : EW_RESP_DECERR;
    end
    if (chance(8)) begin
      mem_resp[(app>>6)+longint'(rnd_below(beats))] = chance(50) ? EW_RESP_SLVERR : EW_RESP_DECERR;
    end

    // Two failing beats close together with different codes, so the later one
    // may arrive first
    if (chance(10) && beats > 2) begin
      int first;
      int second;
      first  = rnd_below(beats - 1);
      second = first + 1 + rnd_below(6);
      if (second >= beats) second = beats - 1;
      mem_resp[(app>>6)+longint'(first)]  = EW_RESP_SLVERR;
      mem_resp[(app>>6)+longint'(second)] = EW_RESP_DECERR;
      if (chance(50)) begin
        mem_resp[(app>>6)+longint'(first)]  = EW_RESP_DECERR;
        mem_resp[(app>>6)+longint'(second)] = EW_RESP_SLVERR;
      end
      seen_two_err++;
    end

    desc_tab[n] = d;
    if (app_tab[n]) expect_cmd(n);
  endfunction

  // Expected results, written from the specification's rules
  function automatic void expect_cmd(int n);
    ew_desc_t             d;
    int                   t;
    int                   dim;
    int                   beats;
    int                   pos0;
    int                   page0;
    int                   page1;
    int                   row_bytes;
    longint               app;
    logic     [1:0][31:0] ppage;
    bit                   err_found;

    d               = desc_tab[n];
    t               = int'(d.tokens);
    dim             = 64 << d.dcode;
    beats           = 2 * t * dim / 32;
    pos0            = int'(d.len) - t;
    page0           = pos0 / 16;
    page1           = (int'(d.len) - 1) / 16;
    row_bytes       = dim * (d.fp8 ? 1 : 2);
    app             = longint'(d.app_addr);

    exp_status[n]   = EW_ST_OK;
    exp_detail[n]   = 0;
    exp_sat[n]      = 0;
    exp_writes[n]   = 0;
    exp_trans_ok[n] = 1'b0;

    // 1. Source read error, lowest failing beat
    err_found       = 1'b0;
    for (int b = 0; b < beats && !err_found; b++) begin
      if (line_resp((app >> 6) + b) != EW_RESP_OKAY) begin
        exp_status[n] = EW_ST_RDERR;
        exp_detail[n] = 32'(line_resp((app >> 6) + b));
        err_found     = 1'b1;
      end
    end

    // 2. Translation of page0 then page1
    exp_trans_ok[n] = 1'b1;
    for (int page = page0; page <= page1 && exp_trans_ok[n]; page++) begin
      int unsigned index;
      longint      entry;
      index = 32'(page) - 32'(d.first_page);
      entry = longint'(d.bt_base) + 4 * longint'(page);
      if (index < 4) begin
        ppage[page-page0] = d.inline_page[index];
        seen_inline++;
      end else begin
        seen_bt++;
        if (line_resp(entry >> 6) != EW_RESP_OKAY) begin
          if (!err_found) begin
            exp_status[n] = EW_ST_RDERR;
            exp_detail[n] = 32'(line_resp(entry >> 6));
          end
          exp_trans_ok[n] = 1'b0;
        end else begin
          ppage[page-page0] = mem[entry>>6][8*(entry%64)+:32];
          if (ppage[page-page0] == 32'hFFFF_FFFF) begin
            if (!err_found) begin
              exp_status[n] = EW_ST_PAGEFAULT;
              exp_detail[n] = 32'(page);
            end
            exp_trans_ok[n] = 1'b0;
          end
        end
      end
    end

    // 3. Quantized rows and their cache writes
    for (int side = 0; side < 2; side++) begin
      for (int j = 0; j < t; j++) begin
        int            pos;
        int            pair;
        logic   [31:0] inv;
        longint        row_addr;
        row_t          row;
        pos  = pos0 + j;
        pair = (pos / 16 == page0) ? 0 : 1;
        inv  = side ? d.v_inv[pair] : d.k_inv[pair];
        row  = 'x;
        for (int e = 0; e < dim; e++) begin
          longint        addr;
          logic   [15:0] x;
          addr = app + longint'(side * t + j) * 2 * dim + 2 * e;
          x    = mem[addr >> 6][8 * (addr % 64) +: 16];
          if (d.fp8) begin
            int y;
            y = tb_bf16_to_fp8(int'(x), int'(inv));
            row[8*e+:8] = 8'(y);
            exp_sat[n] += (y >> 8) & 1;
          end else begin
            row[16*e+:16] = x;
          end
        end
        exp_row[n][side][j] = row;
        if (exp_trans_ok[n] && pair == 1 && d.fp8) seen_two_page_fp8++;
        if (exp_trans_ok[n]) begin
          row_addr = longint'(side ? d.v_base : d.k_base)
                   + longint'((EW_ADDR_W'(ppage[pair]) << d.page_shift))
                   + longint'(pos % 16) * row_bytes;
          row_addr = row_addr & ((64'd1 << EW_ADDR_W) - 1);
          for (int c = 0; c < row_bytes / 32; c++) begin
            longint                 key;
            logic   [EW_DATA_W-1:0] data;
            logic   [EW_STRB_W-1:0] strb;
            if (d.fp8) begin
              key  = row_addr + 32 * c;
              data = {2{row[256*c+:256]}};
              strb = (c % 2) ? {{32{1'b1}}, 32'd0} : {32'd0, {32{1'b1}}};
            end else begin
              if (c % 2) continue;
              key  = row_addr + 32 * c;
              data = row[256*c+:512];
              strb = '1;
            end
            wr_data_tab[n][key] = data;
            wr_strb_tab[n][key] = strb;
            exp_writes[n]++;
          end
        end
      end
    end
    if (exp_status[n] != EW_ST_OK) exp_sat[n] = 0;
  endfunction

  // ===========================================================================
  // Read responder: any burst order, both ports, random latency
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
  int     cycle;
  int     slow;
  int     bt_open[2];  // block-table reads of a class not yet answered

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= '0;
      pending.delete();
      busy[0] <= 1'b0;
      busy[1] <= 1'b0;
      bt_open[0] = 0;
      bt_open[1] = 0;
    end else begin
      // Source beats landing before the class's translation is over
      for (int port = 0; port < 2; port++) begin
        if (rd_rsp_valid[port]) begin
          int c;
          c = int'(rd_rsp[port].tag[EW_TAG_W-2]);
          if (rd_rsp[port].tag[EW_TAG_W-1]) bt_open[c]--;
          else if (bt_open[c] != 0) seen_early++;
          if (owner[c] >= 0) note_failure(c, rd_rsp[port]);
        end
      end

      if (rd_req_valid && rd_req_ready) begin
        burst_t b;
        if (rd_req.tag[EW_TAG_W-1]) bt_open[int'(rd_req.tag[EW_TAG_W-2])]++;
        b.addr  = longint'(rd_req.addr);
        b.beats = int'(rd_req.len) + 1;
        b.tag   = rd_req.tag;
        b.due   = cycle + 2 + rnd_below(slow ? 80 : 20);
        if (b.addr % 64 != 0) $fatal(1, "unaligned read %h", b.addr);
        if ((b.addr % 256) / 64 + b.beats > 4) $fatal(1, "read %h crosses 256 bytes", b.addr);
        if (!read_expected(b.addr, b.beats))
          $fatal(1, "read %h of %0d beats not expected", b.addr, b.beats);
        pending.push_back(b);
      end
      rd_req_ready <= chance(75);

      for (int port = 0; port < 2; port++) begin
        bit go;
        go = busy[port];
        if (!busy[port] && pending.size() != 0 && chance(70)) begin
          int pick;
          pick = rnd_below(pending.size());
          if (pending[pick].due <= cycle) begin
            active[port] = pending[pick];
            pending.delete(pick);
            beat_no[port] = 0;
            go = 1'b1;
          end
        end
        busy[port] <= go;
        rd_rsp_valid[port] <= 1'b0;
        if (go && !chance(15)) begin
          longint addr;
          addr = active[port].addr + 64 * beat_no[port];
          rd_rsp_valid[port] <= 1'b1;
          rd_rsp[port].tag   <= active[port].tag;
          rd_rsp[port].beat  <= 2'(beat_no[port]);
          rd_rsp[port].last  <= (beat_no[port] == active[port].beats - 1);
          rd_rsp[port].resp  <= line_resp(addr >> 6);
          rd_rsp[port].data  <= mem.exists(addr >> 6) ? mem[addr>>6] : EW_DATA_W'(rnd());
          beat_no[port] = beat_no[port] + 1;
          if (beat_no[port] == active[port].beats) busy[port] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Command snoop driver and completion snoop
  // ===========================================================================

  int cmds_sent;
  int cmds_made;
  int cmds_done;
  int cmds_lost;
  int slot_cmd[SLOTS];  // command index in the slot, -1 when free
  int done_at[SLOTS];  // cycle the completion is due, 0 until its end
  int class_queue[2][$];  // appended commands in claim order
  int owner[2];  // command holding the class store, -1 when free
  longint release_at[2];  // cycle of the owner's done, for the release the cycle after
  bit owner_ready[2];
  row_t store[2][2][8];  // [class][side][row]
  int start_due;  // slot whose start is due this cycle, -1 for none

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog, %0d of %0d commands done", cmds_done, cmds_sent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid  <= 1'b0;
      cmd_ready  <= 1'b0;
      done_valid <= 1'b0;
      done_ready <= 1'b0;
      start_due = -1;
    end else begin
      int free_slot;

      // Start pulse the cycle after the snoop
      if (start_due >= 0) begin
        if (!app_start_valid || app_start_cmd != EW_CMD_W'(start_due))
          $fatal(1, "no start for slot %0d", start_due);
      end else if (app_start_valid) begin
        $fatal(1, "start without an append command");
      end
      start_due = -1;

      // Snoop
      if (cmd_valid && cmd_ready) begin
        int n;
        n = cmds_sent;
        slot_cmd[cmd.slot] = n;
        done_at[cmd.slot] = app_tab[n] ? 0 : cycle + 1 + rnd_below(30);
        if (app_tab[n]) begin
          class_queue[high_tab[n]].push_back(n);
          start_due = int'(cmd.slot);
        end
        cmds_sent = cmds_sent + 1;
      end

      // Next command into a free slot
      free_slot = -1;
      for (int s = 0; s < SLOTS; s++) if (slot_cmd[s] < 0) free_slot = s;
      if (!(cmd_valid && !cmd_ready) || (cmd_valid && cmd_ready)) begin
        if (cmds_sent < cmds_made && free_slot >= 0 && !(cmd_valid && cmd_ready) && chance(
                40
            )) begin
          cmd_valid <= 1'b1;
          cmd.slot  <= EW_CMD_W'(free_slot);
          cmd.high  <= high_tab[cmds_sent];
          cmd.desc  <= desc_tab[cmds_sent];
        end else begin
          cmd_valid <= 1'b0;
        end
      end
      cmd_ready <= chance(60);

      // Completion snoop
      if (done_valid && done_ready) begin
        int n;
        n = slot_cmd[done.cmd];
        if (app_tab[n]) begin
          if (owner[high_tab[n]] != n) $fatal(1, "command %0d done without its store", n);
          owner[high_tab[n]] = -1;
          release_at[high_tab[n]] = cycle;
        end
        slot_cmd[done.cmd] = -1;
        cmds_done = cmds_done + 1;
        done_valid <= 1'b0;
      end else if (!done_valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_cmd[s] >= 0 && done_at[s] != 0 && done_at[s] <= cycle && !done_valid) begin
            done_valid <= 1'b1;
            done       <= '0;
            done.cmd   <= EW_CMD_W'(s);
            done_at[s] = 0;
            break;
          end
        end
      end
      done_ready <= chance(70);
    end
  end

  // A read lies in the source rows or is a tail page's block-table line of a
  // command holding a class store
  function automatic bit read_expected(longint addr, int beats);
    for (int c = 0; c < 2; c++) begin
      ew_desc_t d;
      longint   app;
      longint   bytes;
      int       pos0;
      if (owner[c] < 0) continue;
      d     = desc_tab[owner[c]];
      app   = longint'(d.app_addr);
      bytes = 4 * longint'(d.tokens) * (64 << d.dcode);
      pos0  = int'(d.len) - int'(d.tokens);
      if (addr >= app && addr + 64 * beats <= app + bytes) return 1'b1;
      for (int page = pos0 / 16; page <= (int'(d.len) - 1) / 16; page++) begin
        if (beats == 1 && addr == ((longint'(d.bt_base) + 4 * longint'(page)) & ~longint'(63)))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Failure times
  // ===========================================================================

  // A class translates its new pages in order and reads one block-table line
  // for each page past the inline ones, so the k-th line answer is for the
  // k-th such page. A failing source beat, a failing line or an all-ones entry
  // is the append's failure.
  function automatic void note_failure(int c, ew_rd_rsp_t r);
    ew_desc_t d;
    int       pos0;
    int       k;
    bit       failed;
    d      = desc_tab[owner[c]];
    pos0   = int'(d.len) - int'(d.tokens);
    failed = (r.resp != EW_RESP_OKAY);
    if (r.tag[EW_TAG_W-1]) begin
      k = 0;
      for (int page = pos0 / 16; page <= (int'(d.len) - 1) / 16; page++) begin
        if (32'(page) - 32'(d.first_page) < 4) continue;
        if (k == bt_count[c]) begin
          longint entry;
          entry = longint'(d.bt_base) + 4 * longint'(page);
          if (mem[entry>>6][8*(entry%64)+:32] == 32'hFFFF_FFFF) failed = 1'b1;
        end
        k++;
      end
      bt_count[c]++;
    end
    if (failed && fail_at[c] < 0) fail_at[c] = cycle;
  endfunction

  // ===========================================================================
  // Output checks
  // ===========================================================================

  int          stall_run;
  int unsigned beats_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      // Release the cycle after the owner's done, or a claim
      for (int c = 0; c < 2; c++) begin
        if (release_at[c] == cycle - 1 && !(app_claim_valid && app_claim_high == 1'(c)))
          $fatal(1, "class %0d store not released after its owner's done", c);
      end
      if (app_claim_valid && release_at[app_claim_high] == cycle - 1) begin
        seen_release++;
        if (class_queue[!app_claim_high].size() != 0 && owner[!app_claim_high] < 0)
          seen_release_wait++;
      end else if (app_claim_valid) begin
        int c;
        int n;
        c = int'(app_claim_high);
        if (owner[c] >= 0) $fatal(1, "class %0d claimed while command %0d holds it", c, owner[c]);
        if (class_queue[c].size() == 0) $fatal(1, "class %0d claimed with no append queued", c);
        n              = class_queue[c].pop_front();
        owner[c]       = n;
        owner_ready[c] = 1'b0;
        fail_at[c]     = -1;
        abort_seen[c]  = 1'b0;
        bt_count[c]    = 0;
        for (int side = 0; side < 2; side++) for (int j = 0; j < 8; j++) store[c][side][j] = 'x;
      end

      // Store writes
      if (app_wr_valid) begin
        int c;
        c = int'(app_wr.high);
        if (owner[c] < 0 || owner_ready[c])
          $fatal(1, "store write to class %0d outside an append", c);
        for (int h = 0; h < 2; h++) begin
          if (app_wr.half[h])
            store[c][app_wr.side][app_wr.row][512*app_wr.beat+256*h+:256] = app_wr.data[256*h+:256];
        end
      end

      // Command abort within a few cycles of the append's first failure, once
      for (int s = 0; s < SLOTS; s++) begin
        if (abort[s]) begin
          int c;
          int n;
          c = -1;
          for (int k = 0; k < 2; k++) if (owner[k] >= 0 && slot_cmd[s] == owner[k]) c = k;
          if (c < 0) $fatal(1, "abort for slot %0d with no append", s);
          n = owner[c];
          if (exp_status[n] == EW_ST_OK) $fatal(1, "command %0d: abort of a good append", n);
          if (abort_seen[c]) $fatal(1, "command %0d: second abort", n);
          if (owner_ready[c]) $fatal(1, "command %0d: abort after the store's ready", n);
          if (fail_at[c] < 0) $fatal(1, "command %0d: abort before any failure", n);
          if (cycle - fail_at[c] > ABORT_LAG)
            $fatal(1, "command %0d: abort %0d cycles after the failure", n, cycle - fail_at[c]);
          if (cycle - fail_at[c] > abort_lag_max) abort_lag_max = int'(cycle - fail_at[c]);
          abort_seen[c] = 1'b1;
          if (exp_trans_ok[n]) seen_abort_src++;
          else seen_abort_xlate++;
        end
      end

      // Store ready
      if (app_ready_valid) begin
        int c;
        int n;
        c = int'(app_ready.high);
        n = owner[c];
        if (n < 0 || owner_ready[c]) $fatal(1, "ready for class %0d without a claim", c);
        if (slot_cmd[app_ready.cmd] != n)
          $fatal(1, "ready for slot %0d, owner is command %0d", app_ready.cmd, n);
        if (app_ready.fail != (exp_status[n] != EW_ST_OK))
          $fatal(
              1, "command %0d: ready fail %b, want status %0d", n, app_ready.fail, exp_status[n]
          );
        if (app_ready.fail && !abort_seen[c]) $fatal(1, "command %0d: failed with no abort", n);
        if (!app_ready.fail) begin
          int row_bytes;
          row_bytes = (64 << desc_tab[n].dcode) * (desc_tab[n].fp8 ? 1 : 2);
          for (int side = 0; side < 2; side++) begin
            for (int j = 0; j < int'(desc_tab[n].tokens); j++) begin
              for (int b = 0; b < row_bytes; b++) begin
                if (store[c][side][j][8*b+:8] !== exp_row[n][side][j][8*b+:8])
                  $fatal(
                      1,
                      "command %0d side %0d row %0d byte %0d: store %h, want %h (fp8 %b)",
                      n,
                      side,
                      j,
                      b,
                      store[c][side][j][8*b+:8],
                      exp_row[n][side][j][8*b+:8],
                      desc_tab[n].fp8
                  );
              end
            end
          end
        end
        owner_ready[c] = 1'b1;
      end

      if (owner[0] >= 0 && !owner_ready[0] && owner[1] >= 0 && !owner_ready[1]) seen_both++;

      // Append stream
      if (wr_valid && !wr_ready) stall_run++;
      if (wr_valid && wr_ready) begin
        int n;
        n = slot_cmd[wr.cmd];
        if (n < 0 || !app_tab[n]) $fatal(1, "write for slot %0d without an append", wr.cmd);
        if (owner[high_tab[n]] != n) $fatal(1, "write for command %0d before its claim", n);
        if (stall_run > 0) seen_stall++;
        stall_run = 0;
        if (wr.kind == EW_WR_DATA) begin
          longint key;
          key = longint'(wr.addr) + ((wr.strb[0]) ? 0 : 32);
          if (!exp_trans_ok[n]) $fatal(1, "command %0d: cache write after a failed translation", n);
          if (!wr_data_tab[n].exists(key))
            $fatal(1, "command %0d: write to %h not expected", n, wr.addr);
          if (wr_seen_tab[n].exists(key)) $fatal(1, "command %0d: second write to %h", n, wr.addr);
          if (!wr.first || !wr.last || wr.len != 0)
            $fatal(1, "command %0d: write not single beat", n);
          if (wr.strb != wr_strb_tab[n][key])
            $fatal(
                1,
                "command %0d: write %h strobes %h, want %h",
                n,
                wr.addr,
                wr.strb,
                wr_strb_tab[n][key]
            );
          for (int b = 0; b < EW_STRB_W; b++) begin
            if (wr.strb[b] && wr.data[8*b+:8] !== wr_data_tab[n][key][8*b+:8])
              $fatal(
                  1,
                  "command %0d: write %h byte %0d %h, want %h",
                  n,
                  wr.addr,
                  b,
                  wr.data[8*b+:8],
                  wr_data_tab[n][key][8*b+:8]
              );
          end
          wr_seen_tab[n][key] = 1'b1;
          beats_checked++;
        end else if (wr.kind == EW_WR_APP_END) begin
          if (!owner_ready[high_tab[n]]) $fatal(1, "command %0d: end before ready", n);
          if (wr.status != exp_status[n] || wr.detail != exp_detail[n] || wr.sat_count != exp_sat[n])
            $fatal(
                1,
                "command %0d: end status %0d detail %0d sat %0d, want %0d %0d %0d",
                n,
                wr.status,
                wr.detail,
                wr.sat_count,
                exp_status[n],
                exp_detail[n],
                exp_sat[n]
            );
          if (wr.flags != 0 || wr.addr != 0 || wr.strb != 0)
            $fatal(1, "command %0d: end carries data fields", n);
          if (exp_status[n] == EW_ST_OK && wr_seen_tab[n].num() != exp_writes[n])
            $fatal(1, "command %0d: %0d writes, want %0d", n, wr_seen_tab[n].num(), exp_writes[n]);
          if (exp_status[n] != EW_ST_OK && wr_seen_tab[n].num() != 0) seen_partial++;
          done_at[wr.cmd] = cycle + 1 + rnd_below(40);
          if (desc_tab[n].fp8) seen_fp8++;
          else seen_bf16++;
          if (exp_sat[n] != 0) seen_sat++;
          if (exp_status[n] == EW_ST_PAGEFAULT) seen_fault++;
          if (exp_status[n] == EW_ST_RDERR && exp_trans_ok[n]) seen_src_err++;
          if (exp_status[n] == EW_ST_RDERR && !exp_trans_ok[n]) seen_bt_err++;
          if (high_tab[n]) seen_high++;
          seen_tokens[desc_tab[n].tokens]++;
          seen_dcode[desc_tab[n].dcode]++;
        end else begin
          $fatal(1, "command %0d: write kind %0d", n, wr.kind);
        end
      end
      wr_ready <= chance(slow ? 30 : 80);
    end else begin
      wr_ready <= 1'b0;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic clear_state();
    pending.delete();
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_cmd[s] >= 0) cmds_lost++;
      slot_cmd[s] = -1;
      done_at[s]  = 0;
    end
    for (int c = 0; c < 2; c++) begin
      class_queue[c].delete();
      owner[c]       = -1;
      owner_ready[c] = 1'b0;
      release_at[c]  = -10;
      fail_at[c]     = -1;
      abort_seen[c]  = 1'b0;
      bt_count[c]    = 0;
    end
  endtask

  function automatic bit in_progress();
    return (owner[0] >= 0 && !owner_ready[0]) || (owner[1] >= 0 && !owner_ready[1]);
  endfunction

  task automatic wait_idle();
    while (cmds_sent < cmds_made || slot_cmd[0] >= 0 || slot_cmd[1] >= 0 || slot_cmd[2] >= 0
           || slot_cmd[3] >= 0)
      @(negedge clk);
  endtask

  initial begin
    int seed;
    int cut;

    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (32'(seed) * 32'h9E37_79B9);
    rst_n         = 1'b1;
    cmd_valid     = 1'b0;
    cmd_ready     = 1'b0;
    done_valid    = 1'b0;
    done_ready    = 1'b0;
    rd_req_ready  = 1'b0;
    rd_rsp_valid  = '0;
    wr_ready      = 1'b0;
    cmd           = '0;
    done          = '0;
    rd_rsp        = '0;
    cycle         = 0;
    slow          = 0;
    cmds_sent     = 0;
    cmds_made     = 0;
    cmds_done     = 0;
    cmds_lost     = 0;
    beats_checked = 0;
    stall_run     = 0;
    seen_release      = 0;
    seen_release_wait = 0;
    seen_abort_xlate  = 0;
    seen_abort_src    = 0;
    abort_lag_max     = 0;
    start_due     = -1;
    clear_state();
    cmds_lost = 0;
    find_ties();
    for (int n = 0; n < CMDS; n++) gen_cmd(n);

    // Reset falls after time zero so the asynchronous reset sees an edge
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (rd_req_valid || wr_valid || app_start_valid || app_claim_valid || app_wr_valid
        || app_ready_valid || abort != '0)
      $fatal(1, "outputs active in reset");
    rst_n = 1'b1;

    // Most commands with quick memory, then slow memory and back-pressure
    cmds_made = CMDS / 2;
    wait_idle();
    slow      = 1;
    cmds_made = CMDS - 40;
    wait_idle();
    slow      = 0;

    // Reset in the middle of an append, then the remaining commands
    cmds_made = CMDS - 20;
    do begin
      while (!in_progress()) @(negedge clk);
      cut = rnd_below(20);
      repeat (cut) @(negedge clk);
    end while (!in_progress());
    rst_n = 1'b0;
    @(negedge clk);
    if (rd_req_valid || wr_valid || app_start_valid || app_claim_valid || app_wr_valid
        || app_ready_valid)
      $fatal(1, "outputs active in reset");
    clear_state();
    cmds_made = cmds_sent;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    cmds_made = CMDS;
    wait_idle();

    $display("%0d commands done, %0d dropped by the reset, %0d cache writes checked", cmds_done,
             cmds_lost, beats_checked);
    $display(
        "appends: %0d FP8, %0d BF16, %0d high, %0d with saturation, %0d FP8 rows on the second page",
        seen_fp8, seen_bf16, seen_high, seen_sat, seen_two_page_fp8);
    $display("errors: %0d source, %0d block table, %0d page faults, %0d with partial writes",
             seen_src_err, seen_bt_err, seen_fault, seen_partial);
    $display("translation: %0d inline, %0d block table; %0d write stalls", seen_inline, seen_bt,
             seen_stall);
    $display("%0d commands with double rounding ties, %0d with two failing source beats", seen_tie,
             seen_two_err);
    $display("%0d cycles with both classes appending, reset %0d cycles into an append", seen_both,
             cut);
    $display("%0d source beats landed during their translation", seen_early);
    $display("%0d stores released at their owner's done, %0d with the other class waiting to claim",
             seen_release, seen_release_wait);
    $display("aborts: %0d at a failed translation, %0d at a source error, at most %0d cycles late",
             seen_abort_xlate, seen_abort_src, abort_lag_max);
    for (int t = 1; t <= 8; t++) if (seen_tokens[t] == 0) $fatal(1, "T = %0d never ran", t);
    for (int c = 0; c < 3; c++) if (seen_dcode[c] == 0) $fatal(1, "D = %0d never ran", 64 << c);
    if (seen_fp8 == 0 || seen_bf16 == 0 || seen_high == 0 || seen_sat == 0
        || seen_two_page_fp8 == 0 || seen_src_err == 0 || seen_bt_err == 0 || seen_fault == 0
        || seen_inline == 0 || seen_bt == 0 || seen_stall == 0 || seen_tie == 0
        || seen_two_err == 0 || seen_both == 0 || seen_early == 0 || seen_release == 0
        || seen_abort_xlate == 0 || seen_abort_src == 0)
      $fatal(1, "a case was never generated");
    $display("TEST PASSED");
    $finish;
  end

endmodule
