// =============================================================================
// tb_kv_stage.sv
// KV staging buffer unit testbench
// =============================================================================

`ifndef TB_CFG
`define TB_CFG EW_CFG_DEFAULT
`endif

module tb_kv_stage;
  import ew_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam ew_cfg_t CFG = `TB_CFG;
  localparam int UNITS = CFG.stage_bytes / 256;
  localparam int WATCHDOG = 20000;
  localparam int MAX_CYCLES = 3000000;
  localparam int MAX_UNITS = 32;

  localparam int F_GOOD = 0;
  localparam int F_SLVERR = 1;
  localparam int F_DECERR = 2;
  localparam int F_STALE = 3;
  localparam int F_STALE_ERROR = 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic           [1:0]      stage_wr_valid;
  ew_stage_wr_t   [1:0]      stage_wr;
  logic           [1:0]      stage_done_valid;
  ew_stage_done_t [1:0]      stage_done;
  logic                      stage_page_valid;
  logic                      stage_page_ready;
  ew_stage_page_t            stage_page;
  logic           [1:0]      stage_free_valid;
  logic           [1:0][5:0] stage_free_units;
  logic                      key_valid;
  logic                      key_ready;
  ew_kchunk_t                key;
  logic                      val_valid;
  logic                      val_ready;
  ew_vchunk_t                val;
  logic                      scale_req_valid;
  logic                      scale_req_ready;
  ew_rd_req_t                scale_req;
  logic           [1:0]      scale_rsp_valid;
  ew_rd_rsp_t     [1:0]      scale_rsp;
  logic           [31:0]     key_kscale;
  logic           [31:0]     key_vscale;
  ew_cut_t                   cut;
  logic                      app_wr_valid;
  ew_app_wr_t                app_wr;
  logic                      app_ready_valid;
  ew_app_ready_t             app_ready;
  logic                      app_claim_valid;
  logic                      app_claim_high;

  ew_kv_stage #(
      .CFG         (CFG),
      .stage_wr_t  (ew_stage_wr_t),
      .stage_done_t(ew_stage_done_t),
      .stage_page_t(ew_stage_page_t),
      .kchunk_t    (ew_kchunk_t),
      .vchunk_t    (ew_vchunk_t),
      .app_wr_t    (ew_app_wr_t),
      .app_ready_t (ew_app_ready_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .stage_wr_valid_i  (stage_wr_valid),
      .stage_wr_i        (stage_wr),
      .stage_done_valid_i(stage_done_valid),
      .stage_done_i      (stage_done),
      .stage_page_valid_i(stage_page_valid),
      .stage_page_ready_o(stage_page_ready),
      .stage_page_i      (stage_page),
      .stage_free_valid_o(stage_free_valid),
      .stage_free_units_o(stage_free_units),
      .cut_i             (cut),
      .app_wr_valid_i    (app_wr_valid),
      .app_wr_i          (app_wr),
      .app_ready_valid_i (app_ready_valid),
      .app_ready_i       (app_ready),
      .app_claim_valid_i (app_claim_valid),
      .app_claim_high_i  (app_claim_high),
      .scale_req_valid_o (scale_req_valid),
      .scale_req_ready_i (scale_req_ready),
      .scale_req_o       (scale_req),
      .scale_rsp_valid_i (scale_rsp_valid),
      .scale_rsp_i       (scale_rsp),
      .key_valid_o       (key_valid),
      .key_ready_i       (key_ready),
      .key_o             (key),
      .key_kscale_o      (key_kscale),
      .key_vscale_o      (key_vscale),
      .val_valid_o       (val_valid),
      .val_ready_i       (val_ready),
      .val_o             (val)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  typedef int unsigned uint_t;

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_below(int n);
    return int'(rnd() % uint_t'(n));
  endfunction

  function automatic bit chance(int percent);
    return rnd_below(100) < percent;
  endfunction

  // ===========================================================================
  // Memory pattern and reference conversions
  // ===========================================================================

  function automatic int unsigned mix(int unsigned a, int unsigned b, int unsigned c);
    int unsigned h;
    h = (a * 32'h9E37_79B1) ^ ((b + 32'h7F4A_7C15) * 32'h85EB_CA77) ^ (c * 32'hC2B2_AE3D);
    h ^= h >> 15;
    h *= 32'h2C1B_3C6D;
    h ^= h >> 12;
    h *= 32'h297A_2D39;
    h ^= h >> 15;
    return h;
  endfunction

  // Each token draws a ceiling for its exponents (sometimes 0 or all ones) so
  // that the token maximum varies.
  function automatic int token_ceiling(int id, int side, int tok, int top);
    int unsigned c;
    c = mix(id, side, 1000 + tok);
    case (c % 8)
      0: return top;
      1: return 0;
      default: return int'((c >> 8) % uint_t'(top + 1));
    endcase
  endfunction

  function automatic logic [15:0] bf16_elem(int id, int side, int dcode, int e);
    int unsigned h;
    int          ceiling;
    int          exponent;
    h        = mix(id, side, e);
    ceiling  = token_ceiling(id, side, e / (64 << dcode), 255);
    exponent = int'(((h >> 8) & 255) % uint_t'(ceiling + 1));
    if ((h >> 28) == 0) exponent = ceiling;
    return {h[0], 8'(exponent), h[7:1]};
  endfunction

  function automatic logic [7:0] fp8_elem(int id, int side, int dcode, int e);
    int unsigned h;
    int          ceiling;
    int          magnitude;
    h         = mix(id, side, e);
    ceiling   = token_ceiling(id, side, e / (64 << dcode), 127);
    magnitude = int'(((h >> 8) & 127) % uint_t'(ceiling + 1));
    if ((h >> 28) == 0) magnitude = ceiling;
    return {h[0], 7'(magnitude)};
  endfunction

  // E4M3 to BF16 through the real value
  function automatic logic [15:0] ref_e4m3(logic [7:0] x);
    int          e;
    int          m;
    real         v;
    logic [63:0] b;
    e = int'(x[6:3]);
    m = int'(x[2:0]);
    if (e == 15 && m == 7) return 16'h7FC0;
    if (e == 0 && m == 0) return {x[7], 15'h0000};
    if (e == 0) v = real'(m) / 512.0;
    else v = (1.0 + real'(m) / 8.0) * (2.0 ** (e - 7));
    b = $realtobits(v);
    return {x[7], 8'(int'(b[62:52]) - 1023 + 127), b[51:45]};
  endfunction

  // One 64-bit word of the scale table line at a 64-byte aligned address
  function automatic logic [63:0] scale_word(logic [EW_ADDR_W-1:0] line, int word);
    return {mix(line[31:0], 32'(line[47:32]) + 32'(word), 77), mix(line[31:0] ^ 32'(word), 5, 99)};
  endfunction

  function automatic logic [EW_ADDR_W-1:0] scale_addr(ew_job_t job);
    return job.scale_base + (EW_ADDR_W'(job.ppage) << job.scale_shift);
  endfunction

  function automatic logic [EW_ADDR_W-1:0] scale_line(ew_job_t job);
    logic [EW_ADDR_W-1:0] a;
    a = scale_addr(job);
    return {a[EW_ADDR_W-1:6], 6'd0};
  endfunction

  function automatic logic [63:0] scale_pair(ew_job_t job);
    logic [EW_ADDR_W-1:0] a;
    a = scale_addr(job);
    return scale_word(scale_line(job), int'(a[5:3]));
  endfunction

  // ===========================================================================
  // Pages
  // ===========================================================================

  class page_c;
    int      id;
    ew_job_t job;
    int      dcode;
    bit      fp8;
    int      unit_count;
    int      base       [2];
    int      fault      [2] [MAX_UNITS];
    int      done_at    [2] [MAX_UNITS];
    bit      all_out    [2];
    bit      nodata_on  [2];
    bit      tok_nodata [2];
    bit      want_scale;
    int      scale_fault;
    int      scale_at;
    bit      stale;
    bit      must_cut;
    bit      wait_cut;
    bit      wait_clear;
    int      app;
  endclass

  page_c pages[$];

  // ===========================================================================
  // Appends
  // ===========================================================================

  // One append command: its rows go to the class's store between the claim
  // and the ready, and its tail pages read them from there.
  class app_c;
    int id;
    bit high;
    int cmd;
    bit fp8;
    int dcode;
    int tokens;
    bit fail;
    bit late;
    int state;  // 0 queued, 1 claimed, 2 ready, 3 released
    int pages[$];
    int writes[$];
    int claim_at;
    int ready_at;
    int last_write_at;
    int ready_delay;
    int start_delay;
  endclass

  localparam int APP_QUEUED = 0;
  localparam int APP_CLAIMED = 1;
  localparam int APP_READY = 2;
  localparam int APP_RELEASED = 3;

  app_c apps[$];
  int   app_owner      [2];
  int   app_slot       [2];
  int   app_write_pct;
  int   app_claim_pct;
  int   app_fail_pct;
  int   app_late_pct;
  int   app_empty_pct;
  bit   app_same_slot;
  int   n_skipped;
  int   n_reuse_wait;

  // Coverage
  int   n_app_data     [2] [3];
  int   n_app_second;
  int   n_app_fail_tok;
  int   n_app_nowait;
  int   n_app_early;
  int   n_app_after;
  int   n_app_collide;
  int   n_app_stale;
  int   n_app_both;

  function automatic int dim_of_page(page_c p);
    return 64 << p.dcode;
  endfunction

  function automatic int token_bytes(page_c p);
    return p.fp8 ? dim_of_page(p) : 2 * dim_of_page(p);
  endfunction

  // The fetch engine reads no burst whose tokens are all appended
  function automatic bit unit_skipped(page_c p, int u);
    int first_tok;
    int last_tok;
    if (!CFG.append_en || p.app < 0 || !p.job.app_here) return 1'b0;
    first_tok = (u * 256) / token_bytes(p);
    last_tok  = (u * 256 + 255) / token_bytes(p);
    return (first_tok >= int'(p.job.app_tok)) && (last_tok <= int'(p.job.tok_hi));
  endfunction

  function automatic logic [7:0] block_byte(page_c p, int side, int b);
    logic [15:0] v;
    if (p.fp8) return fp8_elem(p.id, side, p.dcode, b);
    v = bf16_elem(p.id, side, p.dcode, b / 2);
    return (b % 2 == 1) ? v[15:8] : v[7:0];
  endfunction

  function automatic logic [15:0] expect_elem(page_c p, int side, int e);
    if (p.fp8) return ref_e4m3(fp8_elem(p.id, side, p.dcode, e));
    return bf16_elem(p.id, side, p.dcode, e);
  endfunction

  function automatic logic [7:0] expect_kexp(page_c p, int tok);
    logic [ 7:0] top;
    logic [15:0] v;
    top = 8'h00;
    for (int i = 0; i < dim_of_page(p); i++) begin
      v = expect_elem(p, 0, tok * dim_of_page(p) + i);
      if (v[14:7] > top) top = v[14:7];
    end
    return top;
  endfunction

  // Append rows, drawn like page data from the command's own id
  function automatic logic [7:0] app_byte(app_c a, int side, int row, int b);
    logic [15:0] v;
    int          dim;
    dim = 64 << a.dcode;
    if (a.fp8) return fp8_elem(a.id, side, a.dcode, row * dim + b);
    v = bf16_elem(a.id, side, a.dcode, row * dim + b / 2);
    return (b % 2 == 1) ? v[15:8] : v[7:0];
  endfunction

  function automatic logic [15:0] app_expect_elem(app_c a, int side, int row, int e);
    int dim;
    dim = 64 << a.dcode;
    if (a.fp8) return ref_e4m3(fp8_elem(a.id, side, a.dcode, row * dim + e));
    return bf16_elem(a.id, side, a.dcode, row * dim + e);
  endfunction

  function automatic logic [7:0] app_expect_kexp(app_c a, int row);
    logic [ 7:0] top;
    logic [15:0] v;
    top = 8'h00;
    for (int i = 0; i < (64 << a.dcode); i++) begin
      v = app_expect_elem(a, 0, row, i);
      if (v[14:7] > top) top = v[14:7];
    end
    return top;
  endfunction

  // Store write {side, row, beat, half} of the append writer
  function automatic ew_app_wr_t app_write_of(app_c a, int code);
    ew_app_wr_t w;
    int         side;
    int         row;
    int         beat;
    int         half;
    side = code / 1000;
    row  = (code / 100) % 10;
    beat = (code / 10) % 10;
    half = code % 10;
    for (int i = 0; i < 16; i++) w.data[32*i+:32] = rnd();
    w.side = 1'(side);
    w.high = a.high;
    w.row  = 3'(row);
    w.beat = 3'(beat);
    w.half = (half == 2) ? 2'b11 : 2'(1 << half);
    for (int k = 0; k < 64; k++) begin
      if ((half == 2) || (k / 32 == half)) w.data[8*k+:8] = app_byte(a, side, row, 64 * beat + k);
    end
    return w;
  endfunction

  // Appended token of a page, -1 when the token is not appended
  function automatic int app_row_of(page_c p, int tok);
    if (p.app < 0 || !p.job.app_here) return -1;
    if (tok < int'(p.job.app_tok) || tok > int'(p.job.tok_hi)) return -1;
    return int'(p.job.app_row) + tok - int'(p.job.app_tok);
  endfunction

  // ===========================================================================
  // Phase settings
  // ===========================================================================

  int land_pct;
  int done_delay;
  int alloc_pct;
  int record_pct;
  int ready_pct   [2];
  int latency_min;
  int latency_max;
  bit hold_ready;
  bit single_land;
  bit late_fault;
  int fault_delay;
  int scale_ready_pct;
  int scale_fault_pct;
  int scale_latency_max;
  bit driving;

  // ===========================================================================
  // Fetch engine model
  // ===========================================================================

  typedef struct {
    int page;
    int side;
    int rel;
    int unit;
    int beat;
    int due;
  } burst_t;

  burst_t burst_q       [$];
  burst_t done_q        [$];

  int     cycle;
  int     cut_cmd;
  int     cut_marker;
  int     cut_wait;
  bit     cut_planned;
  bit     cut_cleared;
  int     cut_tokens    [2];
  int     cut_purged;
  int     cut_inflight;
  int     cut_scale_late;
  int     last_progress;
  int     next_alloc;
  int     next_record;
  bit     record_taken;
  int     head          [2];
  int     used          [2];
  int     dones_driven;
  int     dones_total;

  // Delivery tracking
  int     out_page      [2];
  int     out_tok       [2];
  int     out_chunk     [2];
  int     free_page     [2];
  int     fires         [2];
  int     first_fire    [2];
  int     last_fire     [2];
  int     lat_min;
  int     lat_max;
  int     lat_count;
  int     key_ready_run;
  int     errors;

  typedef struct {
    int page;
    int tag;
    int due;
  } scale_rsp_t;

  int         scale_order_q[$];
  scale_rsp_t scale_due_q  [$];
  int         scales_landed;

  function automatic void drive_scales();
    scale_req_ready = chance(scale_ready_pct);
    for (int port = 0; port < 2; port++) begin
      scale_rsp_valid[port] = 1'b0;
      scale_rsp[port]       = ew_rd_rsp_t'({16{rnd()}});
    end
    for (int port = 0; port < 2; port++) begin
      for (int i = 0; i < scale_due_q.size(); i++) begin
        if (scale_due_q[i].due <= cycle && chance(70)) begin
          page_c                p;
          logic [EW_ADDR_W-1:0] line;
          p    = pages[scale_due_q[i].page];
          line = scale_line(p.job);
          scale_rsp_valid[port]     = 1'b1;
          scale_rsp[port].tag       = EW_TAG_W'(scale_due_q[i].tag);
          scale_rsp[port].beat      = 2'd0;
          scale_rsp[port].last      = 1'b1;
          scale_rsp[port].resp      = (p.scale_fault == F_SLVERR) ? EW_RESP_SLVERR :
                                      (p.scale_fault == F_DECERR) ? EW_RESP_DECERR : EW_RESP_OKAY;
          for (int w = 0; w < 8; w++) scale_rsp[port].data[64*w+:64] = scale_word(line, w);
          p.scale_at    = cycle;
          if (p.stale && p.all_out[0]) cut_scale_late++;
          last_progress = cycle;
          scales_landed++;
          scale_due_q.delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic void clear_model();
    cut_planned = 1'b0;
    cut_cleared = 1'b0;
    cut         = '0;
    scale_order_q.delete();
    scale_due_q.delete();
    pages.delete();
    apps.delete();
    app_owner[0] = -1;
    app_owner[1] = -1;
    burst_q.delete();
    done_q.delete();
    next_alloc   = 0;
    next_record  = 0;
    record_taken = 1'b0;
    dones_driven = 0;
    dones_total  = 0;
    for (int s = 0; s < 2; s++) begin
      head[s]       = 0;
      used[s]       = 0;
      out_page[s]   = 0;
      out_tok[s]    = 0;
      out_chunk[s]  = 0;
      free_page[s]  = 0;
      fires[s]      = 0;
      first_fire[s] = -1;
      last_fire[s]  = -1;
    end
  endfunction

  function automatic void add_page(int dcode, bit fp8, bit empty, int fault_pct, int job_err_pct);
    page_c p;
    logic [$bits(ew_job_t)-1:0] raw;
    p = new();
    p.id = pages.size() + 1000 * rnd_below(1000);
    for (int i = 0; i < $bits(ew_job_t); i += 32) begin
      raw[i+:32] = rnd();
    end
    p.job       = ew_job_t'(raw);
    p.dcode     = dcode;
    p.fp8       = fp8;
    p.job.dcode = 2'(dcode);
    p.job.fp8   = fp8;
    p.job.err   = EW_ST_OK;
    p.job.susp  = 1'b0;
    p.job.app_here = 1'b0;
    p.job.app_tok  = '0;
    p.job.app_row  = '0;
    p.app          = -1;
    if (chance(job_err_pct)) begin
      p.job.err = chance(50) ? EW_ST_PAGEFAULT : EW_ST_RDERR;
    end
    p.unit_count = empty ? 0 : token_bytes(p) * 16 / 256;
    p.want_scale = CFG.fp8_en && fp8 && (p.unit_count != 0);
    p.scale_fault = (p.want_scale && chance(scale_fault_pct)) ? 1 + rnd_below(2) : F_GOOD;
    p.scale_at = -1;
    p.stale      = 1'b0;
    p.must_cut   = 1'b0;
    p.wait_cut   = 1'b0;
    p.wait_clear = 1'b0;
    for (int s = 0; s < 2; s++) begin
      p.base[s]       = 0;
      p.all_out[s]    = 1'b0;
      p.nodata_on[s]  = 1'b0;
      p.tok_nodata[s] = 1'b0;
      for (int u = 0; u < MAX_UNITS; u++) begin
        p.fault[s][u]   = F_GOOD;
        p.done_at[s][u] = -1;
      end
      if (p.unit_count > 0 && late_fault && chance(fault_pct)) begin
        p.fault[s][p.unit_count-1-rnd_below(2)] = 1 + rnd_below(4);
      end else if (p.unit_count > 0 && chance(fault_pct)) begin
        int n;
        n = 1 + rnd_below(2);
        for (int k = 0; k < n; k++) begin
          p.fault[s][rnd_below(p.unit_count)] = 1 + rnd_below(4);
        end
      end
    end
    pages.push_back(p);
  endfunction

  function automatic void add_random_pages(int n, int empty_pct, int fault_pct);
    for (int i = 0; i < n; i++) begin
      bit fp8;
      fp8 = CFG.fp8_en && chance(40);
      add_page(rnd_below(3), fp8, chance(empty_pct), fault_pct, 5);
    end
  endfunction

  // One command of the class: plain pages, then the one or two tail pages
  // that hold its T appended tokens at positions p0 to p0 + T - 1 of the first
  function automatic void add_app_cmd(bit high, int cmd, int plain, int dcode, bit fp8,
                                      int tokens, int p0, int fault_pct);
    app_c a;
    int   pages_n;
    a             = new();
    a.id          = 7000 + apps.size() + 1000 * rnd_below(1000);
    a.high        = high;
    a.cmd         = cmd;
    a.fp8         = fp8;
    a.dcode       = dcode;
    a.tokens      = tokens;
    a.fail        = chance(app_fail_pct);
    a.late        = chance(app_late_pct);
    a.state       = APP_QUEUED;
    a.claim_at    = -1;
    a.ready_at    = -1;
    a.last_write_at = -1;
    a.ready_delay = rnd_below(4);
    a.start_delay = a.late ? rnd_below(200) : rnd_below(30);
    pages_n       = (p0 + tokens > 16) ? 2 : 1;
    for (int i = 0; i < plain + pages_n; i++) begin
      page_c p;
      bit    empty;
      empty = (i >= plain) && chance(app_empty_pct);
      add_page(dcode, fp8, empty, fault_pct, 0);
      p            = pages[pages.size()-1];
      p.job.cmd    = EW_CMD_W'(cmd);
      p.job.high   = high;
      p.job.tok_hi = 4'd15;
      if (empty) begin
        p.job.err        = chance(50) ? EW_ST_PAGEFAULT : EW_ST_RDERR;
        p.job.err_detail = rnd();
      end
      if (i >= plain) begin
        p.app          = apps.size();
        p.job.app_here = 1'b1;
        if (i == plain) begin
          p.job.app_tok = 4'(p0);
          p.job.app_row = 3'd0;
          if (pages_n == 1) p.job.tok_hi = 4'(p0 + tokens - 1);
        end else begin
          p.job.app_tok = 4'd0;
          p.job.app_row = 3'(16 - p0);
          p.job.tok_hi  = 4'(p0 + tokens - 17);
        end
        a.pages.push_back(pages.size() - 1);
      end
    end
    // Rows in writer order or shuffled, keys and values mixed
    for (int side = 0; side < 2; side++) begin
      for (int row = 0; row < tokens; row++) begin
        for (int k = 0; k < (2 << dcode); k++) begin
          if (fp8) a.writes.push_back(1000 * side + 100 * row + 10 * (k / 2) + (k % 2));
          else a.writes.push_back(1000 * side + 100 * row + 10 * k + 2);
        end
      end
    end
    if (chance(50)) a.writes.shuffle();
    if (a.fail) begin
      int keep;
      keep = rnd_below(a.writes.size() + 1);
      while (a.writes.size() > keep) void'(a.writes.pop_back());
    end
    apps.push_back(a);
  endfunction

  // Slots of one class alternate, so the next append never finds the store
  // still holding its own slot
  function automatic int next_app_slot(bit high);
    if (app_same_slot) return app_slot[high];
    app_slot[high] = (app_slot[high] % 2 == 0) ? app_slot[high] + 1 : app_slot[high] - 1;
    return app_slot[high];
  endfunction

  // Commands of both classes, about half of them with an append
  function automatic void add_app_mix(int n, int app_pct, int fault_pct);
    for (int i = 0; i < n; i++) begin
      bit high;
      bit fp8;
      int tokens;
      high   = chance(50);
      fp8    = CFG.fp8_en && chance(50);
      tokens = 1 + rnd_below(8);
      if (chance(app_pct)) begin
        add_app_cmd(high, next_app_slot(high), rnd_below(3), rnd_below(3), fp8, tokens,
                    chance(30) ? 16 - tokens + rnd_below(tokens) : rnd_below(17 - tokens),
                    fault_pct);
      end else begin
        add_random_pages(1 + rnd_below(2), 5, fault_pct);
      end
    end
  endfunction

  function automatic bit app_pages_out(app_c a);
    foreach (a.pages[i]) begin
      if (!pages[a.pages[i]].all_out[0] || !pages[a.pages[i]].all_out[1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit app_pages_landed(app_c a);
    foreach (a.pages[i]) begin
      page_c p;
      p = pages[a.pages[i]];
      if (a.pages[i] >= next_alloc) return 1'b0;
      for (int s = 0; s < 2; s++) begin
        for (int u = 0; u < p.unit_count; u++) begin
          if (p.done_at[s][u] < 0 && !unit_skipped(p, u)) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Claim, store writes and ready of the append writer model. The store of a
  // class is released when its command's pages are all delivered.
  function automatic void drive_app();
    int order[2];
    app_claim_valid = 1'b0;
    app_claim_high  = 1'(rnd());
    app_ready_valid = 1'b0;
    app_ready       = ew_app_ready_t'(rnd());
    app_wr_valid    = 1'b0;
    for (int i = 0; i < 16; i++) app_wr.data[32*i+:32] = rnd();
    app_wr.side = 1'(rnd());
    app_wr.high = 1'(rnd());
    app_wr.row  = 3'(rnd());
    app_wr.beat = 3'(rnd());
    app_wr.half = 2'(rnd());
    order[0] = rnd_below(2);
    order[1] = 1 - order[0];

    // The owner's done releases the store on the claim port, and no claim
    // shares that cycle
    for (int c = 0; c < 2; c++) begin
      if (!app_claim_valid && app_owner[c] >= 0 && apps[app_owner[c]].state == APP_READY &&
          app_pages_out(apps[app_owner[c]])) begin
        apps[app_owner[c]].state = APP_RELEASED;
        app_owner[c]    = -1;
        app_claim_valid = 1'b1;
        app_claim_high  = 1'(c);
      end
    end

    // Claim
    foreach (order[k]) begin
      int c;
      c = order[k];
      if (app_claim_valid) break;
      if (app_owner[c] < 0 && chance(app_claim_pct)) begin
        foreach (apps[i]) begin
          if (apps[i].high == 1'(c) && apps[i].state == APP_QUEUED) begin
            app_claim_valid  = 1'b1;
            app_claim_high   = 1'(c);
            apps[i].state    = APP_CLAIMED;
            apps[i].claim_at = cycle;
            if (app_same_slot && apps[i].pages[0] < next_record) n_reuse_wait++;
            app_owner[c]     = i;
            break;
          end
        end
      end
      if (app_claim_valid) break;
    end

    // One store write
    if (chance(app_write_pct)) begin
      foreach (order[k]) begin
        app_c a;
        int   c;
        c = order[k];
        if (app_owner[c] < 0) continue;
        a = apps[app_owner[c]];
        if (a.state != APP_CLAIMED || a.writes.size() == 0 || a.claim_at >= cycle) continue;
        if (cycle < a.claim_at + a.start_delay) continue;
        if (a.late && !app_pages_landed(a)) continue;
        app_wr_valid    = 1'b1;
        app_wr          = app_write_of(a, a.writes.pop_front());
        a.last_write_at = cycle;
        last_progress   = cycle;
        break;
      end
    end

    // Ready once the rows are in
    foreach (order[k]) begin
      app_c a;
      int   c;
      c = order[k];
      if (app_owner[c] < 0) continue;
      a = apps[app_owner[c]];
      if (a.state != APP_CLAIMED || a.writes.size() != 0 || a.claim_at >= cycle) continue;
      if (cycle < a.last_write_at + a.ready_delay || cycle < a.claim_at + a.start_delay) continue;
      if (a.late && !app_pages_landed(a)) continue;
      app_ready_valid = 1'b1;
      app_ready.high  = a.high;
      app_ready.cmd   = EW_CMD_W'(a.cmd);
      app_ready.fail  = a.fail;
      a.state         = APP_READY;
      a.ready_at      = cycle;
      last_progress   = cycle;
      if (app_pages_landed(a)) n_app_after++;
      else n_app_early++;
      break;
    end
  endfunction

  function automatic void allocate();
    page_c p;
    if (next_alloc >= pages.size() || !chance(alloc_pct)) return;
    p = pages[next_alloc];
    if (p.wait_cut && !cut.valid) return;
    if (p.wait_clear && (cut.valid || !cut_cleared)) return;
    // A command's slot is reused only after the previous user completed, and
    // the class's next append claims the store sooner than the new command's
    // first page can reach the staging buffer.
    if (p.app >= 0 && !app_same_slot) begin
      for (int i = 0; i < p.app; i++) begin
        if (apps[i].high == apps[p.app].high && apps[i].state == APP_QUEUED) return;
      end
    end
    // The fetch engine reads nothing for a job after the cut
    if (p.stale) begin
      p.unit_count = 0;
      p.want_scale = 1'b0;
      p.must_cut   = 1'b1;
    end
    if (p.unit_count > UNITS - used[0] || p.unit_count > UNITS - used[1]) return;
    for (int s = 0; s < 2; s++) begin
      p.base[s] = head[s];
      head[s]   = (head[s] + p.unit_count) % UNITS;
      used[s] += p.unit_count;
      for (int u = 0; u < p.unit_count; u++) begin
        burst_t b;
        if (unit_skipped(p, u)) begin
          n_skipped++;
          continue;
        end
        b.page = next_alloc;
        b.side = s;
        b.rel  = u;
        b.unit = (p.base[s] + u) % UNITS;
        b.beat = 0;
        b.due  = cycle + latency_min + rnd_below(latency_max - latency_min + 1);
        burst_q.push_back(b);
        dones_total++;
      end
    end
    next_alloc++;
  endfunction

  function automatic ew_stage_page_t record_of(int index);
    ew_stage_page_t r;
    page_c          p;
    p        = pages[index];
    r.job    = p.job;
    r.k_unit = EW_UNIT_W'(p.base[0]);
    r.v_unit = EW_UNIT_W'(p.base[1]);
    r.unit_count = 6'(p.unit_count);
    return r;
  endfunction

  function automatic void drive_record();
    if (record_taken) begin
      record_taken     = 1'b0;
      stage_page_valid = 1'b0;
      next_record++;
    end
    if (!stage_page_valid && next_record < next_alloc && chance(record_pct)) begin
      stage_page_valid = 1'b1;
      stage_page       = record_of(next_record);
    end
  endfunction

  function automatic ew_stage_wr_t junk_beat();
    logic [$bits(ew_stage_wr_t)-1:0] raw;
    for (int i = 0; i < $bits(ew_stage_wr_t); i += 32) raw[i+:32] = rnd();
    return ew_stage_wr_t'(raw);
  endfunction

  function automatic void drive_beats();
    bit landed;
    landed = 1'b0;
    for (int port = 0; port < 2; port++) begin
      int eligible[$];
      stage_wr_valid[port] = 1'b0;
      stage_wr[port]       = junk_beat();
      if (!chance(land_pct) || (single_land && landed)) continue;
      for (int i = 0; i < burst_q.size(); i++) begin
        if ((burst_q[i].unit % 2) == port && burst_q[i].due <= cycle) eligible.push_back(i);
      end
      if (eligible.size() == 0) continue;
      begin
        int                     index;
        burst_t                 b;
        page_c                  p;
        int                     f;
        logic   [EW_DATA_W-1:0] data;
        index = single_land ? eligible[0] : eligible[rnd_below(eligible.size())];
        b     = burst_q[index];
        p     = pages[b.page];
        f     = p.fault[b.side][b.rel];
        for (int k = 0; k < 64; k++) begin
          data[8*k+:8] = block_byte(p, b.side, b.rel * 256 + b.beat * 64 + k);
        end
        if (f == F_SLVERR || f == F_DECERR) data = {16{rnd()}};
        if (!((f == F_STALE || f == F_STALE_ERROR) && chance(50))) begin
          stage_wr_valid[port]  = 1'b1;
          stage_wr[port].side   = 1'(b.side);
          stage_wr[port].offset = EW_STAGE_OFS_W'(b.unit * 256 + b.beat * 64);
          stage_wr[port].data   = data;
        end
        last_progress = cycle;
        landed        = 1'b1;
        b.beat++;
        if (b.beat == 4) begin
          burst_q.delete(index);
          b.due = cycle + rnd_below(done_delay + 1);
          if (f != F_GOOD) b.due += rnd_below(fault_delay + 1);
          done_q.push_back(b);
        end else begin
          burst_q[index] = b;
        end
      end
    end
  endfunction

  function automatic void drive_dones();
    for (int port = 0; port < 2; port++) begin
      stage_done_valid[port] = 1'b0;
      stage_done[port]       = ew_stage_done_t'(rnd());
      for (int i = 0; i < done_q.size(); i++) begin
        if ((done_q[i].unit % 2) == port && done_q[i].due <= cycle) begin
          burst_t b;
          page_c  p;
          int     f;
          b = done_q[i];
          p = pages[b.page];
          f = p.fault[b.side][b.rel];
          stage_done_valid[port] = 1'b1;
          stage_done[port].side = 1'(b.side);
          stage_done[port].unit = EW_UNIT_W'(b.unit);
          stage_done[port].stale = (f == F_STALE || f == F_STALE_ERROR);
          stage_done[port].resp   = (f == F_SLVERR || f == F_STALE_ERROR) ? EW_RESP_SLVERR :
                                    (f == F_DECERR) ? EW_RESP_DECERR : EW_RESP_OKAY;
          p.done_at[b.side][b.rel] = cycle;
          dones_driven++;
          done_q.delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic void drive_ready();
    if (hold_ready && dones_driven < dones_total) begin
      key_ready = 1'b0;
      val_ready = 1'b0;
    end else begin
      key_ready = chance(ready_pct[0]);
      val_ready = chance(ready_pct[1]);
    end
  endfunction

  // ===========================================================================
  // Suspend cut
  // ===========================================================================

  // The cut page is the page of the cut command whose values are being
  // delivered, else the last one whose values are out, as the output array
  // fixes it.
  function automatic void raise_cut();
    int v;
    int cut_page;
    v        = out_page[1];
    cut_page = -1;
    if (v < pages.size() && int'(pages[v].job.cmd) == cut_cmd && !pages[v].job.susp &&
        (out_tok[1] != 0 || out_chunk[1] != 0)) begin
      cut_page = v;
    end else begin
      for (int i = 0; i < v && i < pages.size(); i++) begin
        if (int'(pages[i].job.cmd) == cut_cmd && !pages[i].job.susp && !pages[i].job.high)
          cut_page = i;
      end
    end
    cut       = '0;
    cut.valid = 1'b1;
    cut.cmd   = EW_CMD_W'(cut_cmd);
    cut.none  = (cut_page < 0);
    if (cut_page >= 0) begin
      cut.pass  = pages[cut_page].job.pass;
      cut.lpage = pages[cut_page].job.lpage;
    end
    foreach (pages[i]) begin
      if ((job_stale(cut, pages[i].job) || pages[i].job.susp) && !pages[i].wait_clear)
        pages[i].stale = 1'b1;
    end

    // A done of the oldest stale page goes out in the cut's own cycle where a
    // port is free, as one looked up just before the cut would
    for (int port = 0; port < 2; port++) begin
      int pick;
      pick = -1;
      if (stage_done_valid[port]) continue;
      foreach (done_q[i]) begin
        if ((done_q[i].unit % 2) == port && pages[done_q[i].page].stale &&
            (pick < 0 || done_q[i].page < done_q[pick].page)) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        stage_done_valid[port]   = 1'b1;
        stage_done[port]         = '0;
        stage_done[port].side    = 1'(done_q[pick].side);
        stage_done[port].unit    = EW_UNIT_W'(done_q[pick].unit);
        pages[done_q[pick].page].done_at[done_q[pick].side][done_q[pick].rel] = cycle;
        dones_driven++;
        done_q.delete(pick);
      end
    end

    // Bursts of stale pages stop here. This cycle's beats and dones stay, as
    // the fetch engine's landing register holds them.
    for (int i = burst_q.size() - 1; i >= 0; i--) begin
      if (pages[burst_q[i].page].stale) begin
        burst_q.delete(i);
        dones_total--;
        cut_purged++;
      end
    end
    for (int i = done_q.size() - 1; i >= 0; i--) begin
      if (pages[done_q[i].page].stale) begin
        done_q.delete(i);
        dones_total--;
        cut_purged++;
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (stage_done_valid[port] || stage_wr_valid[port]) cut_inflight++;
    end
    $display("cut at cycle %0d: cmd %0d none %0d lpage %0d, value side on page %0d", cycle,
             cut_cmd, cut.none, cut.lpage, v);
  endfunction

  function automatic void drive_cut();
    if (!cut_planned) return;
    if (!cut.valid && !cut_cleared && next_alloc < pages.size() && pages[next_alloc].wait_cut) begin
      if (cut_wait > 0) cut_wait--;
      else raise_cut();
    end
    if (cut.valid && out_page[0] > cut_marker && out_page[1] > cut_marker) begin
      cut         = '0;
      cut_cleared = 1'b1;
    end
  endfunction

  // Pages of command 2 ahead, the cut command 1 with its last pages in flight
  // when the cut comes, the marker, high command 3, then command 1 resumed
  function automatic void add_preempt_pages(int ahead, int victim, int in_flight, int high,
                                            int resumed, int wait_cycles);
    int first;
    cut_planned = 1'b1;
    cut_cleared = 1'b0;
    cut_cmd     = 1;
    cut_wait    = wait_cycles;
    for (int i = 0; i < ahead + victim + 1 + high + resumed; i++) begin
      page_c p;
      bit    fp8;
      fp8 = CFG.fp8_en && chance(40);
      add_page(rnd_below(3), fp8, chance(8), 10, 5);
      p          = pages[pages.size()-1];
      p.job.high = 1'b0;
      p.job.pass = '0;
      if (i < ahead) begin
        p.job.cmd   = 2'd2;
        p.job.lpage = EW_LPAGE_W'(i);
      end else if (i < ahead + victim) begin
        p.job.cmd      = 2'd1;
        p.job.lpage    = EW_LPAGE_W'(i - ahead);
        p.wait_cut     = (i >= ahead + victim - in_flight);
        // The command's tail page is cut before its append store is ready,
        // and it must not wait for it
        if (p.wait_cut && i == ahead + victim - 1 && chance(70)) begin
          p.job.app_here = 1'b1;
          p.job.app_tok  = 4'(8 + rnd_below(8));
          p.job.app_row  = 3'd0;
          p.job.tok_hi   = 4'd15;
        end
      end else if (i == ahead + victim) begin
        p.job           = '0;
        p.job.cmd       = 2'd1;
        p.job.susp      = 1'b1;
        p.job.pass_last = chance(50);
        p.unit_count    = 0;
        p.want_scale    = 1'b0;
        p.scale_fault   = F_GOOD;
        p.dcode         = 0;
        p.fp8           = 1'b0;
        p.stale         = 1'b1;
        p.must_cut      = 1'b1;
        p.wait_cut      = 1'b1;
        cut_marker      = pages.size() - 1;
      end else if (i < ahead + victim + 1 + high) begin
        p.job.cmd   = 2'd3;
        p.job.high  = 1'b1;
        p.job.lpage = EW_LPAGE_W'(i - ahead - victim - 1);
      end else begin
        first          = ahead + victim + 1 + high;
        p.job.cmd      = 2'd1;
        p.job.lpage    = EW_LPAGE_W'(victim + i - first);
        p.wait_clear   = 1'b1;
      end
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && driving) begin
      allocate();
      drive_record();
      drive_beats();
      drive_dones();
      drive_ready();
      drive_scales();
      drive_cut();
      drive_app();
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void check_chunk(int side, ew_job_t job, logic [3:0] tok, logic [1:0] chunk,
                                      logic tok_end, logic nodata, logic [7:0] kexp,
                                      ew_chunk_t data);
    page_c         p;
    ew_job_t       masked;
    int            nchunks;
    int            first_unit;
    int            last_unit;
    bit            token_fault;
    bit            page_fault;
    logic    [1:0] token_resp;
    logic    [1:0] page_resp;
    string         tag;
    int            row;
    app_c          a;
    bit            app_failed;

    if (out_page[side] >= next_record) begin
      fail($sformatf("side %0d delivered a chunk of no accepted page", side));
      return;
    end
    p = pages[out_page[side]];
    nchunks = 1 << p.dcode;
    tag = $sformatf("side %0d page %0d tok %0d chunk %0d", side, out_page[side], out_tok[side],
                    out_chunk[side]);

    // One nodata token 15 ends a stale page, its job unchanged
    if (p.stale && out_chunk[side] == 0 && tok == 4'd15 && int'(chunk) == nchunks - 1 && tok_end &&
        nodata && data == '0 && kexp == 8'h00 && job == p.job) begin
      cut_tokens[side]++;
      if (p.job.app_here) n_app_stale++;
      p.all_out[side] = 1'b1;
      out_tok[side]   = 0;
      out_page[side]++;
      return;
    end
    if (p.must_cut) fail($sformatf("%s: stale page without its single token", tag));

    if (int'(tok) != out_tok[side] || int'(chunk) != out_chunk[side])
      fail($sformatf("%s: got tok %0d chunk %0d", tag, tok, chunk));
    if (tok_end != (out_chunk[side] == nchunks - 1))
      fail($sformatf("%s: tok_end %0d", tag, tok_end));

    masked            = job;
    masked.err        = p.job.err;
    masked.err_detail = p.job.err_detail;
    if (masked != p.job) fail($sformatf("%s: job fields differ", tag));

    // Units under the token and the page's faults on this side
    first_unit  = out_tok[side] * token_bytes(p) / 256;
    last_unit   = (out_tok[side] * token_bytes(p) + token_bytes(p) - 1) / 256;
    token_fault = 1'b0;
    page_fault  = 1'b0;
    token_resp  = 2'b00;
    page_resp   = 2'b00;
    for (int u = 0; u < p.unit_count; u++) begin
      int f;
      logic [1:0] r;
      if (unit_skipped(p, u)) continue;
      f = p.fault[side][u];
      r = (f == F_SLVERR || f == F_STALE_ERROR) ? EW_RESP_SLVERR : (f == F_DECERR) ? EW_RESP_DECERR : 2'b00;
      if (f != F_GOOD) begin
        page_fault = 1'b1;
        page_resp |= r;
        if (u >= first_unit && u <= last_unit) begin
          token_fault = 1'b1;
          token_resp |= r;
        end
      end
    end
    if (side == 0 && p.scale_fault != F_GOOD) begin
      logic [1:0] r;
      r = (p.scale_fault == F_SLVERR) ? EW_RESP_SLVERR : EW_RESP_DECERR;
      page_fault = 1'b1;
      token_fault = 1'b1;
      page_resp |= r;
      token_resp |= r;
    end
    if (side == 0) begin
      logic [31:0] want_k;
      logic [31:0] want_v;
      logic [63:0] pair;
      want_k = 32'h3F80_0000;
      want_v = 32'h3F80_0000;
      if (p.want_scale && p.scale_fault == F_GOOD) begin
        pair   = scale_pair(p.job);
        want_k = pair[31:0];
        want_v = pair[63:32];
      end
      if (key_kscale != want_k || key_vscale != want_v)
        fail($sformatf("%s: scales %h %h, expected %h %h", tag, key_kscale, key_vscale, want_k,
                       want_v));
      if (p.want_scale && (p.scale_at < 0 || p.scale_at >= cycle - 1))
        fail($sformatf("%s: delivered before its scales landed", tag));
    end
    if (p.unit_count > 0) begin
      for (int u = first_unit; u <= last_unit; u++) begin
        if (unit_skipped(p, u)) continue;
        if (p.done_at[side][u] < 0 || p.done_at[side][u] >= cycle - 1)
          fail($sformatf("%s: delivered before unit %0d was done", tag, u));
      end
    end

    // Appended token: its store must hold the rows, or the append failed
    row        = app_row_of(p, out_tok[side]);
    a          = (row >= 0) ? apps[p.app] : null;
    app_failed = (a != null) && a.fail;
    if (a != null) begin
      bit before_ready;
      before_ready = (a.ready_at < 0) || (a.ready_at >= cycle - 1);
      if (!nodata && before_ready)
        fail($sformatf(
             "%s: appended token before its store (app %0d class %0d cmd %0d state %0d claimed %0d ready %0d)",
             tag, p.app, a.high, a.cmd, a.state, a.claim_at, a.ready_at));
      if (nodata && before_ready) n_app_nowait++;
      if (app_failed && !nodata) fail($sformatf("%s: failed append delivered as data", tag));
      if (app_failed && nodata && out_chunk[side] == 0 && side == 0) n_app_fail_tok++;
      if (!nodata && out_chunk[side] == 0) begin
        n_app_data[a.fp8][a.dcode]++;
        if (p.job.app_row != 0) n_app_second++;
      end
    end

    // Nodata rules
    if (p.unit_count == 0 && !nodata) fail($sformatf("%s: empty page without nodata", tag));
    if (token_fault && !nodata) fail($sformatf("%s: faulted unit delivered as data", tag));
    if (p.nodata_on[side] && !nodata) fail($sformatf("%s: data after nodata in a page", tag));
    if (p.unit_count > 0 && !page_fault && !app_failed && nodata)
      fail($sformatf("%s: nodata on a clean page", tag));
    if (out_chunk[side] != 0 && nodata != p.tok_nodata[side])
      fail($sformatf("%s: nodata changes within a token", tag));
    p.tok_nodata[side] = nodata;
    if (nodata && !app_failed) p.nodata_on[side] = 1'b1;

    if (nodata) begin
      if (data != '0) fail($sformatf("%s: nodata chunk carries data", tag));
      if (side == 0 && kexp != 8'h00) fail($sformatf("%s: nodata kexp %0h", tag, kexp));
      if (p.job.err == EW_ST_OK) begin
        if (job.err != EW_ST_RDERR)
          fail($sformatf("%s: err %0d, expected read error", tag, job.err));
        if (p.unit_count == 0 && job.err_detail != 0)
          fail($sformatf("%s: detail %0h", tag, job.err_detail));
        if ((job.err_detail & ~32'(page_resp)) != 0 || (32'(token_resp) & ~job.err_detail) != 0)
          fail($sformatf(
               "%s: detail %0h, page codes %0h, token codes %0h",
               tag,
               job.err_detail,
               page_resp,
               token_resp
               ));
      end else if (job.err != p.job.err || job.err_detail != p.job.err_detail) begin
        fail($sformatf("%s: earlier error overwritten", tag));
      end
    end else begin
      logic [7:0] want_kexp;
      if (job.err != p.job.err || job.err_detail != p.job.err_detail)
        fail($sformatf("%s: err changed on a data chunk", tag));
      for (int i = 0; i < EW_LANES; i++) begin
        logic [15:0] want;
        if (a != null) want = app_expect_elem(a, side, row, out_chunk[side] * 64 + i);
        else want = expect_elem(p, side, out_tok[side] * dim_of_page(p) + out_chunk[side] * 64 + i);
        if (data[i] != want) begin
          fail($sformatf("%s: element %0d is %04h, expected %04h%s", tag, i, data[i], want,
                         (a != null) ? $sformatf(" (append row %0d)", row) : ""));
          break;
        end
      end
      if (side == 0) begin
        want_kexp = (a != null) ? app_expect_kexp(a, row) : expect_kexp(p, out_tok[side]);
        if (kexp != want_kexp)
          fail($sformatf("%s: kexp %0h, expected %0h", tag, kexp, want_kexp));
      end
    end

    // Latency from the token's last stage_done to its first key chunk
    if (side == 0 && out_chunk[side] == 0 && p.unit_count > 0 &&
        !unit_skipped(p, first_unit) && !unit_skipped(p, last_unit)) begin
      int last_done;
      last_done = 0;
      for (int u = first_unit; u <= last_unit; u++) begin
        if (p.done_at[side][u] > last_done) last_done = p.done_at[side][u];
      end
      // Count only tokens that waited for their own data, not for order or
      // backpressure
      if (last_fire[0] <= last_done && key_ready_run >= cycle - 1 - last_done) begin
        if (cycle - 1 - last_done < lat_min) lat_min = cycle - 1 - last_done;
        if (cycle - 1 - last_done > lat_max) lat_max = cycle - 1 - last_done;
        lat_count++;
      end
    end

    // Advance
    if (out_chunk[side] == nchunks - 1) begin
      out_chunk[side] = 0;
      if (out_tok[side] == 15) begin
        out_tok[side]   = 0;
        p.all_out[side] = 1'b1;
        out_page[side]++;
      end else begin
        out_tok[side]++;
      end
    end else begin
      out_chunk[side]++;
    end
  endfunction

  function automatic void check_free(int side, int freed);
    while (free_page[side] < pages.size() && pages[free_page[side]].unit_count == 0)
    free_page[side]++;
    if (free_page[side] >= pages.size()) begin
      fail($sformatf("side %0d freed %0d units with no block held", side, freed));
      return;
    end
    if (!pages[free_page[side]].all_out[side])
      fail($sformatf("side %0d freed page %0d before its last chunk", side, free_page[side]));
    if (freed != pages[free_page[side]].unit_count)
      fail($sformatf(
           "side %0d freed %0d units, expected %0d", side, freed, pages[free_page[side]].unit_count
           ));
    used[side] -= freed;
    free_page[side]++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    key_ready_run = key_ready ? key_ready_run + 1 : 0;
    if (!rst_n) begin
      if (key_valid || val_valid || stage_free_valid != '0 || stage_page_ready)
        fail("output valid or ready while in reset");
    end else if (driving) begin
      if (stage_page_valid && stage_page_ready) begin
        record_taken  = 1'b1;
        last_progress = cycle;
        if (pages[next_record].want_scale) scale_order_q.push_back(next_record);
      end
      if (scale_req_valid && scale_req_ready) begin
        scale_rsp_t r;
        page_c      p;
        if (scale_order_q.size() == 0) begin
          fail("scale read with no FP8 page waiting");
        end else begin
          r.page = scale_order_q.pop_front();
          p      = pages[r.page];
          r.tag  = int'(scale_req.tag);
          r.due  = cycle + rnd_below(scale_latency_max + 1);
          if (scale_req.addr != scale_line(p.job) || scale_req.len != 2'd0)
            fail($sformatf("page %0d: scale read at %h len %0d, expected %h", r.page,
                           scale_req.addr, scale_req.len, scale_addr(p.job)));
          foreach (scale_due_q[i]) begin
            if (scale_due_q[i].tag == r.tag) fail($sformatf("scale tag %0d reused in flight", r.tag));
          end
          scale_due_q.push_back(r);
        end
      end
      if (key_valid && key_ready) begin
        check_chunk(0, key.job, key.tok, key.chunk, key.tok_end, key.nodata, key.kexp, key.data);
        fires[0]++;
        if (first_fire[0] < 0) first_fire[0] = cycle;
        last_fire[0]  = cycle;
        last_progress = cycle;
      end
      if (val_valid && val_ready) begin
        check_chunk(1, val.job, val.tok, val.chunk, val.tok_end, val.nodata, 8'h00, val.data);
        fires[1]++;
        if (first_fire[1] < 0) first_fire[1] = cycle;
        last_fire[1]  = cycle;
        last_progress = cycle;
      end
      for (int s = 0; s < 2; s++) begin
        if (stage_free_valid[s]) check_free(s, int'(stage_free_units[s]));
      end
      if (u_dut.g_side[0].u_side.app_read && u_dut.g_side[0].u_side.app_conflict &&
          u_dut.g_side[0].u_side.rec_valid && u_dut.g_side[0].u_side.tok_ready &&
          u_dut.g_side[0].u_side.s1_ready)
        n_app_collide++;
      if (u_dut.g_side[1].u_side.app_read && u_dut.g_side[1].u_side.app_conflict &&
          u_dut.g_side[1].u_side.rec_valid && u_dut.g_side[1].u_side.tok_ready &&
          u_dut.g_side[1].u_side.s1_ready)
        n_app_collide++;
      if (u_dut.app_valid_q == 2'b11) n_app_both++;
      if (cycle - last_progress > WATCHDOG)
        $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG);
    end
    if (cycle > MAX_CYCLES) $fatal(1, "cycle limit reached");
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  function automatic void default_settings();
    land_pct     = 80;
    done_delay   = 4;
    alloc_pct    = 60;
    record_pct   = 60;
    ready_pct[0] = 100;
    ready_pct[1] = 100;
    latency_min  = 2;
    latency_max  = 60;
    hold_ready   = 1'b0;
    single_land  = 1'b0;
    late_fault   = 1'b0;
    fault_delay  = 0;
    scale_ready_pct   = 70;
    scale_fault_pct   = 5;
    scale_latency_max = 80;
    app_write_pct     = 60;
    app_claim_pct     = 50;
    app_fail_pct      = 0;
    app_late_pct      = 30;
    app_empty_pct     = 0;
    app_same_slot     = 1'b0;
  endfunction

  function automatic bit apps_done();
    foreach (apps[i]) begin
      if (apps[i].state != APP_RELEASED) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit finished();
    return !cut.valid && next_alloc == pages.size() && out_page[0] == pages.size() && out_page[1] == pages.size() &&
           used[0] == 0 && used[1] == 0 && burst_q.size() == 0 && done_q.size() == 0 &&
           scale_order_q.size() == 0 && scale_due_q.size() == 0 && apps_done();
  endfunction

  task automatic run_until_done(string name);
    last_progress = cycle;
    driving       = 1'b1;
    while (!finished()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (key_valid || val_valid) fail($sformatf("%s: output valid after the last page", name));
    $display("phase %-28s %5d pages, cycle %0d", name, pages.size(), cycle);
  endtask

  task automatic idle_inputs();
    @(negedge clk);
    driving          = 1'b0;
    stage_wr_valid   = '0;
    stage_done_valid = '0;
    stage_page_valid = 1'b0;
    key_ready        = 1'b0;
    val_ready        = 1'b0;
    scale_req_ready  = 1'b0;
    scale_rsp_valid  = '0;
    app_wr_valid     = 1'b0;
    app_ready_valid  = 1'b0;
    app_claim_valid  = 1'b0;
  endtask

  task automatic measure_throughput(string name, int dcode, bit fp8, int count);
    real rate[2];
    idle_inputs();
    clear_model();
    default_settings();
    hold_ready = 1'b1;
    alloc_pct  = 100;
    record_pct = 100;
    land_pct   = 100;
    scale_ready_pct   = 100;
    scale_fault_pct   = 0;
    scale_latency_max = 0;
    for (int i = 0; i < count; i++) add_page(dcode, fp8, 1'b0, 0, 0);
    run_until_done(name);
    for (int s = 0; s < 2; s++) begin
      rate[s] = real'(fires[s]) / real'(last_fire[s] - first_fire[s] + 1);
    end
    $display("MEASURE kv_stage throughput %s: key %0.3f value %0.3f chunks per cycle (%0d chunks)",
             name, rate[0], rate[1], fires[0]);
    if (rate[0] < 0.999 || rate[1] < 0.999) fail($sformatf("%s: below one chunk per cycle", name));
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (key_valid || val_valid || stage_free_valid != '0 || stage_page_ready)
      fail("output valid or ready right after reset assertion");
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Appends: rows stored before or after the page's beats land, both classes,
  // one and two tail pages, every shape
  task automatic run_append_phases(int scale);
    idle_inputs();
    clear_model();
    default_settings();
    ready_pct[0] = 80;
    ready_pct[1] = 70;
    app_late_pct = 0;
    add_app_mix(80 * scale, 70, 5);
    run_until_done("append, early store");

    idle_inputs();
    clear_model();
    default_settings();
    app_late_pct  = 100;
    app_write_pct = 90;
    land_pct      = 95;
    add_app_mix(80 * scale, 70, 5);
    run_until_done("append, late store");

    // Store writes of one class while tokens of the other are read
    idle_inputs();
    clear_model();
    default_settings();
    app_late_pct  = 0;
    app_write_pct = 100;
    app_claim_pct = 100;
    land_pct      = 100;
    alloc_pct     = 100;
    record_pct    = 100;
    for (int i = 0; i < 48 * scale; i++) begin
      add_app_cmd(1'(i % 2), next_app_slot(1'(i % 2)), 0, 2 - (i / 2) % 2,
                  CFG.fp8_en && (i % 6 >= 4), 8, 8 * ((i / 2) % 2), 0);
    end
    run_until_done("append, store writes against reads");

    // Failed appends, errors and empty tail pages that must not wait
    idle_inputs();
    clear_model();
    default_settings();
    ready_pct[0]  = 60;
    ready_pct[1]  = 60;
    app_fail_pct  = 40;
    app_empty_pct = 25;
    app_late_pct  = 60;
    add_app_mix(80 * scale, 80, 15);
    run_until_done("append, failures");
  endtask

  // Skipped bursts, and commands that reuse the previous owner's slot with
  // their tail page at the staging buffer before their claim
  task automatic run_skip_phases();
    n_skipped    = 0;
    n_reuse_wait = 0;
    idle_inputs();
    clear_model();
    default_settings();
    ready_pct[0] = 80;
    ready_pct[1] = 70;
    add_app_mix(120, 90, 5);
    run_until_done("skip, mixed");

    idle_inputs();
    clear_model();
    default_settings();
    app_same_slot = 1'b1;
    app_claim_pct = 2;
    app_late_pct  = 0;
    alloc_pct     = 100;
    record_pct    = 100;
    for (int i = 0; i < 60; i++) begin
      bit high;
      int tokens;
      high   = 1'(i % 2);
      tokens = 1 + rnd_below(8);
      add_app_cmd(high, next_app_slot(high), 0, rnd_below(3), CFG.fp8_en && chance(40), tokens,
                  chance(50) ? 0 : 16 - tokens, 0);
    end
    run_until_done("skip, slot reused before the claim");
    $display("skip: %0d bursts skipped, %0d tokens waited for a store not yet claimed",
             n_skipped, n_reuse_wait);
    if (n_skipped < 100 || n_reuse_wait < 20) fail("a skip case was not reached");
  endtask

  task automatic check_append_cover(bit cuts);
    $display("append tokens with data: bf16 %0d %0d %0d, fp8 %0d %0d %0d (d64 d128 d256)",
             n_app_data[0][0], n_app_data[0][1], n_app_data[0][2], n_app_data[1][0],
             n_app_data[1][1], n_app_data[1][2]);
    $display("append: %0d on a second page, %0d failed, %0d nodata before the store, %0d stale",
             n_app_second, n_app_fail_tok, n_app_nowait, n_app_stale);
    $display("append: %0d stores ready before the page landed, %0d after, %0d read collisions, %0d cycles with both classes ready",
             n_app_early, n_app_after, n_app_collide, n_app_both);
    for (int d = 0; d < 3; d++) begin
      if (n_app_data[0][d] < 20 || (CFG.fp8_en && n_app_data[1][d] < 20))
        fail($sformatf("too few appended tokens at D = %0d", 64 << d));
    end
    if (n_app_second < 20 || n_app_fail_tok < 10 || n_app_nowait < 10 || (cuts && n_app_stale < 5) ||
        n_app_early < 10 || n_app_after < 10 || n_app_collide < 10 || n_app_both < 100)
      fail("an append case was not reached");
  endtask

  initial begin
    int unsigned seed;
    string       mode;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101);
    if (rng_state == 0) rng_state = 1;
    $display("tb_kv_stage: seed %0d, %0d units per side, fp8 %0d", seed, UNITS, CFG.fp8_en);

    cycle = 0;
    errors = 0;
    driving = 1'b0;
    lat_min = 1 << 30;
    lat_max = 0;
    lat_count = 0;
    clear_model();
    default_settings();
    stage_wr_valid   = '0;
    stage_done_valid = '0;
    stage_page_valid = 1'b0;
    key_ready        = 1'b0;
    val_ready        = 1'b0;
    scale_req_ready  = 1'b0;
    scale_rsp_valid  = '0;
    scales_landed    = 0;
    app_wr_valid     = 1'b0;
    app_wr           = '0;
    app_ready_valid  = 1'b0;
    app_ready        = '0;
    app_claim_valid  = 1'b0;
    app_claim_high   = 1'b0;
    n_app_second     = 0;
    n_app_fail_tok   = 0;
    n_app_nowait     = 0;
    n_app_early      = 0;
    n_app_after      = 0;
    n_app_collide    = 0;
    n_app_stale      = 0;
    n_app_both       = 0;
    for (int f = 0; f < 2; f++) begin
      for (int d = 0; d < 3; d++) n_app_data[f][d] = 0;
    end
    app_slot[0]      = 0;
    app_slot[1]      = 2;
    cut_tokens[0]    = 0;
    cut_tokens[1]    = 0;
    cut_purged       = 0;
    cut_inflight     = 0;
    cut_scale_late   = 0;
    // Start high so that the reset has an edge
    rst_n            = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Appends alone, three times as many
    if (!$value$plusargs("test=%s", mode)) mode = "main";
    if (mode == "append") begin
      run_append_phases(3);
      check_append_cover(1'b0);
      idle_inputs();
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end else if (mode == "skip") begin
      run_skip_phases();
      idle_inputs();
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end else if (mode != "main") begin
      $fatal(1, "unknown test %s", mode);
    end

    // Latency: units land one at a time with both outputs ready
    clear_model();
    default_settings();
    single_land = 1'b1;
    land_pct    = 15;
    done_delay  = 0;
    alloc_pct   = 100;
    record_pct  = 100;
    latency_min = 1;
    latency_max = 1;
    add_page(1, 1'b0, 1'b0, 0, 0);
    add_page(2, 1'b0, 1'b0, 0, 0);
    run_until_done("latency");
    $display(
        "MEASURE kv_stage latency last stage_done to first key chunk: %0d cycles (min), %0d (max), %0d tokens",
        lat_min, lat_max, lat_count);

    // Throughput with the data already landed
    measure_throughput("bf16 d64", 0, 1'b0, UNITS / 8);
    measure_throughput("bf16 d128", 1, 1'b0, UNITS / 16);
    measure_throughput("bf16 d256", 2, 1'b0, UNITS / 32);
    if (CFG.fp8_en) begin
      measure_throughput("fp8 d64", 0, 1'b1, UNITS / 4);
      measure_throughput("fp8 d128", 1, 1'b1, UNITS / 8);
      measure_throughput("fp8 d256", 2, 1'b1, UNITS / 16);
    end

    // Random traffic, errors and backpressure
    idle_inputs();
    clear_model();
    default_settings();
    add_random_pages(150, 10, 12);
    run_until_done("random, no backpressure");

    idle_inputs();
    clear_model();
    default_settings();
    ready_pct[0] = 70;
    ready_pct[1] = 40;
    land_pct     = 95;
    done_delay   = 12;
    add_random_pages(150, 10, 12);
    run_until_done("random, backpressure");

    idle_inputs();
    clear_model();
    default_settings();
    ready_pct[0] = 20;
    ready_pct[1] = 90;
    record_pct   = 5;
    latency_min  = 0;
    latency_max  = 4;
    add_random_pages(100, 30, 20);
    run_until_done("random, late records");

    // Errors in the last units of a page, known only while earlier tokens go out
    idle_inputs();
    clear_model();
    default_settings();
    ready_pct[0] = 50;
    ready_pct[1] = 50;
    late_fault   = 1'b1;
    fault_delay  = 80;
    add_random_pages(100, 5, 60);
    run_until_done("random, late errors");

    // One side far behind the other, mostly empty pages, so the record store
    // fills from either side
    for (int s = 0; s < 2; s++) begin
      idle_inputs();
      clear_model();
      default_settings();
      ready_pct[s]   = 2;
      ready_pct[1-s] = 100;
      record_pct     = 100;
      alloc_pct      = 100;
      add_random_pages(120, 80, 5);
      run_until_done(s == 0 ? "keys far behind" : "values far behind");
    end

    // Suspend cuts at random points: pages in flight, partly delivered on the
    // key side, values ahead of keys, and the marker alone
    for (int i = 0; i < 40; i++) begin
      int victim;
      idle_inputs();
      clear_model();
      default_settings();
      ready_pct[0] = (i % 4 == 0) ? 30 : 90;
      ready_pct[1] = (i % 4 == 1) ? 30 : 80;
      land_pct     = 60 + rnd_below(40);
      done_delay   = rnd_below(12);
      victim       = (i % 10 == 9) ? 0 : 1 + rnd_below(8);
      if (i % 2 == 1) scale_latency_max = 400;
      add_preempt_pages(rnd_below(4), victim, (victim == 0) ? 0 : rnd_below(3), 1 + rnd_below(4),
                        rnd_below(4), 50 + rnd_below(600));
      run_until_done($sformatf("cut %0d", i));
    end
    $display("cut tokens: key %0d, value %0d; stale bursts dropped %0d, in flight at the cut %0d",
             cut_tokens[0], cut_tokens[1], cut_purged, cut_inflight);
    $display("scale reads of stale pages landing after their keys were retired: %0d",
             cut_scale_late);
    if (cut_tokens[0] < 40 || cut_tokens[1] < 40) fail("a cut phase delivered no stale token");

    run_append_phases(1);
    check_append_cover(1'b1);

    // Reset in mid traffic, then a clean run
    idle_inputs();
    clear_model();
    default_settings();
    ready_pct[0] = 60;
    ready_pct[1] = 60;
    add_random_pages(60, 10, 10);
    driving = 1'b1;
    repeat (300 + rnd_below(200)) @(posedge clk);
    driving = 1'b0;
    apply_reset(3);
    stage_wr_valid   = '0;
    stage_done_valid = '0;
    stage_page_valid = 1'b0;
    scale_rsp_valid  = '0;
    app_wr_valid     = 1'b0;
    app_ready_valid  = 1'b0;
    app_claim_valid  = 1'b0;
    clear_model();
    default_settings();
    record_pct = 100;
    add_random_pages(60, 10, 10);
    run_until_done("after reset");

    idle_inputs();
    $display("%0d scale entries landed", scales_landed);
    if (CFG.fp8_en && scales_landed == 0) fail("no FP8 scale read was made");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
