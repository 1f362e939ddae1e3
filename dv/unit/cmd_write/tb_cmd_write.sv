// =============================================================================
// tb_cmd_write.sv
// Command processor and write path unit testbench
// =============================================================================

`ifndef TB_CFG
`define TB_CFG EW_CFG_DEFAULT
`endif

module tb_cmd_write;
  import ew_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam ew_cfg_t CFG = `TB_CFG;
  localparam int MAX_CYCLES = 400000;
  localparam int WAIT_LIMIT = 20000;
  localparam int B_LATENCY = 100;
  localparam int SLOTS = CFG.cmd_slots;
  localparam int NORMAL_SLOTS = (SLOTS > 3) ? 3 : SLOTS - 1;

  // Memory map of the test
  localparam longint NRING_BASE = 64'h0000_1234_0001_0000;
  localparam longint HRING_BASE = 64'h0000_1234_0002_0000;
  localparam longint CRING_BASE = 64'h0000_1234_0003_0000;
  localparam longint OUT_BASE = 64'h0000_0042_0000_0000;
  localparam longint APP_BASE = 64'h0000_0077_0000_0000;

  // Options as BUILD reports them
  localparam bit [2:0] BUILD_BITS = {
    CFG.tree_en && EW_HAS_TREE, CFG.append_en && EW_HAS_APPEND, CFG.fp8_en && EW_HAS_FP8
  };

  // Reference model, used for the validation detail of invalid descriptors
  import "DPI-C" function void ew_model_reset();
  import "DPI-C" function void ew_model_mem_write32(
    input longint unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int ew_model_run(input longint unsigned desc_addr);
  import "DPI-C" function int unsigned ew_model_record(input int word);
  import "DPI-C" function void ew_model_set_build(
    input int fp8_en,
    input int append_en,
    input int tree_en
  );
  import "DPI-C" function void ew_model_set_part_default(input int unsigned pages);

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n_raw = 1'b1;
  logic   rst_n;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MAX_CYCLES)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  ew_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n_raw),
      .rst_no(rst_n)
  );

  // CSR port
  logic       [         11:0]               s_awaddr;
  logic                                     s_awvalid;
  logic                                     s_awready;
  logic       [         31:0]               s_wdata;
  logic       [          3:0]               s_wstrb;
  logic                                     s_wvalid;
  logic                                     s_wready;
  logic       [          1:0]               s_bresp;
  logic                                     s_bvalid;
  logic                                     s_bready;
  logic       [         11:0]               s_araddr;
  logic                                     s_arvalid;
  logic                                     s_arready;
  logic       [         31:0]               s_rdata;
  logic       [          1:0]               s_rresp;
  logic                                     s_rvalid;
  logic                                     s_rready;

  // Internal streams
  logic                                     rd_req_valid;
  logic                                     rd_req_ready;
  ew_rd_req_t                               rd_req;
  logic       [          1:0]               rd_rsp_valid;
  ew_rd_rsp_t [          1:0]               rd_rsp;
  logic                                     cmd_valid;
  logic                                     cmd_ready;
  ew_cmd_t                                  cmd;
  logic       [         15:0]               part_default;
  logic       [         31:0]               starve_limit;
  logic       [         15:0]               starve_pages;
  logic                                     done_valid;
  logic                                     done_ready;
  ew_done_t                                 done;
  logic                                     rec_valid;
  logic                                     rec_ready;
  ew_rec_t                                  rec;
  logic                                     rec_done;
  logic       [          1:0]               rec_resp;
  logic                                     irq;
  logic                                     wr_valid;
  logic                                     wr_ready;
  ew_wr_req_t                               wr;
  logic                                     app_start_valid;
  logic       [ EW_CMD_W-1:0]               app_start_cmd;
  logic                                     app_valid;
  logic                                     app_ready;
  ew_wr_req_t                               app_req;

  // Statistics
  logic                                     stat_busy;
  logic                                     stat_accept_high;
  logic       [ EW_CMD_W-1:0]               stat_accept_slot;
  logic                                     stat_retire;
  logic                                     stat_retire_high;
  logic       [          7:0]               stat_retire_status;
  logic       [         31:0]               stat_retire_sat;
  logic                                     stat_slot_free;
  logic       [ EW_CMD_W-1:0]               stat_free_slot;
  logic                                     stat_snapshot;
  logic                                     stat_clear;
  logic       [         11:2]               stat_addr;
  logic       [         31:0]               stat_data;
  logic       [          1:0]               ev_kv;
  logic       [          1:0]               ev_key;
  logic       [          1:0][EW_CMD_W-1:0] ev_key_slot;
  logic                                     ev_tracker;
  logic                                     ev_staging;
  logic                                     ev_output;

  // AXI4 write port
  logic       [  EW_ID_W-1:0]               awid;
  logic       [EW_ADDR_W-1:0]               awaddr;
  logic       [          7:0]               awlen;
  logic       [          2:0]               awsize;
  logic       [          1:0]               awburst;
  logic                                     awvalid;
  logic                                     awready;
  logic       [EW_DATA_W-1:0]               wdata;
  logic       [EW_STRB_W-1:0]               wstrb;
  logic                                     wlast;
  logic                                     wvalid;
  logic                                     wready;
  logic       [  EW_ID_W-1:0]               bid;
  logic       [          1:0]               bresp;
  logic                                     bvalid;
  logic                                     bready;

  ew_cmd_proc #(
      .CFG(CFG)
  ) u_cmd_proc (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axil_awaddr_i     (s_awaddr),
      .s_axil_awvalid_i    (s_awvalid),
      .s_axil_awready_o    (s_awready),
      .s_axil_wdata_i      (s_wdata),
      .s_axil_wstrb_i      (s_wstrb),
      .s_axil_wvalid_i     (s_wvalid),
      .s_axil_wready_o     (s_wready),
      .s_axil_bresp_o      (s_bresp),
      .s_axil_bvalid_o     (s_bvalid),
      .s_axil_bready_i     (s_bready),
      .s_axil_araddr_i     (s_araddr),
      .s_axil_arvalid_i    (s_arvalid),
      .s_axil_arready_o    (s_arready),
      .s_axil_rdata_o      (s_rdata),
      .s_axil_rresp_o      (s_rresp),
      .s_axil_rvalid_o     (s_rvalid),
      .s_axil_rready_i     (s_rready),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_ready_i      (rd_req_ready),
      .rd_req_o            (rd_req),
      .rd_rsp_valid_i      (rd_rsp_valid),
      .rd_rsp_i            (rd_rsp),
      .cmd_valid_o         (cmd_valid),
      .cmd_ready_i         (cmd_ready),
      .cmd_o               (cmd),
      .part_default_o      (part_default),
      .starve_limit_o      (starve_limit),
      .starve_pages_o      (starve_pages),
      .done_valid_i        (done_valid),
      .done_ready_o        (done_ready),
      .done_i              (done),
      .rec_valid_o         (rec_valid),
      .rec_ready_i         (rec_ready),
      .rec_o               (rec),
      .rec_done_i          (rec_done),
      .rec_resp_i          (rec_resp),
      .irq_o               (irq),
      .stat_busy_o         (stat_busy),
      .stat_accept_high_o  (stat_accept_high),
      .stat_accept_slot_o  (stat_accept_slot),
      .stat_retire_o       (stat_retire),
      .stat_retire_high_o  (stat_retire_high),
      .stat_retire_status_o(stat_retire_status),
      .stat_retire_sat_o   (stat_retire_sat),
      .stat_slot_free_o    (stat_slot_free),
      .stat_free_slot_o    (stat_free_slot),
      .stat_snapshot_o     (stat_snapshot),
      .stat_clear_o        (stat_clear),
      .stat_addr_o         (stat_addr),
      .stat_data_i         (stat_data)
  );

  ew_write_path #(
      .CFG(CFG)
  ) u_write_path (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .wr_valid_i       (wr_valid),
      .wr_ready_o       (wr_ready),
      .wr_i             (wr),
      .app_start_valid_i(app_start_valid),
      .app_start_cmd_i  (app_start_cmd),
      .app_valid_i      (app_valid),
      .app_ready_o      (app_ready),
      .app_i            (app_req),
      .rec_valid_i      (rec_valid),
      .rec_ready_o      (rec_ready),
      .rec_i            (rec),
      .rec_done_o       (rec_done),
      .rec_resp_o       (rec_resp),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .awid_o           (awid),
      .awaddr_o         (awaddr),
      .awlen_o          (awlen),
      .awsize_o         (awsize),
      .awburst_o        (awburst),
      .awvalid_o        (awvalid),
      .awready_i        (awready),
      .wdata_o          (wdata),
      .wstrb_o          (wstrb),
      .wlast_o          (wlast),
      .wvalid_o         (wvalid),
      .wready_i         (wready),
      .bid_i            (bid),
      .bresp_i          (bresp),
      .bvalid_i         (bvalid),
      .bready_o         (bready)
  );

  // Port events other than the descriptor read and the write port are random
  // pulses from the testbench
  ew_stats u_stats (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .retire_i        (stat_retire),
      .retire_high_i   (stat_retire_high),
      .retire_status_i (stat_retire_status),
      .retire_sat_i    (stat_retire_sat),
      .preempt_i       (1'b0),
      .resume_i        (1'b0),
      .rd_kv_burst_i   (ev_kv),
      .rd_beat_i       (rd_rsp_valid),
      .wr_beat_i       (wvalid && wready),
      .busy_i          (stat_busy),
      .stall_tracker_i (ev_tracker),
      .stall_staging_i (ev_staging),
      .stall_output_i  (ev_output),
      .accept_high_i   (stat_accept_high),
      .accept_slot_i   (stat_accept_slot),
      .key_issue_i     (ev_key),
      .key_issue_slot_i(ev_key_slot),
      .slot_free_i     (stat_slot_free),
      .free_slot_i     (stat_free_slot),
      .snapshot_i      (stat_snapshot),
      .clear_i         (stat_clear),
      .rd_addr_i       (stat_addr),
      .rd_data_o       (stat_data)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  int errors = 0;

  // Append coverage, counted inside the write path
  int cov_contend = 0;
  int cov_wr_wins = 0;
  int cov_app_wins = 0;
  int cov_app_bp = 0;
  int cov_app_b_err = 0;
  int cov_app_before_end = 0;
  int cov_app_after_end = 0;
  int cov_app_with_end = 0;
  int cov_app_half = 0;
  int cov_late_app_err = 0;
  int cov_late_out_err = 0;
  int cov_row_err = 0;
  bit cov_stat_sat = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR [%0d] %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Memory, 32-bit words by byte address / 4
  bit [31:0] mem[longint unsigned];

  function automatic bit [31:0] mem_rd(input longint unsigned addr);
    longint unsigned index = addr >> 2;
    return mem.exists(index) ? mem[index] : 32'd0;
  endfunction

  function automatic void mem_wr(input longint unsigned addr, input bit [31:0] data);
    mem[addr>>2] = data;
  endfunction

  // Error ranges [lo, hi) with their response
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
  } range_t;

  range_t rd_errors[$];
  range_t wr_errors[$];

  function automatic bit [1:0] range_resp(ref range_t list[$], input longint unsigned lo,
                                          input longint unsigned bytes);
    foreach (list[i]) begin
      if ((lo < list[i].hi) && (lo + bytes > list[i].lo)) begin
        return list[i].resp;
      end
    end
    return EW_RESP_OKAY;
  endfunction

  // Knobs
  int bp_percent = 30;  // chance of a low ready on AW, W and the read port
  bit sched_hold = 1'b0;
  bit consume_en = 1'b1;

  // ===========================================================================
  // Commands
  // ===========================================================================

  typedef struct {
    bit [31:0]       img[32];
    bit              high;
    longint unsigned slot_addr;
    bit              exp_valid;
    bit [31:0]       exp_detail;
    int              bursts;         // output bursts the scheduler writes
    bit              lse;            // plus one LSE beat
    ew_status_e      end_status;
    bit [31:0]       end_detail;
    bit [7:0]        end_flags;
    bit [15:0]       part_exp;
    bit              taken;
    bit              seen;
    longint          end_cycle;
    longint          last_b_cycle;
    int              open_bursts;
    int              slot;
    bit              app;            // an append stream runs beside the outputs
    bit              app_fp8;        // half-beat append writes
    int              app_beats;
    ew_status_e      app_status;
    bit [31:0]       app_detail;
    bit [31:0]       app_sat;
    int              app_order;      // 0 free, 1 APP_END first, 2 END first, 3 together
    longint          app_due;        // first cycle the stream may send
    int              app_delay;      // start delay after the handshake, -1 random
    bit              app_reverse;    // beats sent in reverse row order
    int              app_next;       // next request of the stream
    bit              app_sent;
    longint          app_end_cycle;  // APP_END taken inside the write path
    bit [1:0]        b_err;          // first failing B response of the command
    bit [1:0]        b_out_err;      // first failing output or LSE B
    bit [1:0]        b_app_err;      // first failing append B
  } tb_cmd_t;

  tb_cmd_t cmds                 [int];
  int      next_tag = 1;
  int      tb_part_default = 64;
  // Append share of the general traffic, set by +app_mix=N
  int      app_mix = 0;

  // Owner tag of each burst start address
  int      burst_owner          [longint unsigned];

  function automatic longint unsigned out_addr(input int tag);
    return OUT_BASE + (longint'(tag) << 14);
  endfunction

  // A valid attend descriptor at D = 128, G = 2, T = 1, L = 256
  function automatic void base_desc(input int tag, output bit [31:0] w[32]);
    longint unsigned base = out_addr(tag);
    for (int i = 0; i < 32; i++) w[i] = 0;
    w[0] = 32'h0100_0000 | 32'(tag & 16'hFFFF);
    w[1] = (32'd3 << 24) | (32'd12 << 16) | (32'd1 << 8) | (32'd1 << 4) | 32'd2;
    w[2] = 256;
    w[3] = 0;
    for (int i = 0; i < 4; i++) w[4+i] = 32'(100 * tag + i);
    w[8]  = 32'h0050_0000;
    w[9]  = 32'h0000_0011;  // bt_base
    w[10] = 32'h0060_0000;
    w[11] = 32'h0000_0022;  // k_base
    w[12] = 32'h0070_0000;
    w[13] = 32'h0000_0033;  // v_base
    w[14] = 32'h0080_0008;
    w[15] = 32'h0000_0044;  // scale_base
    w[16] = 32'h0090_0100;
    w[17] = 32'h0000_0055;  // q_addr
    w[18] = base[31:0];
    w[19] = base[63:32];  // o_addr
    w[20] = base[31:0] + 32'h2000;
    w[21] = base[63:32];  // lse_addr
    w[22] = 32'h00A0_0040;
    w[23] = 32'h0000_0066;  // app_addr
    w[24] = 32'h3FB8_AA3B;
    w[25] = 0;
    w[26] = 32'h0F07_0301;
    w[27] = 32'hFF7F_3F1F;
    w[28] = 32'h3F80_0000;
    w[29] = 32'h4000_0000;
    w[30] = 32'h4040_0000;
    w[31] = 32'h4080_0000;
  endfunction

  // Validation written from the descriptor rules of the interface
  function automatic bit [31:0] tb_rules(input bit [31:0] w[32]);
    bit [31:0] d = 0;
    int unsigned opcode = 32'(w[0][31:24]);
    bit [7:0] flags = w[0][23:16];
    int unsigned groups = 32'(w[1][3:0]);
    longint tokens = 64'(w[1][7:4]);
    int unsigned dcode = 32'(w[1][9:8]);
    int unsigned page_shift = 32'(w[1][21:16]);
    longint len = 64'(w[2]);
    longint window = 64'(w[25]);
    longint first = 64'(w[3][15:0]);
    longint start;
    longint fp;
    int unsigned block_log2;
    longint unsigned a[8];
    longint unsigned align[8];
    bit mis;
    if (opcode != 1) d[0] = 1;
    if (dcode > 2) d[1] = 1;
    if (groups < 1 || groups > 8) d[2] = 1;
    if (tokens < 1 || tokens > 8) d[3] = 1;
    if (len < 1 || len > 131072 || tokens > len) d[4] = 1;
    if (flags[2:1] == 3 || (flags[2:1] == 2 && !BUILD_BITS[2])) d[5] = 1;
    if ((flags[0] && !BUILD_BITS[0]) || (flags[4] && !BUILD_BITS[1])) d[6] = 1;
    if (flags[3] && window == 0) d[7] = 1;
    if (flags[3]) begin
      start = len - tokens - window + 1;
      fp = (start < 0) ? 0 : start / 16;
    end else begin
      fp = 0;
    end
    if (first != fp) d[8] = 1;
    for (int i = 0; i < 8; i++) a[i] = {w[8+2*i+1], w[8+2*i]};
    align = '{64, 512, 512, 8, 256, 256, 64, 64};
    mis   = 0;
    for (int i = 0; i < 8; i++) if (a[i] % align[i] != 0) mis = 1;
    block_log2 = 4 + 6 + dcode + (flags[0] ? 0 : 1);
    if (page_shift < block_log2) mis = 1;
    if (mis) d[9] = 1;
    for (int i = 0; i < 8; i++) if (a[i][63:48] != 0) d[10] = 1;
    return d;
  endfunction

  // Cross-check of an invalid descriptor's detail word with the model
  function automatic bit [31:0] model_detail(input bit [31:0] w[32], output int status);
    ew_model_reset();
    ew_model_set_build(int'(BUILD_BITS[0]), int'(BUILD_BITS[1]), int'(BUILD_BITS[2]));
    for (int i = 0; i < 32; i++) ew_model_mem_write32(64'h1000 + 4 * i, w[i]);
    status = ew_model_run(64'h1000);
    return ew_model_record(1);
  endfunction

  // Registers a command and computes every expected value
  function automatic int plan_cmd(input bit [31:0] w[32], input bit high, input int bursts,
                                  input bit lse, input ew_status_e end_status,
                                  input bit [31:0] end_detail, input bit [7:0] end_flags);
    tb_cmd_t c;
    int tag = 32'(w[0][15:0]);
    c.img = w;
    c.high = high;
    c.exp_detail = tb_rules(w);
    c.exp_valid = c.exp_detail == 0;
    c.bursts = bursts;
    c.lse = lse;
    c.end_status = end_status;
    c.end_detail = end_detail;
    c.end_flags = end_flags;
    c.part_exp = (w[3][31:16] == 0) ? 16'(tb_part_default) : w[3][31:16];
    c.taken = 0;
    c.seen = 0;
    c.end_cycle = -1;
    c.last_b_cycle = -1;
    c.open_bursts = 0;
    c.slot = -1;
    c.app = 0;
    c.app_fp8 = 0;
    c.app_beats = 0;
    c.app_status = EW_ST_OK;
    c.app_detail = 0;
    c.app_sat = 0;
    c.app_order = 0;
    c.app_due = 0;
    c.app_delay = -1;
    c.app_reverse = 0;
    c.app_next = 0;
    c.app_sent = 0;
    c.app_end_cycle = -1;
    c.b_err = EW_RESP_OKAY;
    c.b_out_err = EW_RESP_OKAY;
    c.b_app_err = EW_RESP_OKAY;
    if (!c.exp_valid) begin
      int st;
      bit [31:0] md = model_detail(w, st);
      if (st != int'(EW_ST_INVALID) || md != c.exp_detail) begin
        fail($sformatf(
             "tag %0d: model gives status %0d detail %h, testbench %h", tag, st, md, c.exp_detail));
      end
    end
    cmds[tag] = c;
    return tag;
  endfunction

  // Record words by the status precedence of the interface: a failed append,
  // then the END status, then a failed write
  function automatic bit [31:0] exp_word(input int tag, input int i);
    tb_cmd_t c = cmds[tag];
    bit [7:0] st;
    bit [31:0] det;
    bit [7:0] fl;
    bit [31:0] sat = 0;
    bit [1:0] wr_err = rule_wr_err(tag);
    if (!c.exp_valid) begin
      st  = 8'(EW_ST_INVALID);
      det = c.exp_detail;
      fl  = 0;
    end else if (c.app && c.app_status != EW_ST_OK) begin
      st  = 8'(c.app_status);
      det = c.app_detail;
      fl  = 0;
    end else begin
      if (c.app) sat = c.app_sat;
      fl = c.end_flags;
      if (sat != 0) fl[EW_CF_SATURATED] = 1'b1;
      if (c.end_status != EW_ST_OK) begin
        st  = 8'(c.end_status);
        det = c.end_detail;
      end else if (wr_err != EW_RESP_OKAY) begin
        st  = 8'(EW_ST_WRERR);
        det = 32'(wr_err);
      end else begin
        st  = 8'(EW_ST_OK);
        det = 0;
      end
    end
    case (i)
      0: return {fl, st, 16'(tag)};
      1: return det;
      2: return sat;
      default: return 0;
    endcase
  endfunction

  // ===========================================================================
  // Append streams
  // ===========================================================================

  function automatic longint unsigned app_addr(input int tag);
    return APP_BASE + (longint'(tag) << 16);
  endfunction

  // Beat k of a command's append stream, or its APP_END. An FP8 stream
  // writes the two halves of each 64-byte beat in turn. Fields the write
  // path must ignore carry junk.
  function automatic ew_wr_req_t app_request(input int tag, input int k);
    tb_cmd_t c = cmds[tag];
    longint unsigned a = app_addr(tag);
    ew_wr_req_t r = '0;
    r.cmd = EW_CMD_W'(c.slot);
    if (k < c.app_beats) begin
      r.kind  = EW_WR_DATA;
      r.addr  = EW_ADDR_W'(c.app_fp8 ? a + 64 * (k / 2) : a + 64 * k);
      r.first = 1'b1;
      r.last  = 1'b1;
      r.len   = 2'd0;
      r.strb  = '1;
      if (c.app_fp8) r.strb = (k % 2 == 1) ? {32'hFFFF_FFFF, 32'd0} : {32'd0, 32'hFFFF_FFFF};
      for (int j = 0; j < 16; j++) begin
        r.data[32*j+:32] = r.strb[4*j] ? {16'(tag), 8'(k), 8'h80 | 8'(j)} : 32'hBAD0_0000 | 32'(j);
      end
      r.status = EW_ST_PAGEFAULT;
      r.detail = 32'hDEAD_0F80 | 32'(k);
      r.flags = 8'hFF;
      r.sat_count = 32'h5A5A_0000 | 32'(k);
    end else begin
      r.kind = EW_WR_APP_END;
      r.status = c.app_status;
      r.detail = c.app_detail;
      r.sat_count = c.app_sat;
      r.flags = 8'hA5;
    end
    return r;
  endfunction

  // Beat k in row order is sent as request n of the stream
  function automatic int app_beat_at(input int tag, input int n);
    if (!cmds[tag].app_reverse || n >= cmds[tag].app_beats) return n;
    return cmds[tag].app_beats - 1 - n;
  endfunction

  // Detail of a write error by the interface rule: the first failing append
  // write in row order, else the first failing output or LSE write in issue
  // order
  function automatic bit [1:0] rule_app_err(input int tag);
    bit [1:0] r;
    if (!cmds[tag].app) return EW_RESP_OKAY;
    for (int k = 0; k < cmds[tag].app_beats; k++) begin
      ew_wr_req_t q = app_request(tag, k);
      r = range_resp(wr_errors, 64'(q.addr), 64);
      if (r != EW_RESP_OKAY) return r;
    end
    return EW_RESP_OKAY;
  endfunction

  function automatic bit [1:0] rule_out_err(input int tag);
    tb_cmd_t c = cmds[tag];
    longint unsigned o = {c.img[19], c.img[18]};
    longint unsigned lse_a = {c.img[21], c.img[20]};
    bit [1:0] r;
    for (int i = 0; i < c.bursts; i++) begin
      int len = (tag + i) % 4;
      r = range_resp(wr_errors, o + 256 * i, 64 * longint'(len) + 64);
      if (r != EW_RESP_OKAY) return r;
    end
    if (c.lse) return range_resp(wr_errors, lse_a, 64);
    return EW_RESP_OKAY;
  endfunction

  function automatic bit [1:0] rule_wr_err(input int tag);
    bit [1:0] r = rule_app_err(tag);
    return (r != EW_RESP_OKAY) ? r : rule_out_err(tag);
  endfunction

  // Failing response codes the plan puts on a command's writes, SLVERR in
  // bit 0 and DECERR in bit 1
  function automatic bit [1:0] planned_codes(input int tag);
    tb_cmd_t c = cmds[tag];
    longint unsigned o = {c.img[19], c.img[18]};
    longint unsigned lse_a = {c.img[21], c.img[20]};
    bit [1:0] codes = 0;
    bit [1:0] r;
    for (int i = 0; i < c.bursts; i++) begin
      r = range_resp(wr_errors, o + 256 * i, 64 * longint'((tag + i) % 4) + 64);
      if (r == EW_RESP_SLVERR) codes[0] = 1;
      if (r == EW_RESP_DECERR) codes[1] = 1;
    end
    if (c.lse) begin
      r = range_resp(wr_errors, lse_a, 64);
      if (r == EW_RESP_SLVERR) codes[0] = 1;
      if (r == EW_RESP_DECERR) codes[1] = 1;
    end
    for (int k = 0; k < c.app_beats; k++) begin
      ew_wr_req_t q = app_request(tag, k);
      r = range_resp(wr_errors, 64'(q.addr), 64);
      if (r == EW_RESP_SLVERR) codes[0] = 1;
      if (r == EW_RESP_DECERR) codes[1] = 1;
    end
    return codes;
  endfunction

  // Gives a planned command an append stream. Its descriptor carries the
  // append flag only where the build accepts it, because the write path
  // learns of an append from app_start alone.
  function automatic void plan_append(input int tag, input int beats, input bit fp8,
                                      input ew_status_e status, input bit [31:0] detail,
                                      input bit [31:0] sat, input int order);
    cmds[tag].app = 1;
    cmds[tag].app_beats = beats;
    cmds[tag].app_fp8 = fp8;
    cmds[tag].app_status = status;
    cmds[tag].app_detail = detail;
    cmds[tag].app_sat = sat;
    cmds[tag].app_order = order;
    cmds[tag].app_reverse = 0;
  endfunction

  // A random append: mostly OK, some page faults and read errors, FP8 or
  // BF16, with and without saturations
  function automatic void random_append(input int tag);
    int beats = 1 + $urandom % 16;
    bit fp8 = chance(50);
    int pick = $urandom % 10;
    ew_status_e st = EW_ST_OK;
    bit [31:0] det = 0;
    bit [31:0] sat = chance(40) ? 0 : (chance(20) ? 32'd1 : $urandom % (1 << 20));
    if (pick == 0) begin
      st  = EW_ST_PAGEFAULT;
      det = $urandom % 8192;
      if (chance(50)) beats = 0;
    end else if (pick == 1) begin
      st = EW_ST_RDERR;
      det = chance(50) ? 32'(EW_RESP_SLVERR) : 32'(EW_RESP_DECERR);
      beats = $urandom % 4;
    end
    if (!fp8 && st == EW_ST_OK) sat = 0;
    plan_append(tag, beats, fp8, st, det, sat, $urandom % 4);
    cmds[tag].app_reverse = chance(25);
  endfunction

  // ===========================================================================
  // Descriptor read port model
  // ===========================================================================

  typedef struct {
    longint unsigned addr;
    int              beats;
    bit [7:0]        tag;
    longint          due;
    bit [1:0]        resp;
  } rd_burst_t;

  rd_burst_t rd_queue  [2]                                            [$];
  int        rd_beat   [2];
  int        rd_req_log[$];  // ring of every request, 0 normal 1 high

  task automatic rd_port_step();
    if (!rst_n) begin
      rd_req_ready = 1'b0;
      rd_rsp_valid = '0;
      rd_rsp = '0;
      rd_queue[0].delete();
      rd_queue[1].delete();
      rd_beat = '{0, 0};
    end else begin
      rd_req_ready = !chance(bp_percent);
      for (int p = 0; p < 2; p++) begin
        rd_rsp_valid[p] = 1'b0;
        rd_rsp[p] = '0;
        if (rd_queue[p].size() > 0 && rd_queue[p][0].due <= cycle && !chance(10)) begin
          rd_burst_t b = rd_queue[p][0];
          longint unsigned a = b.addr + 64 * rd_beat[p];
          rd_rsp_valid[p] = 1'b1;
          rd_rsp[p].tag   = b.tag;
          rd_rsp[p].beat  = 2'(rd_beat[p]);
          rd_rsp[p].last  = rd_beat[p] == b.beats - 1;
          rd_rsp[p].resp  = range_resp(rd_errors, a, 64);
          for (int i = 0; i < 16; i++) rd_rsp[p].data[32*i+:32] = mem_rd(a + 4 * i);
        end
      end
      #4;
      if (rd_req_valid && rd_req_ready) begin
        rd_burst_t b;
        int p = int'(rd_req.addr[8]);
        b.addr  = 64'(rd_req.addr);
        b.beats = int'(rd_req.len) + 1;
        b.tag   = rd_req.tag;
        b.due   = cycle + 20 + (longint'($urandom) % 40);
        b.resp  = EW_RESP_OKAY;
        if (rd_req.addr[6:0] != 0 || rd_req.len != 1) begin
          fail($sformatf("descriptor read %h len %0d", rd_req.addr, rd_req.len));
        end
        rd_req_log.push_back(
            (64'(rd_req.addr) >= HRING_BASE && 64'(rd_req.addr) < CRING_BASE) ? 1 : 0);
        rd_queue[p].push_back(b);
      end
      for (int p = 0; p < 2; p++) begin
        if (rd_rsp_valid[p]) begin
          if (rd_rsp[p].last) begin
            void'(rd_queue[p].pop_front());
            rd_beat[p] = 0;
          end else begin
            rd_beat[p]++;
          end
        end
      end
    end
  endtask

  always begin
    @(negedge clk);
    rd_port_step();
  end

  // ===========================================================================
  // AXI4 write memory
  // ===========================================================================

  typedef struct {
    longint unsigned addr;
    int              beats;
    longint          valid_cycle;
  } aw_t;

  typedef struct {
    bit [EW_DATA_W-1:0] data;
    bit [EW_STRB_W-1:0] strb;
    bit                 last;
  } w_t;

  typedef struct {
    longint due;
    bit [1:0] resp;
    longint unsigned addr;
  } b_t;

  aw_t            aw_queue               [$];
  w_t             w_queue                [$];
  b_t             b_queue                [$];
  int             w_beat;
  longint         aw_seen_cycle;
  bit             aw_seen;
  longint         rec_latency_max = 0;
  int             rec_latency_count = 0;
  bit             measure_latency = 1'b0;

  // Failed record writes, by address
  bit     [255:0] failed_rec             [longint unsigned];

  task automatic wr_mem_step();
    if (!rst_n) begin
      awready = 1'b0;
      wready = 1'b0;
      bvalid = 1'b0;
      bid = '0;
      bresp = '0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      w_beat  = 0;
      aw_seen = 0;
    end else begin
      awready = !chance(bp_percent);
      wready = !chance(bp_percent);
      bvalid = (b_queue.size() > 0) && (b_queue[0].due <= cycle);
      bresp = bvalid ? b_queue[0].resp : 2'b00;
      bid = '0;
      #4;

      // AW
      if (awvalid && !aw_seen) begin
        aw_seen = 1;
        aw_seen_cycle = cycle;
      end
      if (awvalid && awready) begin
        aw_t a;
        a.addr = 64'(awaddr);
        a.beats = int'(awlen) + 1;
        a.valid_cycle = aw_seen_cycle;
        aw_seen = 0;
        if (awsize != 3'd6 || awburst != 2'b01 || awid != 0 || awlen > 3 || awaddr[5:0] != 0
            || (8'(awaddr[7:6]) + awlen) > 8'd3) begin
          fail($sformatf("AW addr %h len %0d size %0d burst %0d", awaddr, awlen, awsize, awburst));
        end
        aw_queue.push_back(a);
      end

      // W
      if (wvalid && wready) begin
        w_t b;
        b.data = wdata;
        b.strb = wstrb;
        b.last = wlast;
        w_queue.push_back(b);
      end

      // Bursts whose address and data are both in
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        aw_t a = aw_queue.pop_front();
        bit [1:0] resp = range_resp(wr_errors, a.addr, 64 * a.beats);
        bit is_rec = a.addr >= CRING_BASE && a.addr < CRING_BASE + 64'h10_0000;
        b_t bq;
        for (int k = 0; k < a.beats; k++) begin
          w_t b = w_queue.pop_front();
          if (b.last != (k == a.beats - 1)) fail($sformatf("WLAST at beat %0d of %h", k, a.addr));
          for (int i = 0; i < 16; i++) begin
            longint unsigned wa = a.addr + 64 * k + 4 * i;
            bit [31:0] old = mem_rd(wa);
            bit [31:0] nw = old;
            for (int j = 0; j < 4; j++) if (b.strb[4*i+j]) nw[8*j+:8] = b.data[32*i+8*j+:8];
            if (resp == EW_RESP_OKAY) mem_wr(wa, nw);
          end
          if (is_rec) begin
            int half = (b.strb == {32'hFFFF_FFFF, 32'd0}) ? 1 : 0;
            bit [31:0] r[8];
            int tag;
            if (b.strb != {32'hFFFF_FFFF, 32'd0} && b.strb != {32'd0, 32'hFFFF_FFFF}) begin
              fail($sformatf("record strobes %h", b.strb));
            end
            for (int i = 0; i < 8; i++) r[i] = b.data[256*half+32*i+:32];
            tag = int'(r[0][15:0]);
            if (resp != EW_RESP_OKAY) begin
              longint unsigned ra = a.addr + 32 * half;
              failed_rec[ra] = b.data[256*half+:256];
            end
            if (cmds.exists(
                    tag
                ) && cmds[tag].exp_valid && cmds[tag].last_b_cycle >= 0 && measure_latency) begin
              longint lat = a.valid_cycle - cmds[tag].last_b_cycle;
              if (lat > rec_latency_max) rec_latency_max = lat;
              rec_latency_count++;
            end
          end
        end
        bq.due  = cycle + longint'(B_LATENCY);
        bq.resp = resp;
        bq.addr = a.addr;
        b_queue.push_back(bq);
      end

      // B
      if (bvalid && bready) begin
        b_t bq = b_queue.pop_front();
        if (burst_owner.exists(bq.addr)) begin
          int tag = burst_owner[bq.addr];
          bit is_app = bq.addr >= APP_BASE && bq.addr < APP_BASE + 64'h1_0000_0000;
          cmds[tag].open_bursts--;
          cmds[tag].last_b_cycle = cycle;
          if (bq.resp[1] && cmds[tag].b_err == EW_RESP_OKAY) cmds[tag].b_err = bq.resp;
          if (bq.resp[1] && is_app && cmds[tag].b_app_err == EW_RESP_OKAY) begin
            cmds[tag].b_app_err = bq.resp;
            if (cmds[tag].b_out_err[1] && cmds[tag].b_out_err != bq.resp) cov_late_app_err++;
          end
          if (bq.resp[1] && !is_app && cmds[tag].b_out_err == EW_RESP_OKAY) begin
            cmds[tag].b_out_err = bq.resp;
            if (cmds[tag].b_app_err[1] && cmds[tag].b_app_err != bq.resp) cov_late_out_err++;
          end
          if (bq.resp[1] && is_app) cov_app_b_err++;
        end
      end
    end
  endtask

  always begin
    @(negedge clk);
    wr_mem_step();
  end

  // ===========================================================================
  // Scheduler stand-in
  // ===========================================================================

  ew_wr_req_t plan                  [$];
  bit         wr_taken = 1'b0;
  int         cur_tag = -1;
  int         taken_order           [$];

  // Append stand-in state. New commands get an append at the chance
  // app_percent.
  int         app_percent = 0;
  int         app_delay_max = 60;
  int         app_rate = 70;
  bit         app_taken = 1'b0;
  int         app_cur = -1;
  bit         app_start_next = 1'b0;
  int         app_start_slot = 0;
  int         app_active            [$];
  int         slot_tag              [int];

  function automatic void check_cmd(input ew_cmd_t c);
    int tag = int'(c.desc.tag);
    bit [31:0] w[32];
    ew_desc_t e;
    if (!cmds.exists(tag)) begin
      fail($sformatf("command with unknown tag %0d", tag));
      return;
    end
    if (!cmds[tag].exp_valid) fail($sformatf("invalid descriptor %0d reached the scheduler", tag));
    if (cmds[tag].taken) fail($sformatf("command %0d taken twice", tag));
    if (c.high != cmds[tag].high) fail($sformatf("command %0d class", tag));
    if (int'(c.slot) >= SLOTS) fail($sformatf("command %0d slot %0d", tag, c.slot));
    w = cmds[tag].img;
    e = '0;
    e.tag = w[0][15:0];
    e.opcode = w[0][31:24];
    e.fp8 = w[0][16];
    e.mask_mode = ew_mask_mode_e'(w[0][18:17]);
    e.window_en = w[0][19];
    e.append = w[0][20];
    e.groups = w[1][3:0];
    e.tokens = w[1][7:4];
    e.dcode = w[1][9:8];
    e.page_shift = w[1][21:16];
    e.scale_shift = w[1][29:24];
    e.len = w[2];
    e.first_page = w[3][15:0];
    e.part_pages = cmds[tag].part_exp;
    for (int i = 0; i < 4; i++) e.inline_page[i] = w[4+i];
    e.bt_base = {w[9][15:0], w[8]};
    e.k_base = {w[11][15:0], w[10]};
    e.v_base = {w[13][15:0], w[12]};
    e.scale_base = {w[15][15:0], w[14]};
    e.q_addr = {w[17][15:0], w[16]};
    e.o_addr = {w[19][15:0], w[18]};
    e.lse_addr = {w[21][15:0], w[20]};
    e.app_addr = {w[23][15:0], w[22]};
    e.scale_c = w[24];
    e.window = w[25];
    for (int i = 0; i < 8; i++) e.tree[i] = w[26+i/4][8*(i%4)+:8];
    e.k_inv[0] = w[28];
    e.v_inv[0] = w[29];
    e.k_inv[1] = w[30];
    e.v_inv[1] = w[31];
    if (e != c.desc) fail($sformatf("command %0d decoded fields differ", tag));
    cmds[tag].taken = 1;
    taken_order.push_back(tag);
  endfunction

  function automatic void make_plan(input int tag);
    tb_cmd_t c = cmds[tag];
    longint unsigned o = {c.img[19], c.img[18]};
    longint unsigned lse_a = {c.img[21], c.img[20]};
    ew_wr_req_t r;
    for (int i = 0; i < c.bursts; i++) begin
      int len = (tag + i) % 4;
      burst_owner[o+256*i] = tag;
      cmds[tag].open_bursts++;
      for (int k = 0; k <= len; k++) begin
        r = '0;
        r.kind = EW_WR_DATA;
        r.cmd = cmd.slot;
        r.addr = EW_ADDR_W'(o + 256 * i + 64 * k);
        r.first = k == 0;
        r.last = k == len;
        r.len = 2'(len);
        r.strb = '1;
        for (int j = 0; j < 16; j++) r.data[32*j+:32] = {16'(tag), 4'(i), 4'(k), 8'(j)};
        plan.push_back(r);
      end
    end
    if (c.lse) begin
      burst_owner[lse_a] = tag;
      cmds[tag].open_bursts++;
      r = '0;
      r.kind = EW_WR_DATA;
      r.cmd = cmd.slot;
      r.addr = EW_ADDR_W'(lse_a);
      r.first = 1;
      r.last = 1;
      r.len = 0;
      r.strb = 64'h0000_0000_0000_FFFF;
      for (int j = 0; j < 16; j++) r.data[32*j+:32] = {16'(tag), 16'hE000 + 16'(j)};
      plan.push_back(r);
    end
    r = '0;
    r.kind = EW_WR_END;
    r.cmd = cmd.slot;
    r.status = c.end_status;
    r.detail = c.end_detail;
    r.flags = c.end_flags;
    plan.push_back(r);
    cmds[tag].slot = int'(cmd.slot);
    slot_tag[int'(cmd.slot)] = tag;
    if (c.app) begin
      for (int k = 0; k < c.app_beats; k++) begin
        r = app_request(tag, k);
        burst_owner[64'(r.addr)] = tag;
        cmds[tag].open_bursts++;
      end
      cmds[tag].app_due = cycle + longint'($urandom % (app_delay_max + 1));
      if (c.app_delay >= 0) cmds[tag].app_due = cycle + longint'(c.app_delay);
      app_active.push_back(tag);
    end
  endfunction

  // The END of an append command waits for its append start, which may come
  // a cycle after the handshake, and for its APP_END where the plan says so.
  // To meet the APP_END inside the write path, the END follows its port
  // handshake by one cycle.
  function automatic bit end_held(input ew_wr_req_t r);
    if (r.kind != EW_WR_END || !cmds[cur_tag].app) return 0;
    case (cmds[cur_tag].app_order)
      1: return app_start_next || (cmds[cur_tag].app_end_cycle < 0);
      3: return app_start_next || !cmds[cur_tag].app_sent;
      default: return app_start_next;
    endcase
  endfunction

  task automatic sched_step();
    if (!rst_n) begin
      cmd_ready = 1'b0;
      wr_valid = 1'b0;
      wr_taken = 1'b0;
      wr = '0;
      plan.delete();
      cur_tag = -1;
      app_start_valid = 1'b0;
      app_start_cmd = '0;
      app_start_next = 1'b0;
    end else begin
      cmd_ready = (cur_tag < 0) && !sched_hold && chance(60);
      app_start_valid = app_start_next;
      app_start_cmd = EW_CMD_W'(app_start_slot);
      app_start_next = 1'b0;
      if (wr_taken) wr_valid = 1'b0;
      wr_taken = 1'b0;
      if (!wr_valid && plan.size() > 0 && !end_held(
              plan[0]
          ) && (chance(
              75
          ) || (plan[0].kind == EW_WR_END && cmds[cur_tag].app_order == 3))) begin
        wr_valid = 1'b1;
        wr = plan[0];
      end
      #4;
      if (trace && wr_valid)
        $display(
            "[%0d] wr kind %0d slot %0d addr %h first %0d ready %0d",
            cycle,
            wr.kind,
            wr.cmd,
            wr.addr,
            wr.first,
            wr_ready
        );
      if (wr_valid && wr_ready) begin
        if (wr.kind == EW_WR_END) begin
          cmds[cur_tag].end_cycle = cycle;
          cur_tag = -1;
        end
        void'(plan.pop_front());
        wr_taken = 1'b1;
      end
      if (cmd_valid && cmd_ready) begin
        check_cmd(cmd);
        cur_tag = int'(cmd.desc.tag);
        make_plan(cur_tag);

        // The append start comes in the cycle of the handshake or the next
        if (cmds[cur_tag].app) begin
          app_start_slot = int'(cmd.slot);
          if (chance(50)) begin
            app_start_valid = 1'b1;
            app_start_cmd   = cmd.slot;
          end else begin
            app_start_next = 1'b1;
          end
        end
      end
    end
  endtask

  // A stream may send once its delay has passed. An APP_END that must follow
  // the END waits for it, and one that goes with the END waits until the END
  // is next.
  function automatic bit app_eligible(input int tag);
    if (cycle < cmds[tag].app_due) return 0;
    if (cmds[tag].app_next < cmds[tag].app_beats) return 1;
    case (cmds[tag].app_order)
      2: return cmds[tag].end_cycle >= 0;
      3: return (cur_tag == tag) && (plan.size() == 1) && !wr_valid;
      default: return 1;
    endcase
  endfunction

  // Append writer stand-in: requests of the running streams in random
  // interleaving, each stream in its own order
  task automatic app_step();
    if (!rst_n) begin
      app_valid = 1'b0;
      app_req   = '0;
      app_taken = 1'b0;
      app_cur   = -1;
      app_active.delete();
    end else begin
      if (app_taken) app_valid = 1'b0;
      app_taken = 1'b0;
      if (!app_valid && app_active.size() > 0 && chance(app_rate)) begin
        int pick[$];
        foreach (app_active[i]) if (app_eligible(app_active[i])) pick.push_back(app_active[i]);
        if (pick.size() > 0) begin
          app_cur   = pick[$urandom%pick.size()];
          app_req   = app_request(app_cur, app_beat_at(app_cur, cmds[app_cur].app_next));
          app_valid = 1'b1;
        end
      end
      #4;
      if (app_valid && app_ready) begin
        if (app_req.kind == EW_WR_APP_END) begin
          int at[$] = app_active.find_first_index(x) with (x == app_cur);
          cmds[app_cur].app_sent = 1;
          app_active.delete(at[0]);
        end
        cmds[app_cur].app_next++;
        app_taken = 1'b1;
      end
    end
  endtask

  always begin
    @(negedge clk);
    app_step();
  end

  // Arbitration and APP_END order, seen inside the write path
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_write_path.wr_first && u_write_path.app_first) begin
        cov_contend++;
        if (u_write_path.data_take) cov_wr_wins++;
        if (u_write_path.app_data_take) cov_app_wins++;
      end
      if (app_valid && !app_ready) cov_app_bp++;
      if (u_write_path.app_data_take && u_write_path.app.strb != '1) cov_app_half++;
      if (u_write_path.app_end_take) begin
        automatic int sl = int'(u_write_path.app.cmd);
        automatic int tag = slot_tag[sl];
        cmds[tag].app_end_cycle = cycle;
        if (u_write_path.end_q[sl]) cov_app_after_end++;
        else if (u_write_path.end_take && int'(wr.cmd) == sl) cov_app_with_end++;
        else cov_app_before_end++;
      end
    end
  end

  always begin
    @(negedge clk);
    sched_step();
  end

  // Optional trace of the internal streams
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (rd_req_valid && rd_req_ready)
        $display("[%0d] rd_req %h tag %0d", cycle, rd_req.addr, rd_req.tag);
      if (cmd_valid && cmd_ready)
        $display("[%0d] cmd slot %0d high %0d tag %0d", cycle, cmd.slot, cmd.high, cmd.desc.tag);
      if (done_valid && done_ready)
        $display("[%0d] done slot %0d status %0d", cycle, done.cmd, done.status);
      if (rec_valid && rec_ready)
        $display("[%0d] rec %h tag %0d", cycle, rec.addr, rec.record[15:0]);
      if (rec_done) $display("[%0d] rec_done %0d", cycle, rec_resp);
      if (awvalid && awready) $display("[%0d] AW %h len %0d", cycle, awaddr, awlen);
      if (wvalid && wready) $display("[%0d] W last %0d", cycle, wlast);
      if (bvalid && bready) $display("[%0d] B %0d", cycle, bresp);
      if (u_write_path.aw_push || u_write_path.w_push)
        $display(
            "[%0d] push aw %0d w %0d addr %h awcnt %0d wcnt %0d rec_take %0d",
            cycle,
            u_write_path.aw_push,
            u_write_path.w_push,
            u_write_path.aw_in.addr,
            u_write_path.aw_count,
            u_write_path.w_count,
            u_write_path.rec_take
        );
      if (u_cmd_proc.acc_valid)
        $display(
            "[%0d] accept high %0d ok %0d detail %h tag %0d",
            cycle,
            u_cmd_proc.acc_high,
            u_cmd_proc.acc_ok,
            u_cmd_proc.acc_detail,
            u_cmd_proc.acc_desc.tag
        );
    end
  end

  // ===========================================================================
  // Reset checks
  // ===========================================================================

  task automatic reset_check_step();
    #4;
    if (!rst_n) begin
      if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || rd_req_valid
          || cmd_valid || done_valid || done_ready || rec_valid || rec_ready || rec_done
          || wr_ready || app_ready || awvalid || wvalid || bready) begin
        fail("a valid or ready output is high in reset");
      end
    end
  endtask

  always begin
    @(negedge clk);
    reset_check_step();
  end


  // ===========================================================================
  // Statistics reference
  // ===========================================================================

  // Expected live counts since the last clear, kept at each clock edge from
  // the same events the counters see
  longint unsigned stat_exp              [EW_STAT_COUNTERS];
  longint unsigned lat_exp_max;
  bit              stat_events_on = 1'b0;
  longint          last_high_beat = -1;
  bit              lat_running           [           SLOTS];
  longint          lat_start             [           SLOTS];

  typedef struct {
    longint due;
    int     slot;
  } key_issue_t;

  key_issue_t key_queue[$];

  function automatic void stat_exp_clear();
    foreach (stat_exp[i]) stat_exp[i] = 0;
    lat_exp_max = 0;
  endfunction

  // Random pulses on the events that have no source here, and key reads of
  // accepted commands, high or not
  always begin
    key_issue_t k;
    int p;
    @(negedge clk);
    ev_kv       = '0;
    ev_key      = '0;
    ev_key_slot = '0;
    ev_tracker  = 1'b0;
    ev_staging  = 1'b0;
    ev_output   = 1'b0;
    if (rst_n && stat_events_on) begin
      ev_kv      = {chance(20), chance(20)};
      ev_tracker = chance(10);
      ev_staging = chance(10);
      ev_output  = chance(10);
    end
    if (rst_n && key_queue.size() > 0 && key_queue[0].due <= cycle) begin
      k = key_queue.pop_front();
      p = $urandom % 2;
      ev_key[p] = 1'b1;
      ev_key_slot[p] = EW_CMD_W'(k.slot);
      if (chance(30)) begin
        ev_key[1-p] = 1'b1;
        ev_key_slot[1-p] = EW_CMD_W'(k.slot);
      end
    end
  end

  always @(posedge clk) begin
    int sl;
    longint unsigned lat;
    key_issue_t k;
    if (!rst_n) begin
      key_queue.delete();
      last_high_beat = -1;
      foreach (lat_running[i]) lat_running[i] = 0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (ev_kv[p]) stat_exp[EW_STAT_RD0_KV_BURSTS+p]++;
        if (rd_rsp_valid[p]) stat_exp[EW_STAT_RD0_BYTES+p] += 64;
        if (rd_rsp_valid[p] && rd_rsp[p].last && (rd_rsp[p].tag == 1)) last_high_beat = cycle;
      end
      if (wvalid && wready) stat_exp[EW_STAT_WR_BYTES] += 64;
      if (stat_busy) stat_exp[EW_STAT_BUSY]++;
      if (ev_tracker) stat_exp[EW_STAT_STALL_TRACKER]++;
      if (ev_staging) stat_exp[EW_STAT_STALL_STAGING]++;
      if (ev_output) stat_exp[EW_STAT_STALL_OUTPUT]++;

      // A key read ends the measurement of a running high command
      for (int p = 0; p < 2; p++) begin
        sl = int'(ev_key_slot[p]);
        if (ev_key[p] && lat_running[sl]) begin
          lat = longint'(cycle) - lat_start[sl];
          if (lat > lat_exp_max) lat_exp_max = lat;
        end
      end
      for (int p = 0; p < 2; p++) if (ev_key[p]) lat_running[int'(ev_key_slot[p])] = 0;
      if (stat_slot_free) lat_running[int'(stat_free_slot)] = 0;

      // Acceptance follows the last descriptor beat here by two cycles, which
      // is three after the beat at the AXI4 port in front of the read manager
      if (stat_accept_high) begin
        if (longint'(cycle) != last_high_beat + 2) begin
          fail($sformatf(
               "high descriptor accepted %0d cycles after its last beat",
               longint'(cycle) - last_high_beat
               ));
        end
        lat_running[int'(stat_accept_slot)] = 1;
        lat_start[int'(stat_accept_slot)]   = last_high_beat - 1;
      end
      if (cmd_valid && cmd_ready) begin
        k.due  = cycle + 2 + longint'($urandom % 40);
        k.slot = int'(cmd.slot);
        key_queue.push_back(k);
      end
    end
  end

  // Every copy against the reference, read LO then HI
  task automatic stat_read_all(output longint unsigned value[EW_STAT_COUNTERS],
                               output bit [31:0] lat_max);
    bit [31:0] lo;
    bit [31:0] hi;
    for (int i = 0; i < EW_STAT_COUNTERS; i++) begin
      csr_read(EW_CSR_STAT_BASE + 12'(8 * i), lo);
      csr_read(EW_CSR_STAT_BASE + 12'(8 * i + 4), hi);
      value[i] = {hi, lo};
    end
    csr_read(EW_CSR_STAT_HIGH_LAT_MAX, lat_max);
  endtask

  // ===========================================================================
  // CSR driver
  // ===========================================================================

  semaphore csr_lock = new(1);

  task automatic csr_write(input bit [11:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF);
    int aw_delay = $urandom % 3;
    int w_delay = $urandom % 3;
    csr_lock.get();
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        @(negedge clk);
        s_awaddr  = addr;
        s_awvalid = 1'b1;
        #4;
        while (!s_awready) begin
          @(negedge clk);
          #4;
        end
        @(negedge clk);
        s_awvalid = 1'b0;
      end
      begin
        repeat (w_delay) @(negedge clk);
        @(negedge clk);
        s_wdata  = data;
        s_wstrb  = strb;
        s_wvalid = 1'b1;
        #4;
        while (!s_wready) begin
          @(negedge clk);
          #4;
        end
        @(negedge clk);
        s_wvalid = 1'b0;
      end
    join
    s_bready = 1'b1;
    #4;
    while (!s_bvalid) begin
      @(negedge clk);
      #4;
    end
    if (s_bresp != EW_RESP_OKAY) fail($sformatf("CSR write %h answered %0d", addr, s_bresp));
    @(negedge clk);
    s_bready = 1'b0;
    csr_lock.put();
  endtask

  task automatic csr_read(input bit [11:0] addr, output bit [31:0] data);
    csr_lock.get();
    @(negedge clk);
    s_araddr  = addr;
    s_arvalid = 1'b1;
    #4;
    while (!s_arready) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    s_arvalid = 1'b0;
    s_rready  = 1'b1;
    #4;
    while (!s_rvalid) begin
      @(negedge clk);
      #4;
    end
    data = s_rdata;
    if (s_rresp != EW_RESP_OKAY) fail($sformatf("CSR read %h answered %0d", addr, s_rresp));
    @(negedge clk);
    s_rready = 1'b0;
    csr_lock.put();
  endtask

  task automatic csr_expect(input bit [11:0] addr, input bit [31:0] value, input string what);
    bit [31:0] d;
    csr_read(addr, d);
    if (d != value) fail($sformatf("%s: CSR %h reads %h, expected %h", what, addr, d, value));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ===========================================================================
  // Software
  // ===========================================================================

  // Ring state as software sees it
  int ring_size[2];
  int ring_tail[2];
  int cring_size;
  int cring_head;
  int records_seen;
  int records_failed;
  int stat_err_exp;
  longint unsigned stat_sat_exp;
  longint last_finish;
  bit [11:0] ring_reg[2] = '{EW_CSR_NRING_BASE_LO, EW_CSR_HRING_BASE_LO};
  longint unsigned ring_base[2] = '{NRING_BASE, HRING_BASE};

  // With low_bits set, every base is written with ones below its alignment
  task automatic setup_rings(input int nsize, input int hsize, input int csize,
                             input bit low_bits = 0);
    csr_write(EW_CSR_CTRL, 0);
    for (int r = 0; r < 2; r++) begin
      csr_write(ring_reg[r], ring_base[r][31:0] | (low_bits ? 32'h7F : 32'h0));
      csr_write(ring_reg[r] + 4, ring_base[r][63:32]);
      csr_write(ring_reg[r] + 8, (r == 0) ? nsize : hsize);
      ring_tail[r] = 0;
    end
    ring_size[0] = nsize;
    ring_size[1] = hsize;
    csr_write(EW_CSR_CRING_BASE_LO, CRING_BASE[31:0] | (low_bits ? 32'h1F : 32'h0));
    csr_write(EW_CSR_CRING_BASE_HI, CRING_BASE[63:32]);
    csr_write(EW_CSR_CRING_SIZE, csize);
    cring_size = csize;
    cring_head = 0;
    csr_write(EW_CSR_CTRL, 1);
  endtask

  // Writes a descriptor into its ring once there is room, then rings the doorbell
  task automatic submit(input int tag, input bit doorbell = 1);
    int r = int'(cmds[tag].high);
    bit [31:0] head;
    int n = 1 << ring_size[r];
    longint unsigned slot;
    int waited = 0;
    forever begin
      csr_read(ring_reg[r] + 12, head);
      if (((ring_tail[r] + 1) % n) != int'(head)) break;
      wait_cycles(20);
      waited += 20;
      if (waited > WAIT_LIMIT) $fatal(1, "ring %0d stays full", r);
    end
    slot = ring_base[r] + 128 * ring_tail[r];
    cmds[tag].slot_addr = slot;
    for (int i = 0; i < 32; i++) mem_wr(slot + 4 * i, cmds[tag].img[i]);
    ring_tail[r] = (ring_tail[r] + 1) % n;
    if (doorbell) csr_write(ring_reg[r] + 16, ring_tail[r]);
  endtask

  task automatic doorbell(input int r);
    csr_write(ring_reg[r] + 16, ring_tail[r]);
  endtask

  // The first failing response seen at the port must be one the plan put on
  // the command's writes
  function automatic void check_b_err(input int tag);
    bit [1:0] codes = planned_codes(tag);
    bit [1:0] got = cmds[tag].b_err;
    bit ok;
    case (got)
      EW_RESP_OKAY:   ok = codes == 0;
      EW_RESP_SLVERR: ok = codes[0];
      EW_RESP_DECERR: ok = codes[1];
      default:        ok = 0;
    endcase
    if (!ok) fail($sformatf("tag %0d: first failing B %0d, planned codes %b", tag, got, codes));
  endfunction

  // Reads and checks every record between head and tail
  task automatic consume();
    bit [31:0] tail;
    csr_read(EW_CSR_CRING_TAIL, tail);
    while (cring_head != int'(tail)) begin
      longint unsigned a = CRING_BASE + 32 * cring_head;
      bit [31:0] r[8];
      int tag;
      if (failed_rec.exists(a)) begin
        for (int i = 0; i < 8; i++) r[i] = failed_rec[a][32*i+:32];
        failed_rec.delete(a);
        records_failed++;
      end else begin
        for (int i = 0; i < 8; i++) r[i] = mem_rd(a + 4 * i);
      end
      tag = int'(r[0][15:0]);
      if (!cmds.exists(tag)) begin
        fail($sformatf("record %0d has unknown tag %0d", cring_head, tag));
      end else begin
        if (cmds[tag].seen) fail($sformatf("second record for tag %0d", tag));
        cmds[tag].seen = 1;
        for (int i = 0; i < 8; i++) begin
          if (r[i] != exp_word(tag, i)) begin
            fail($sformatf(
                 "record of tag %0d word %0d is %h, expected %h", tag, i, r[i], exp_word(tag, i)));
          end
        end
        r[0] = exp_word(tag, 0);
        r[2] = exp_word(tag, 2);
        if (r[0][23:16] != 0) stat_err_exp++;
        stat_exp[EW_STAT_SAT_ELEMS] += r[2];
        stat_sat_exp += r[2];
        stat_exp[cmds[tag].high?EW_STAT_CPL_HIGH : EW_STAT_CPL_NORMAL]++;
        case (r[0][23:16])
          8'(EW_ST_INVALID):   stat_exp[EW_STAT_ERR_INVALID]++;
          8'(EW_ST_PAGEFAULT): stat_exp[EW_STAT_ERR_PAGEFAULT]++;
          8'(EW_ST_RDERR):     stat_exp[EW_STAT_ERR_RDERR]++;
          8'(EW_ST_WRERR):     stat_exp[EW_STAT_ERR_WRERR]++;
          default:             ;
        endcase
        if (cmds[tag].exp_valid) begin
          longint fin = (cmds[tag].end_cycle > cmds[tag].last_b_cycle) ? cmds[tag].end_cycle
                                                                      : cmds[tag].last_b_cycle;
          if (cmds[tag].app_end_cycle > fin) fin = cmds[tag].app_end_cycle;
          if (cmds[tag].end_cycle < 0 || cmds[tag].open_bursts != 0
              || (cmds[tag].app && cmds[tag].app_end_cycle < 0)) begin
            fail($sformatf(
                 "record of tag %0d before its writes finished (END %0d, APP_END %0d, open %0d)",
                 tag,
                 cmds[tag].end_cycle,
                 cmds[tag].app_end_cycle,
                 cmds[tag].open_bursts
                 ));
          end
          if (cmds[tag].app) check_b_err(tag);
          if (cmds[tag].b_app_err[1] && cmds[tag].b_app_err != rule_app_err(tag)) cov_row_err++;
          if (fin < last_finish) fail($sformatf("record of tag %0d out of finishing order", tag));
          last_finish = fin;
        end
      end
      records_seen++;
      cring_head = (cring_head + 1) % (1 << cring_size);
    end
    csr_write(EW_CSR_CRING_HEAD, cring_head);
  endtask

  initial begin
    forever begin
      wait_cycles(40);
      if (consume_en && rst_n) consume();
    end
  end

  // Waits until every listed command has its record
  task automatic wait_records(input int tags[$]);
    int waited = 0;
    forever begin
      bit all = 1;
      foreach (tags[i]) if (!cmds[tags[i]].seen) all = 0;
      if (all) break;
      wait_cycles(50);
      waited += 50;
      if (waited > WAIT_LIMIT) begin
        foreach (tags[i]) if (!cmds[tags[i]].seen) $display("tag %0d has no record", tags[i]);
        $fatal(1, "records missing");
      end
    end
  endtask

  task automatic wait_idle();
    bit [31:0] s;
    int waited = 0;
    forever begin
      csr_read(EW_CSR_STATUS, s);
      if (!s[0]) break;
      wait_cycles(50);
      waited += 50;
      if (waited > WAIT_LIMIT) $fatal(1, "engine stays busy");
    end
  endtask

  // Output and LSE bytes of a finished command
  task automatic check_outputs(input int tag);
    tb_cmd_t c = cmds[tag];
    longint unsigned o = {c.img[19], c.img[18]};
    longint unsigned lse_a = {c.img[21], c.img[20]};
    for (int i = 0; i < c.bursts; i++) begin
      int len = (tag + i) % 4;
      bit [1:0] r = range_resp(wr_errors, o + 256 * i, 64 * longint'(len) + 64);
      for (int k = 0; k <= len; k++) begin
        for (int j = 0; j < 16; j++) begin
          bit [31:0] exp = (r == EW_RESP_OKAY) ? {16'(tag), 4'(i), 4'(k), 8'(j)} : 32'd0;
          bit [31:0] got = mem_rd(o + 256 * i + 64 * k + 4 * j);
          if (got != exp) begin
            fail($sformatf(
                 "tag %0d output burst %0d beat %0d word %0d: %h, expected %h",
                 tag,
                 i,
                 k,
                 j,
                 got,
                 exp
                 ));
          end
        end
      end
    end
    if (c.lse) begin
      bit [1:0] r = range_resp(wr_errors, lse_a, 64);
      for (int j = 0; j < 16; j++) begin
        bit [31:0] exp = (r == EW_RESP_OKAY && j < 4) ? {16'(tag), 16'hE000 + 16'(j)} : 32'd0;
        if (mem_rd(lse_a + 4 * j) != exp) fail($sformatf("tag %0d LSE word %0d", tag, j));
      end
    end
    if (c.app) check_append(tag);
  endtask

  // Append bytes: every beat in stream order, through its strobes, where its
  // write succeeded
  task automatic check_append(input int tag);
    tb_cmd_t c = cmds[tag];
    longint unsigned a = app_addr(tag);
    int span = c.app_fp8 ? (c.app_beats + 1) / 2 : c.app_beats;
    bit [7:0] img[longint unsigned];
    for (int k = 0; k < c.app_beats; k++) begin
      ew_wr_req_t q = app_request(tag, k);
      longint unsigned qa = 64'(q.addr);
      if (range_resp(wr_errors, qa, 64) != EW_RESP_OKAY) continue;
      for (int b = 0; b < 64; b++) if (q.strb[b]) img[qa+b] = q.data[8*b+:8];
    end
    for (longint unsigned wa = a; wa < a + 64 * longint'(span) + 64; wa += 4) begin
      bit [31:0] exp = 0;
      bit [31:0] got = mem_rd(wa);
      for (int b = 0; b < 4; b++) if (img.exists(wa + b)) exp[8*b+:8] = img[wa+b];
      if (got != exp) begin
        fail($sformatf("tag %0d append word at %h: %h, expected %h", tag, wa, got, exp));
      end
    end
  endtask

  // A valid command with the default write pattern, and an append stream at
  // the chance app_percent
  function automatic int new_cmd(input bit high, input int bursts = 2);
    bit [31:0] w[32];
    int tag = next_tag++;
    bit app = chance(app_percent);
    base_desc(tag, w);
    if (app && BUILD_BITS[1]) w[0][20] = 1'b1;
    void'(plan_cmd(w, high, bursts, 1'b1, EW_ST_OK, 0, 0));
    if (app) random_append(tag);
    return tag;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
  } reg_value_t;

  task automatic test_reset_values(input string what);
    reg_value_t t[$];
    t = '{
        '{EW_CSR_ID, EW_ID_VALUE},
        '{EW_CSR_VERSION, EW_VERSION_VALUE},
        '{EW_CSR_BUILD, {29'd0, BUILD_BITS}},
        '{EW_CSR_CTRL, 0},
        '{EW_CSR_STATUS, 0},
        '{EW_CSR_RESUME, 0},
        '{EW_CSR_NRING_BASE_LO, 0},
        '{EW_CSR_NRING_BASE_HI, 0},
        '{EW_CSR_NRING_SIZE, 1},
        '{EW_CSR_NRING_HEAD, 0},
        '{EW_CSR_NRING_TAIL, 0},
        '{EW_CSR_HRING_BASE_LO, 0},
        '{EW_CSR_HRING_BASE_HI, 0},
        '{EW_CSR_HRING_SIZE, 1},
        '{EW_CSR_HRING_HEAD, 0},
        '{EW_CSR_HRING_TAIL, 0},
        '{EW_CSR_CRING_BASE_LO, 0},
        '{EW_CSR_CRING_BASE_HI, 0},
        '{EW_CSR_CRING_SIZE, 1},
        '{EW_CSR_CRING_HEAD, 0},
        '{EW_CSR_CRING_TAIL, 0},
        '{EW_CSR_IRQ_STATUS, 0},
        '{EW_CSR_IRQ_ENABLE, 0},
        '{EW_CSR_ERR_CODE, 0},
        '{EW_CSR_ERR_ADDR_LO, 0},
        '{EW_CSR_ERR_ADDR_HI, 0},
        '{EW_CSR_PART_DEFAULT, 64},
        '{EW_CSR_STARVE_LIMIT, 10000},
        '{EW_CSR_STARVE_PAGES, 16},
        '{EW_CSR_STAT_DONE, 0},
        '{EW_CSR_STAT_ERR, 0},
        '{EW_CSR_STAT_SAT, 0},
        '{EW_CSR_STAT_CTRL, 0},
        '{EW_CSR_STAT_CPL_NORMAL, 0},
        '{EW_CSR_STAT_CPL_NORMAL + 4, 0},
        '{EW_CSR_STAT_RD0_BYTES, 0},
        '{EW_CSR_STAT_BUSY, 0},
        '{EW_CSR_STAT_STALL_OUTPUT + 4, 0},
        '{EW_CSR_STAT_HIGH_LAT_MAX, 0},
        '{12'h194, 0},
        '{12'h1FC, 0},
        '{12'h00C, 0},
        '{12'h0FC, 0},
        '{12'h400, 0},
        '{12'hFFC, 0}
    };
    foreach (t[i]) csr_expect(t[i].addr, t[i].value, what);
    if (irq) fail("irq_o high after reset");
    if (part_default != 16'd64) fail("part_default_o after reset");
  endtask

  task automatic test_csr_access();
    reg_value_t rw[$];
    bit [11:0] ro[$];
    bit [31:0] d;
    $display("[%0d] CSR access", cycle);

    // RW registers read back their implemented bits
    rw = '{
        '{EW_CSR_CTRL, 32'h1},
        '{EW_CSR_NRING_BASE_LO, 32'hFFFF_FF80},
        '{EW_CSR_NRING_BASE_HI, 32'hFFFF},
        '{EW_CSR_HRING_BASE_LO, 32'hFFFF_FF80},
        '{EW_CSR_HRING_BASE_HI, 32'hFFFF},
        '{EW_CSR_CRING_BASE_LO, 32'hFFFF_FFE0},
        '{EW_CSR_CRING_BASE_HI, 32'hFFFF},
        '{EW_CSR_IRQ_ENABLE, 32'h7},
        '{EW_CSR_PART_DEFAULT, 32'hFFFF},
        '{EW_CSR_STARVE_LIMIT, 32'hFFFF_FFFF},
        '{EW_CSR_STARVE_PAGES, 32'hFFFF}
    };
    foreach (rw[i]) begin
      csr_write(rw[i].addr, 32'hFFFF_FFFF);
      csr_expect(rw[i].addr, rw[i].value, "RW ones");
      csr_write(rw[i].addr, 32'h0);
      csr_expect(rw[i].addr, 32'h0, "RW zeros");
      csr_write(rw[i].addr, 32'hA5C3_9E71);
      csr_expect(rw[i].addr, 32'hA5C3_9E71 & rw[i].value, "RW pattern");
      csr_write(rw[i].addr, 32'h0);
    end

    // Byte strobes
    csr_write(EW_CSR_STARVE_LIMIT, 32'h1122_3344);
    csr_write(EW_CSR_STARVE_LIMIT, 32'hAABB_CCDD, 4'b0101);
    csr_expect(EW_CSR_STARVE_LIMIT, 32'h11BB_33DD, "strobes");
    csr_write(EW_CSR_STARVE_LIMIT, 32'hFFFF_FFFF, 4'b0000);
    csr_expect(EW_CSR_STARVE_LIMIT, 32'h11BB_33DD, "no strobes");

    // RO registers ignore writes
    ro = '{
        EW_CSR_ID,
        EW_CSR_VERSION,
        EW_CSR_BUILD,
        EW_CSR_STATUS,
        EW_CSR_NRING_HEAD,
        EW_CSR_HRING_HEAD,
        EW_CSR_CRING_TAIL,
        EW_CSR_ERR_CODE,
        EW_CSR_ERR_ADDR_LO,
        EW_CSR_ERR_ADDR_HI,
        EW_CSR_STAT_DONE,
        EW_CSR_STAT_ERR,
        EW_CSR_STAT_SAT,
        EW_CSR_RESUME,
        EW_CSR_STAT_CPL_NORMAL,
        EW_CSR_STAT_BUSY + 4,
        EW_CSR_STAT_HIGH_LAT_MAX,
        12'h1F0,
        12'h00C,
        12'h7F0
    };
    foreach (ro[i]) csr_write(ro[i], 32'hFFFF_FFFF);
    csr_expect(EW_CSR_ID, EW_ID_VALUE, "RO");
    csr_expect(EW_CSR_VERSION, EW_VERSION_VALUE, "RO");
    csr_expect(EW_CSR_STATUS, 0, "RO");
    csr_expect(EW_CSR_NRING_HEAD, 0, "RO");
    csr_expect(EW_CSR_CRING_TAIL, 0, "RO");
    csr_expect(EW_CSR_STAT_DONE, 0, "RO");
    csr_expect(EW_CSR_ERR_ADDR_LO, 0, "RO");
    csr_expect(EW_CSR_RESUME, 0, "WO");
    csr_expect(12'h7F0, 0, "unmapped");
    csr_expect(12'h1F0, 0, "unmapped in the statistics block");
    csr_expect(EW_CSR_STAT_CPL_NORMAL, 0, "RO");
    csr_expect(EW_CSR_STAT_BUSY + 4, 0, "RO");
    csr_expect(EW_CSR_STAT_HIGH_LAT_MAX, 0, "RO");

    // Sizes, indices and the enable lock
    csr_write(EW_CSR_NRING_SIZE, 3);
    csr_expect(EW_CSR_NRING_SIZE, 3, "size");
    csr_write(EW_CSR_NRING_TAIL, 32'h0000_FFFD);
    csr_expect(EW_CSR_NRING_TAIL, 5, "tail masked by size");
    csr_write(EW_CSR_NRING_SIZE, 0);
    csr_expect(EW_CSR_NRING_SIZE, 3, "size 0 ignored");
    csr_write(EW_CSR_NRING_SIZE, 17);
    csr_expect(EW_CSR_NRING_SIZE, 3, "size 17 ignored");
    csr_expect(EW_CSR_NRING_TAIL, 5, "tail kept by an ignored size");
    csr_write(EW_CSR_NRING_SIZE, 16);
    csr_expect(EW_CSR_NRING_TAIL, 0, "size write clears tail");
    csr_write(EW_CSR_NRING_TAIL, 32'h1_2345);
    csr_expect(EW_CSR_NRING_TAIL, 32'h2345, "16-bit tail");
    csr_write(EW_CSR_NRING_SIZE, 16);
    csr_write(EW_CSR_CRING_SIZE, 2);
    csr_write(EW_CSR_CRING_HEAD, 7);
    csr_expect(EW_CSR_CRING_HEAD, 3, "cring head masked");
    csr_write(EW_CSR_CTRL, 1);
    csr_write(EW_CSR_NRING_BASE_LO, 32'h0000_0F80);
    csr_write(EW_CSR_NRING_SIZE, 4);
    csr_write(EW_CSR_CRING_BASE_HI, 32'h0000_0077);
    csr_write(EW_CSR_CRING_SIZE, 5);
    csr_expect(EW_CSR_NRING_BASE_LO, 0, "base locked while enabled");
    csr_expect(EW_CSR_NRING_SIZE, 16, "size locked while enabled");
    csr_expect(EW_CSR_CRING_BASE_HI, 0, "cring base locked while enabled");
    csr_expect(EW_CSR_CRING_SIZE, 2, "cring size locked while enabled");
    csr_expect(EW_CSR_CRING_HEAD, 3, "cring head kept");
    csr_write(EW_CSR_CRING_HEAD, 1);
    csr_expect(EW_CSR_CRING_HEAD, 1, "cring head writable while enabled");
    csr_write(EW_CSR_CTRL, 0);
    csr_write(EW_CSR_NRING_SIZE, 1);
    csr_write(EW_CSR_CRING_SIZE, 1);
    csr_expect(EW_CSR_NRING_TAIL, 0, "size write clears tail");
    csr_expect(EW_CSR_CRING_HEAD, 0, "cring size write clears head");

    // W1C and interrupt without events
    csr_write(EW_CSR_IRQ_STATUS, 32'hFFFF_FFFF);
    csr_expect(EW_CSR_IRQ_STATUS, 0, "W1C");
    csr_read(EW_CSR_ID, d);
    csr_write(EW_CSR_STARVE_LIMIT, 10000);
    csr_write(EW_CSR_PART_DEFAULT, 64);
    csr_write(EW_CSR_STARVE_PAGES, 16);
  endtask

  // Base bits below the alignment read 0 and are ignored on write, so rings
  // set up with them fetch descriptors and write records at the aligned bases
  task automatic test_base_align();
    bit [11:0] lo [3] = '{EW_CSR_NRING_BASE_LO, EW_CSR_HRING_BASE_LO, EW_CSR_CRING_BASE_LO};
    bit [31:0] low[3] = '{32'h7F, 32'h7F, 32'h1F};
    $display("[%0d] ring base alignment bits", cycle);
    csr_write(EW_CSR_CTRL, 0);
    for (int i = 0; i < 3; i++) begin
      csr_write(lo[i], 32'h0);
      csr_write(lo[i], low[i]);
      csr_expect(lo[i], 0, "bits below the alignment");
      csr_write(lo[i], 32'hFFFF_FFFF, 4'b0001);
      csr_expect(lo[i], 32'hFF & ~low[i], "byte 0 above the alignment");
      csr_write(lo[i], 32'h1234_5600 | low[i], 4'b0011);
      csr_expect(lo[i], 32'h5600 & ~low[i], "bytes 1 and 0");
      csr_write(lo[i], 32'h0);
    end
    setup_rings(3, 2, 4, 1);
    csr_expect(EW_CSR_NRING_BASE_LO, NRING_BASE[31:0], "normal base with low bits");
    csr_expect(EW_CSR_HRING_BASE_LO, HRING_BASE[31:0], "high base with low bits");
    csr_expect(EW_CSR_CRING_BASE_LO, CRING_BASE[31:0], "completion base with low bits");
  endtask

  // One descriptor per rule, then several rules at once, mixed with valid ones
  task automatic test_rules();
    int tags[$];
    bit [31:0] w[32];
    bit [31:0] d;
    int tag;
    $display("[%0d] validation rules", cycle);
    for (int rule = 0; rule <= 15; rule++) begin
      tag = next_tag++;
      base_desc(tag, w);
      case (rule)
        0: w[0][31:24] = 8'h02;
        1: begin
          w[1][9:8]   = 3;
          w[1][21:16] = 14;
        end
        2: w[1][3:0] = 0;
        3: w[1][7:4] = 9;
        4: w[2] = 131073;
        5: w[0][18:17] = 3;
        6: begin
          // Holds while a build lacks the FP8 path or the append writer
          w[0][16] = 1;
          w[0][20] = 1;
          w[1][21:16] = 11;
        end
        7: begin
          w[0][19] = 1;
          w[25] = 0;
          w[3][15:0] = 16;  // (256 - 1 - 0 + 1) / 16
        end
        8: begin
          w[0][19] = 1;
          w[25] = 100;
          w[2] = 1000;
          w[1][7:4] = 4;
          w[3][15:0] = 55;  // floor((1000 - 4 - 100 + 1) / 16) = 56
        end
        9: w[18] = w[18] | 32'h40;
        10: w[23] = 32'h0001_0066;
        11: w[1][21:16] = 11;  // block of 16 x 128 x 2 bytes needs 12
        12: begin
          // Several rules at once
          w[0][31:24] = 0;
          w[1][3:0] = 15;
          w[2] = 0;
          w[9] = 32'hFFFF_0011;
          w[14] = 32'h0080_0004;
        end
        13: begin
          // Window with a start below zero: first page 0 is valid
          w[0][19] = 1;
          w[25] = 5000;
          w[3][15:0] = 0;
        end
        14: begin
          // Window start exactly on a page edge: (1000 - 1 - 7 + 1) / 16 = 62
          w[0][19] = 1;
          w[25] = 7;
          w[2] = 1000;
          w[3][15:0] = 62;
          w[3][31:16] = 5;
        end
        15: begin
          // T = L and FP8 with its smaller block
          w[1][7:4] = 8;
          w[2] = 8;
          w[0][16] = 1;
          w[1][21:16] = 11;
          w[0][18:17] = 2;
        end
        default: ;
      endcase
      tag = plan_cmd(w, rule % 2 == 1, 1, 1'b1, EW_ST_OK, 0, 0);
      tags.push_back(tag);
      submit(tag);
    end
    wait_records(tags);
    // Rule tests that hold in this build
    foreach (tags[i]) begin
      bit [31:0] want = (i == 11) ? 32'h200 : (32'd1 << i);
      if (i <= 11 && (i != 6 || BUILD_BITS[1:0] != 2'b11) && cmds[tags[i]].exp_detail != want) begin
        fail($sformatf(
             "rule %0d test does not fail exactly its rule: %h", i, cmds[tags[i]].exp_detail));
      end
    end
    foreach (tags[i]) if (cmds[tags[i]].exp_valid) check_outputs(tags[i]);
    csr_read(EW_CSR_STAT_ERR, d);
    if (d != 32'(stat_err_exp)) fail($sformatf("STAT_ERR %0d, expected %0d", d, stat_err_exp));
  endtask

  // Many commands through small rings, with wrap
  task automatic test_traffic(input int count, input bit measure);
    int tags[$];
    bit [31:0] d;
    if (measure) $display("[%0d] traffic, %0d commands, latency measured", cycle, count);
    else $display("[%0d] traffic, %0d commands", cycle, count);
    measure_latency = measure;
    for (int i = 0; i < count; i++) begin
      int tag = new_cmd(chance(30), 1 + $urandom % 4);
      tags.push_back(tag);
      submit(tag);
    end
    wait_records(tags);
    foreach (tags[i]) check_outputs(tags[i]);
    measure_latency = 0;
    csr_read(EW_CSR_IRQ_STATUS, d);
    if (!d[0]) fail("IRQ_STATUS[0] not set after records");
    csr_read(EW_CSR_STAT_DONE, d);
    if (d != 32'(records_seen)) fail($sformatf("STAT_DONE %0d, expected %0d", d, records_seen));
  endtask

  task automatic test_irq();
    bit [31:0] d;
    int tag;
    $display("[%0d] interrupt", cycle);
    wait_idle();
    csr_write(EW_CSR_IRQ_STATUS, 7);
    csr_expect(EW_CSR_IRQ_STATUS, 0, "cleared");
    wait_cycles(3);
    if (irq) fail("irq_o high with no status");
    csr_write(EW_CSR_IRQ_ENABLE, 1);
    tag = new_cmd(0, 1);
    submit(tag);
    wait_records('{tag});
    wait_cycles(3);
    if (!irq) fail("irq_o low with an enabled record status");
    csr_write(EW_CSR_IRQ_ENABLE, 6);
    wait_cycles(3);
    if (irq) fail("irq_o high with the record status masked");
    csr_write(EW_CSR_IRQ_ENABLE, 1);
    csr_write(EW_CSR_IRQ_STATUS, 1);
    wait_cycles(3);
    if (irq) fail("irq_o high after W1C");
    csr_write(EW_CSR_IRQ_ENABLE, 0);
  endtask

  task automatic test_high_first();
    int ntags[$];
    int htag;
    int first_log;
    $display("[%0d] high ring first", cycle);
    wait_idle();
    csr_write(EW_CSR_CTRL, 0);
    sched_hold = 1;
    for (int i = 0; i < 3; i++) begin
      ntags.push_back(new_cmd(0, 2));
      submit(ntags[i]);
    end
    htag = new_cmd(1, 2);
    submit(htag);
    first_log = rd_req_log.size();
    taken_order.delete();
    csr_write(EW_CSR_CTRL, 1);
    wait_cycles(400);
    // One slot is kept for the high class
    if (rd_req_log.size() != first_log + NORMAL_SLOTS + 1) begin
      fail($sformatf(
           "%0d descriptors fetched, expected %0d", rd_req_log.size() - first_log, NORMAL_SLOTS + 1
           ));
    end else if (rd_req_log[first_log] != 1) fail("normal ring fetched before the high ring");
    sched_hold = 0;
    ntags.push_back(htag);
    wait_records(ntags);
    if (taken_order.size() < 4 || taken_order[0] != htag) fail("high command not taken first");
    if (taken_order.size() > 1 && taken_order[1] != ntags[0]) fail("normal ring order");
    foreach (ntags[i]) check_outputs(ntags[i]);
  endtask

  task automatic test_cring_full();
    int tags[$];
    bit [31:0] d;
    int seen_before;
    $display("[%0d] completion ring full", cycle);
    wait_idle();
    consume_en = 0;
    wait_cycles(200);
    csr_write(EW_CSR_CTRL, 0);
    csr_write(EW_CSR_CRING_SIZE, 2);
    cring_size = 2;
    cring_head = 0;
    csr_write(EW_CSR_CTRL, 1);
    seen_before = records_seen;
    for (int i = 0; i < 6; i++) begin
      tags.push_back(new_cmd(0, 2));
      submit(tags[i]);
    end
    // Three records fit. As many more commands as the normal class has slots
    // run and write their outputs, and their records wait.
    wait_cycles(3000);
    csr_expect(EW_CSR_CRING_TAIL, 3, "tail with a full ring");
    csr_read(EW_CSR_STATUS, d);
    if (!d[0]) fail("not busy with records waiting");
    for (int i = 3; i < 6; i++) begin
      if (i >= 3 + NORMAL_SLOTS) begin
        if (cmds[tags[i]].taken) fail($sformatf("tag %0d fetched with no slot", tags[i]));
        continue;
      end
      if (cmds[tags[i]].end_cycle < 0 || cmds[tags[i]].open_bursts != 0) begin
        fail($sformatf("tag %0d did not finish its writes with the ring full", tags[i]));
      end else begin
        check_outputs(tags[i]);
      end
    end
    if (records_seen != seen_before) fail("records consumed while disabled");
    consume_en = 1;
    wait_records(tags);
    wait_idle();
    csr_write(EW_CSR_CTRL, 0);
    csr_write(EW_CSR_CRING_SIZE, 4);
    cring_size = 4;
    cring_head = 0;
    csr_write(EW_CSR_CTRL, 1);
  endtask

  task automatic test_write_errors();
    int tags[$];
    bit [31:0] w[32];
    int tag;
    bit [31:0] d;
    longint unsigned o;
    longint unsigned rec_addr;
    $display("[%0d] write errors", cycle);
    wait_idle();

    // SLVERR on the second output burst
    tag = next_tag++;
    base_desc(tag, w);
    o = out_addr(tag);
    wr_errors.push_back('{o + 256, o + 512, EW_RESP_SLVERR});
    tags.push_back(plan_cmd(w, 0, 3, 1, EW_ST_OK, 0, 8'h01));

    // DECERR on the LSE beat only
    tag = next_tag++;
    base_desc(tag, w);
    o = out_addr(tag);
    wr_errors.push_back('{o + 64'h2000, o + 64'h2040, EW_RESP_DECERR});
    tags.push_back(plan_cmd(w, 1, 2, 1, EW_ST_OK, 0, 0));

    // SLVERR then DECERR: the first response is reported
    tag = next_tag++;
    base_desc(tag, w);
    o = out_addr(tag);
    wr_errors.push_back('{o + 256, o + 320, EW_RESP_SLVERR});
    wr_errors.push_back('{o + 512, o + 576, EW_RESP_DECERR});
    wr_errors.push_back('{o + 64'h2000, o + 64'h2040, EW_RESP_DECERR});
    tags.push_back(plan_cmd(w, 0, 4, 1, EW_ST_OK, 0, 0));

    // A read-side error wins over a write error
    tag = next_tag++;
    base_desc(tag, w);
    o = out_addr(tag);
    wr_errors.push_back('{o, o + 64, EW_RESP_SLVERR});
    tags.push_back(plan_cmd(w, 0, 1, 0, EW_ST_PAGEFAULT, 7, 0));

    // An error command with no writes
    tag = next_tag++;
    base_desc(tag, w);
    tags.push_back(plan_cmd(w, 0, 0, 0, EW_ST_RDERR, 3, 8'h01));

    foreach (tags[i]) submit(tags[i]);
    wait_records(tags);
    foreach (tags[i]) check_outputs(tags[i]);

    // A failed record write still advances the tail
    wait_idle();
    csr_read(EW_CSR_CRING_TAIL, d);
    rec_addr = CRING_BASE + 32 * d;
    wr_errors.push_back('{rec_addr, rec_addr + 32, EW_RESP_SLVERR});
    csr_write(EW_CSR_IRQ_STATUS, 7);
    tag = new_cmd(0, 1);
    submit(tag);
    wait_records('{tag});
    if (records_failed != 1) fail("failed record not seen");
    csr_read(EW_CSR_IRQ_STATUS, d);
    if (d[2:0] != 3'b101) fail($sformatf("IRQ_STATUS %h after a failed record", d));
    csr_expect(EW_CSR_ERR_CODE, 32'h0000_0203, "record write error code");
    csr_expect(EW_CSR_ERR_ADDR_LO, rec_addr[31:0], "record write error address");
    csr_expect(EW_CSR_ERR_ADDR_HI, rec_addr[63:32], "record write error address");
    csr_read(EW_CSR_STAT_DONE, d);
    if (d != 32'(records_seen)) fail("STAT_DONE does not count the failed record");
    csr_read(EW_CSR_STAT_ERR, d);
    if (d != 32'(stat_err_exp)) fail($sformatf("STAT_ERR %0d, expected %0d", d, stat_err_exp));
    wr_errors.delete();
    csr_write(EW_CSR_IRQ_STATUS, 7);
  endtask

  task automatic test_read_error(input int r);
    int tags[$];
    bit [31:0] d;
    longint unsigned bad;
    bit [31:0] code;
    $display("[%0d] descriptor read error on ring %0d", cycle, r);
    wait_idle();
    csr_write(EW_CSR_IRQ_STATUS, 7);
    csr_write(EW_CSR_IRQ_ENABLE, 2);
    for (int i = 0; i < 3; i++) tags.push_back(new_cmd(r[0], 1));
    submit(tags[0]);
    wait_records('{tags[0]});
    bad = ring_base[r] + 128 * ring_tail[r];
    rd_errors.push_back('{bad + 64, bad + 128, (r == 0) ? EW_RESP_SLVERR : EW_RESP_DECERR});
    submit(tags[1], 0);
    submit(tags[2]);
    wait_cycles(600);
    code = (r == 0) ? 32'h0000_0201 : 32'h0000_0302;
    csr_read(EW_CSR_STATUS, d);
    if (d[2:1] != (r == 0 ? 2'b01 : 2'b10)) fail($sformatf("STATUS %h after a read error", d));
    csr_read(EW_CSR_IRQ_STATUS, d);
    if (d[1] != 1) fail("IRQ_STATUS[1] not set");
    if (!irq) fail("irq_o low after a ring halt");
    csr_expect(EW_CSR_ERR_CODE, code, "ring read error code");
    csr_expect(EW_CSR_ERR_ADDR_LO, bad[31:0], "ring read error address");
    csr_expect(EW_CSR_ERR_ADDR_HI, bad[63:32], "ring read error address");
    csr_expect(ring_reg[r] + 12, (ring_tail[r] + (1 << ring_size[r]) - 2) % (1 << ring_size[r]),
               "head stays at the failed descriptor");
    if (cmds[tags[1]].seen || cmds[tags[2]].seen) fail("records after a ring halt");
    rd_errors.delete();
    csr_write(EW_CSR_RESUME, 32'(1) << (r + 1));
    wait_records(tags);
    csr_read(EW_CSR_STATUS, d);
    if (d[2:1] != 0) fail("ring still halted after RESUME");
    csr_write(EW_CSR_IRQ_STATUS, 7);
    csr_write(EW_CSR_IRQ_ENABLE, 0);
  endtask


  // Append streams beside the output bursts: random traffic, then the
  // directed cases
  task automatic test_append(input int count, input int bp);
    int tags[$];
    int tag;
    bit [31:0] w[32];
    bit [31:0] d;
    longint unsigned a;
    longint unsigned o;
    int old_percent = app_percent;
    int old_bp = bp_percent;
    $display("[%0d] append streams, %0d commands, back-pressure %0d%%", cycle, count, bp);
    wait_drained();
    bp_percent  = bp;
    app_percent = 70;
    for (int i = 0; i < count; i++) begin
      tag = new_cmd(chance(30), $urandom % 4);
      if (chance(30)) random_wr_errors(tag);
      tags.push_back(tag);
      submit(tag);
    end
    wait_records(tags);
    foreach (tags[i]) check_outputs(tags[i]);
    tags.delete();

    // APP_END before, after and with END, in both classes and both formats
    for (int order = 1; order <= 3; order++) begin
      for (int i = 0; i < 2; i++) begin
        tag = new_cmd(i == 1, 2);
        plan_append(tag, 6 + i, i == 0, EW_ST_OK, 0, 32'(100 * order + i), order);
        tags.push_back(tag);
      end
    end

    // B errors on append beats: alone, after an output error, and SLVERR and
    // DECERR in one stream
    tag = new_cmd(0, 2);
    a   = app_addr(tag);
    plan_append(tag, 8, 0, EW_ST_OK, 0, 0, 0);
    wr_errors.push_back('{a + 128, a + 192, EW_RESP_SLVERR});
    tags.push_back(tag);
    tag = new_cmd(1, 1);
    a   = app_addr(tag);
    plan_append(tag, 6, 1, EW_ST_OK, 0, 77, 1);
    wr_errors.push_back('{a, a + 64, EW_RESP_DECERR});
    wr_errors.push_back('{out_addr(tag), out_addr(tag) + 64, EW_RESP_DECERR});
    tags.push_back(tag);
    tag = new_cmd(0, 0);
    a   = app_addr(tag);
    plan_append(tag, 10, 0, EW_ST_OK, 0, 0, 2);
    wr_errors.push_back('{a + 64, a + 128, EW_RESP_SLVERR});
    wr_errors.push_back('{a + 384, a + 448, EW_RESP_DECERR});
    tags.push_back(tag);

    // Write error detail across the streams. An append failure that returns
    // after an output failure still names the append.
    tag = new_cmd(0, 3);
    a   = app_addr(tag);
    o   = out_addr(tag);
    plan_append(tag, 8, 0, EW_ST_OK, 0, 0, 2);
    cmds[tag].app_delay = 400;
    wr_errors.push_back('{o, o + 64, EW_RESP_DECERR});
    wr_errors.push_back('{a + 448, a + 512, EW_RESP_SLVERR});
    tags.push_back(tag);

    // An output failure after an append failure does not replace it
    tag = new_cmd(1, 3);
    a   = app_addr(tag);
    o   = out_addr(tag);
    plan_append(tag, 2, 1, EW_ST_OK, 0, 9, 1);
    cmds[tag].app_delay = 0;
    wr_errors.push_back('{a, a + 64, EW_RESP_SLVERR});
    wr_errors.push_back('{o + 64'h2000, o + 64'h2040, EW_RESP_DECERR});
    tags.push_back(tag);

    // Append failures go by row, not by issue order, and still win over an
    // output failure
    tag = new_cmd(0, 1);
    a   = app_addr(tag);
    o   = out_addr(tag);
    plan_append(tag, 8, 0, EW_ST_OK, 0, 0, 0);
    cmds[tag].app_reverse = 1;
    wr_errors.push_back('{a + 64, a + 128, EW_RESP_DECERR});
    wr_errors.push_back('{a + 384, a + 448, EW_RESP_SLVERR});
    wr_errors.push_back('{o, o + 64, EW_RESP_SLVERR});
    tags.push_back(tag);
    tag = new_cmd(1, 0);
    a   = app_addr(tag);
    plan_append(tag, 12, 1, EW_ST_OK, 0, 4, 3);
    cmds[tag].app_reverse = 1;
    wr_errors.push_back('{a + 64, a + 128, EW_RESP_SLVERR});
    wr_errors.push_back('{a + 320, a + 384, EW_RESP_DECERR});
    tags.push_back(tag);

    // With a clean append the output failures keep their issue order
    tag = new_cmd(0, 3);
    o   = out_addr(tag);
    plan_append(tag, 6, 0, EW_ST_OK, 0, 0, 0);
    cmds[tag].app_delay = 0;
    wr_errors.push_back('{o + 256, o + 320, EW_RESP_SLVERR});
    wr_errors.push_back('{o + 512, o + 576, EW_RESP_DECERR});
    wr_errors.push_back('{o + 64'h2000, o + 64'h2040, EW_RESP_DECERR});
    tags.push_back(tag);

    // The END's read-side error still wins over a failed append write
    tag = next_tag++;
    base_desc(tag, w);
    void'(plan_cmd(w, 0, 1, 1'b1, EW_ST_PAGEFAULT, 32'd21, 8'h00));
    a = app_addr(tag);
    plan_append(tag, 4, 0, EW_ST_OK, 0, 0, 1);
    wr_errors.push_back('{a + 64, a + 128, EW_RESP_DECERR});
    tags.push_back(tag);

    // A failed append wins over the END's error and over write errors, with
    // flags and saturation count 0
    tag = next_tag++;
    base_desc(tag, w);
    void'(plan_cmd(w, 0, 1, 1'b0, EW_ST_RDERR, 32'(EW_RESP_DECERR), 8'h01));
    plan_append(tag, 0, 1, EW_ST_PAGEFAULT, 32'd1234, 32'd55, 0);
    tags.push_back(tag);
    tag = next_tag++;
    base_desc(tag, w);
    void'(plan_cmd(w, 1, 1, 1'b1, EW_ST_PAGEFAULT, 32'd9, 8'h01));
    a = app_addr(tag);
    plan_append(tag, 3, 0, EW_ST_RDERR, 32'(EW_RESP_SLVERR), 32'd8, 1);
    wr_errors.push_back('{a, a + 64, EW_RESP_DECERR});
    tags.push_back(tag);

    // A good append keeps the END's error and adds its saturation flag
    tag = next_tag++;
    base_desc(tag, w);
    void'(plan_cmd(w, 0, 1, 1'b1, EW_ST_PAGEFAULT, 32'd17, 8'h01));
    plan_append(tag, 4, 1, EW_ST_OK, 0, 32'hFFFF_FFFF, 2);
    tags.push_back(tag);
    tag = next_tag++;
    base_desc(tag, w);
    void'(plan_cmd(w, 1, 0, 1'b0, EW_ST_OK, 0, 8'h00));
    plan_append(tag, 2, 0, EW_ST_OK, 0, 32'd3, 0);
    tags.push_back(tag);

    foreach (tags[i]) submit(tags[i]);
    wait_records(tags);
    foreach (tags[i]) check_outputs(tags[i]);
    wr_errors.delete();
    wait_drained();
    csr_read(EW_CSR_STAT_SAT, d);
    if (64'(d) != ((stat_sat_exp > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : stat_sat_exp)) begin
      fail($sformatf("STAT_SAT %0d, expected %0d", d, stat_sat_exp));
    end
    csr_read(EW_CSR_STAT_ERR, d);
    if (d != 32'(stat_err_exp)) fail($sformatf("STAT_ERR %0d, expected %0d", d, stat_err_exp));
    app_percent = old_percent;
    bp_percent  = old_bp;
  endtask

  // Failing output, LSE and append writes of one command, with either code
  function automatic bit [1:0] random_code();
    return chance(50) ? EW_RESP_SLVERR : EW_RESP_DECERR;
  endfunction

  function automatic void random_wr_errors(input int tag);
    tb_cmd_t c = cmds[tag];
    longint unsigned o = out_addr(tag);
    for (int i = 0; i < c.bursts; i++) begin
      if (chance(30)) wr_errors.push_back('{o + 256 * i, o + 256 * i + 256, random_code()});
    end
    if (c.lse && chance(30)) wr_errors.push_back('{o + 64'h2000, o + 64'h2040, random_code()});
    for (int k = 0; k < c.app_beats; k++) begin
      if (chance(20)) begin
        ew_wr_req_t q = app_request(tag, k);
        wr_errors.push_back('{64'(q.addr), 64'(q.addr) + 64, random_code()});
      end
    end
  endfunction

  // Every append case must have happened by the end of the run
  function automatic void check_append_coverage();
    $display(
        "MEASURE append contention %0d (output won %0d, append won %0d), APP_END before END %0d, after %0d, same cycle %0d",
        cov_contend, cov_wr_wins, cov_app_wins, cov_app_before_end, cov_app_after_end,
        cov_app_with_end);
    $display("MEASURE append port back-pressure %0d cycles, half beats %0d, failed append B %0d",
             cov_app_bp, cov_app_half, cov_app_b_err);
    if (cov_wr_wins == 0 || cov_app_wins == 0) fail("the two streams never met at a burst start");
    if (cov_app_before_end == 0 || cov_app_after_end == 0 || cov_app_with_end == 0) begin
      fail("APP_END order not covered");
    end
    if (cov_app_bp == 0) fail("the append port was never back-pressured");
    if (cov_app_half == 0 || cov_app_b_err == 0) fail("half beats or append B errors not covered");
    $display(
        "MEASURE append B error after output error %0d, output after append %0d, row order %0d",
        cov_late_app_err, cov_late_out_err, cov_row_err);
    if (cov_late_app_err == 0 || cov_late_out_err == 0 || cov_row_err == 0) begin
      fail("write error detail orders not covered");
    end
    if (!cov_stat_sat) fail("no saturation count reached the statistics");
  endfunction

  // Waits until the engine is idle and software has read every record
  task automatic wait_drained();
    bit [31:0] tail;
    int waited = 0;
    wait_idle();
    forever begin
      csr_read(EW_CSR_CRING_TAIL, tail);
      if (int'(tail) == cring_head && key_queue.size() == 0) break;
      wait_cycles(50);
      waited += 50;
      if (waited > WAIT_LIMIT) $fatal(1, "records not drained");
    end
    wait_cycles(5);
  endtask

  function automatic void stat_compare(input string what,
                                       input longint unsigned got[EW_STAT_COUNTERS],
                                       input longint unsigned want[EW_STAT_COUNTERS],
                                       input bit [31:0] got_lat, input longint unsigned want_lat);
    for (int i = 0; i < EW_STAT_COUNTERS; i++) begin
      if (got[i] != want[i]) begin
        fail($sformatf("%s: statistics counter %0d is %0d, expected %0d", what, i, got[i], want[i]
             ));
      end
    end
    if (got_lat != want_lat) begin
      fail($sformatf("%s: high latency maximum %0d, expected %0d", what, got_lat, want_lat));
    end
  endfunction

  // Snapshot, clear, copy stability and a snapshot with clear under traffic
  task automatic test_stats();
    longint unsigned first[EW_STAT_COUNTERS];
    longint unsigned again[EW_STAT_COUNTERS];
    longint unsigned later[EW_STAT_COUNTERS];
    longint unsigned sum[EW_STAT_COUNTERS];
    longint unsigned zero[EW_STAT_COUNTERS];
    bit [31:0] lat_first;
    bit [31:0] lat_again;
    bit [31:0] lat_later;
    int tags[$];
    $display("[%0d] statistics", cycle);
    foreach (zero[i]) zero[i] = 0;

    // Quiet engine: a snapshot holds exactly the reference counts
    stat_events_on = 0;
    wait_drained();
    csr_write(EW_CSR_STAT_CTRL, 32'h1);
    stat_read_all(first, lat_first);
    stat_compare("snapshot", first, stat_exp, lat_first, lat_exp_max);
    if (first[EW_STAT_CPL_NORMAL] + first[EW_STAT_CPL_HIGH] != 64'(records_seen)) begin
      fail("records by class do not add up to STAT_DONE");
    end
    if (first[EW_STAT_SAT_ELEMS] != 0) cov_stat_sat = 1;
    csr_expect(EW_CSR_STAT_CTRL, 0, "STAT_CTRL reads 0");

    // Copies hold while counters run, and a write without strobe 0 does nothing
    stat_events_on = 1;
    for (int i = 0; i < 6; i++) begin
      tags.push_back(new_cmd(chance(50), 1 + $urandom % 3));
      submit(tags[i]);
    end
    csr_write(EW_CSR_STAT_CTRL, 32'h3, 4'b1110);
    wait_cycles(100);
    stat_read_all(again, lat_again);
    stat_compare("copies during traffic", again, first, lat_again, lat_first);

    // Snapshot with clear in mid-traffic, then a second snapshot once quiet:
    // the two add up to the reference with nothing lost or counted twice
    wait_cycles($urandom % 50);
    csr_write(EW_CSR_STAT_CTRL, 32'h3);
    stat_read_all(again, lat_again);
    for (int i = 0; i < 6; i++) begin
      tags.push_back(new_cmd(chance(50), 1 + $urandom % 3));
      submit(tags[6+i]);
    end
    wait_records(tags);
    stat_events_on = 0;
    wait_drained();
    csr_write(EW_CSR_STAT_CTRL, 32'h1);
    stat_read_all(later, lat_later);
    foreach (sum[i]) sum[i] = again[i] + later[i];
    stat_compare("snapshot and clear", sum, stat_exp,
                 (lat_again > lat_later) ? lat_again : lat_later, lat_exp_max);
    if (lat_exp_max == 0) fail("no high-class key read was measured");
    foreach (tags[i]) check_outputs(tags[i]);

    // Clear alone leaves the copies, and a snapshot after it reads zero
    csr_write(EW_CSR_STAT_CTRL, 32'h2);
    stat_exp_clear();
    stat_read_all(again, lat_again);
    stat_compare("copies after a clear", again, later, lat_again, lat_later);
    wait_cycles(10);
    csr_write(EW_CSR_STAT_CTRL, 32'h1);
    stat_read_all(again, lat_again);
    stat_compare("snapshot after a clear", again, zero, lat_again, 0);
  endtask

  // Base and size registers ignore writes while busy, even with the engine
  // disabled
  task automatic test_busy_lock();
    int tags[$];
    bit [31:0] d;
    $display("[%0d] ring registers locked while busy", cycle);
    wait_drained();
    sched_hold = 1;
    tags.push_back(new_cmd(0, 1));
    submit(tags[0]);
    wait_cycles(300);
    csr_write(EW_CSR_CTRL, 0);
    csr_read(EW_CSR_STATUS, d);
    if (!d[0]) fail("not busy with a command held");
    csr_write(EW_CSR_NRING_BASE_LO, 32'h0000_1F80);
    csr_write(EW_CSR_HRING_SIZE, 5);
    csr_write(EW_CSR_CRING_BASE_HI, 32'h0000_0077);
    csr_write(EW_CSR_CRING_SIZE, 6);
    csr_expect(EW_CSR_NRING_BASE_LO, NRING_BASE[31:0], "base locked while busy");
    csr_expect(EW_CSR_HRING_SIZE, ring_size[1], "size locked while busy");
    csr_expect(EW_CSR_CRING_BASE_HI, CRING_BASE[63:32], "cring base locked while busy");
    csr_expect(EW_CSR_CRING_SIZE, cring_size, "cring size locked while busy");
    csr_write(EW_CSR_CTRL, 1);
    sched_hold = 0;
    wait_records(tags);
    check_outputs(tags[0]);
  endtask

  // Reset with commands queued, running and writing, then a CSR access in the
  // first cycle after the synchronized release
  task automatic test_reset_traffic();
    bit [31:0] d;
    bit [31:0] id;
    $display("[%0d] reset under traffic", cycle);
    consume_en = 0;
    wait_cycles(200);
    app_percent = 100;
    app_delay_max = 150;
    app_rate = 15;
    for (int i = 0; i < 6; i++) submit(new_cmd(chance(30), 3), 1);
    wait_cycles(150 + $urandom % 100);
    for (
        int i = 0; i < 400 && !(app_active.size() > 0 && cmds[app_active[0]].app_next > 0); i++
    ) begin
      wait_cycles(1);
    end
    if (b_queue.size() == 0 && plan.size() == 0 && rd_queue[0].size() == 0
        && rd_queue[1].size() == 0) begin
      fail("no traffic in flight at the reset");
    end
    if (app_active.size() == 0) fail("no append stream in flight at the reset");
    csr_lock.get();
    @(negedge clk);
    rst_n_raw = 1'b0;
    wait_cycles(5);
    rst_n_raw = 1'b1;
    while (!rst_n) @(negedge clk);

    // First cycle out of reset
    s_araddr  = EW_CSR_ID;
    s_arvalid = 1'b1;
    s_awaddr  = EW_CSR_IRQ_ENABLE;
    s_awvalid = 1'b1;
    s_wdata   = 32'h5;
    s_wstrb   = 4'hF;
    s_wvalid  = 1'b1;
    s_rready  = 1'b1;
    s_bready  = 1'b1;
    fork
      begin
        #4;
        while (!s_arready) begin
          @(negedge clk);
          #4;
        end
        @(negedge clk);
        s_arvalid = 1'b0;
        #4;
        while (!s_rvalid) begin
          @(negedge clk);
          #4;
        end
        id = s_rdata;
        @(negedge clk);
        s_rready = 1'b0;
      end
      begin
        #4;
        while (!s_awready) begin
          @(negedge clk);
          #4;
        end
        @(negedge clk);
        s_awvalid = 1'b0;
      end
      begin
        #4;
        while (!s_wready) begin
          @(negedge clk);
          #4;
        end
        @(negedge clk);
        s_wvalid = 1'b0;
      end
      begin
        // BREADY is already high, so B may come and go before the read ends
        #4;
        while (!s_bvalid) begin
          @(negedge clk);
          #4;
        end
        @(negedge clk);
        s_bready = 1'b0;
      end
    join
    csr_lock.put();
    if (id != EW_ID_VALUE) fail($sformatf("ID read in the first cycle after reset: %h", id));
    csr_expect(EW_CSR_IRQ_ENABLE, 5, "write in the first cycle after reset");
    csr_write(EW_CSR_IRQ_ENABLE, 0);

    // Every register is back at reset, and the engine runs again
    test_reset_values("after reset");
    foreach (cmds[t]) cmds[t].seen = 1;
    burst_owner.delete();
    failed_rec.delete();
    records_seen   = 0;
    records_failed = 0;
    stat_err_exp   = 0;
    stat_sat_exp   = 0;
    stat_exp_clear();
    last_finish = 0;
    cring_head  = 0;
    cring_size  = 1;
    setup_rings(3, 2, 4);
    consume_en = 1;
    app_percent = 30;
    app_delay_max = 60;
    app_rate = 70;
    test_traffic(10, 0);
    app_percent = app_mix;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // A falling edge at time 1 resets the synchronizer before the first clock
  initial #1 rst_n_raw = 1'b0;

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    ew_model_set_part_default(64);
    s_awvalid = 0;
    s_wvalid = 0;
    s_arvalid = 0;
    s_bready = 0;
    s_rready = 0;
    s_awaddr = 0;
    s_araddr = 0;
    s_wdata = 0;
    s_wstrb = 0;
    records_seen = 0;
    records_failed = 0;
    stat_err_exp = 0;
    stat_sat_exp = 0;
    stat_exp_clear();
    void'($value$plusargs("app_mix=%d", app_mix));
    app_percent = app_mix;
    last_finish = 0;
    consume_en  = 0;

    wait_cycles(4);
    rst_n_raw = 1'b1;
    while (!rst_n) @(negedge clk);

    test_reset_values("reset");
    test_csr_access();
    test_base_align();
    consume_en = 1;
    tb_part_default = 64;
    test_rules();
    test_traffic(40, 0);

    bp_percent  = 0;
    app_percent = 0;
    test_traffic(12, 1);
    $display("MEASURE record_latency_max %0d cycles (last data B to record AWVALID, %0d records)",
             rec_latency_max, rec_latency_count);
    bp_percent  = 30;
    app_percent = app_mix;

    test_irq();
    test_high_first();
    test_cring_full();
    test_write_errors();
    test_read_error(0);
    test_read_error(1);

    // PART_DEFAULT is sampled at acceptance
    wait_idle();
    csr_write(EW_CSR_PART_DEFAULT, 9);
    tb_part_default = 9;
    test_traffic(6, 0);
    csr_write(EW_CSR_PART_DEFAULT, 64);
    tb_part_default = 64;

    test_busy_lock();
    test_append(30, 30);
    test_append(20, 75);
    test_stats();
    test_reset_traffic();
    test_stats();
    check_append_coverage();

    wait_idle();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
