// =============================================================================
// tb_score_array.sv
// Score array unit testbench against the C++ model
// =============================================================================

module tb_score_array;
  import ew_pkg::*;

  // ===========================================================================
  // Model interface
  // ===========================================================================

  typedef bit [255:0][15:0] qrow_t;
  typedef bit [255:0][15:0] krow_t;
  typedef logic [15:0]      bf16_t;

  import "DPI-C" function longint tb_score(input qrow_t q, input krow_t k, input int d,
                                           input int c_fp32, input int ks_fp32, input int fp8);
  import "DPI-C" function longint tb_score_sum(input qrow_t q, input krow_t k, input int d);
  import "DPI-C" function longint tb_score_cs(input int c_fp32, input int ks_fp32, input int fp8);
  import "DPI-C" function int tb_max_exp16(input krow_t k, input int d);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int MAX_PASSES = 96;
  localparam int MAX_PAGES  = 4;
  localparam int WATCHDOG   = 200000;
  localparam int LATENCY    = 8;

  typedef enum int {
    V_NORMAL,
    V_ZERO,
    V_NEG,
    V_WIDE,
    V_HUGE,
    V_TINY,
    V_SPARSE,
    V_NONFINITE,
    V_FLUSH,
    V_EDGE,
    V_KILL,
    V_SAT,
    V_BOUND,
    V_MODES
  } vmode_e;

  // Row and token exponents of the kill and saturation classes. With the kill
  // class's scale of 2^-8 one LSB of the sum is one LSB of the score.
  localparam int KILL_QEXP = 140;
  localparam int KILL_KEXP = 126;
  localparam int KILL_CEXP = 119;
  localparam int SAT_QEXP  = 131;

  // Bound class: 13264529 x 10610063 = 2^47 - 1, and keys of 1.0 with a row
  // bound of 140 put the conversion shift at -13 (scale exponent 128) or -12
  // (scale 4.0)
  localparam int          BOUND_QEXP = 140;
  localparam logic [31:0] BOUND_TOP_C = {1'b0, 8'd128, 23'(13264529 - (1 << 23))};
  localparam logic [31:0] BOUND_BOTTOM_C = 32'h4080_0000;
  localparam longint      BOUND_TOP_S = 64'd10610063 << 13;
  localparam longint      BOUND_BOTTOM_S = 64'd1 << 36;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                                         key_valid;
  logic                                         key_ready;
  ew_kchunk_t                                   key;
  logic                                         q_valid;
  ew_qinfo_t                                    q_info;
  logic [1:0]                                   q_chunk_sel;
  logic [EW_ROWS-1:0][EW_LANES-1:0][15:0]       q_chunk;
  logic [EW_ROWS-1:0][7:0]                      q_exp;
  logic [EW_ROWS-1:0]                           q_nonfinite;
  logic [EW_LPAGE_W-1:0]                        mask_lpage;
  logic [EW_ROWS-1:0][EW_TOKENS-1:0]            mask;
  logic                                         q_release;
  logic                                         score_valid;
  logic                                         score_ready;
  ew_score_t                                    score;
  logic [31:0]                                  key_kscale;
  logic [31:0]                                  key_vscale;
  logic [31:0]                                  score_vscale;

  ew_score_array #(
    .CFG      (EW_CFG_DEFAULT),
    .qinfo_t  (ew_qinfo_t),
    .kchunk_t (ew_kchunk_t),
    .score_t  (ew_score_t)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cut_i         (stale_cut),
    .key_valid_i   (key_valid),
    .key_ready_o   (key_ready),
    .key_i         (key),
    .key_kscale_i  (key_kscale),
    .key_vscale_i  (key_vscale),
    .q_valid_i     (q_valid),
    .q_info_i      (q_info),
    .q_chunk_sel_o (q_chunk_sel),
    .q_chunk_i     (q_chunk),
    .q_exp_i       (q_exp),
    .q_nonfinite_i (q_nonfinite),
    .mask_lpage_o  (mask_lpage),
    .mask_i        (mask),
    .q_release_o   (q_release),
    .score_valid_o (score_valid),
    .score_ready_i (score_ready),
    .score_o       (score),
    .score_vscale_o(score_vscale)
  );

  // ===========================================================================
  // Combined scale against the model
  // ===========================================================================

  // The operands follow the unit's own stage enables, so this compares the
  // arithmetic of every page's scale. Its timing is covered by the scores.
  logic [31:0] cs_c2;
  logic [31:0] cs_c3;
  logic [31:0] cs_c4;
  logic [31:0] cs_ks2;
  logic [31:0] cs_ks3;
  logic [31:0] cs_ks4;
  logic        cs_fp8_2;
  logic        cs_fp8_3;
  logic        cs_fp8_4;
  logic        cs_due;
  int          cs_checked;
  int          cs_carried;

  always_ff @(posedge clk) begin
    if (u_dut.u_cs.valid_i[0]) begin
      cs_c2    <= u_dut.u_cs.c_i;
      cs_ks2   <= u_dut.u_cs.ks_i;
      cs_fp8_2 <= u_dut.u_cs.fp8_i;
    end
    if (u_dut.u_cs.valid_i[1]) begin
      cs_c3    <= cs_c2;
      cs_ks3   <= cs_ks2;
      cs_fp8_3 <= cs_fp8_2;
    end
    if (u_dut.u_cs.load_i) begin
      cs_c4    <= cs_c3;
      cs_ks4   <= cs_ks3;
      cs_fp8_4 <= cs_fp8_3;
    end
    cs_due <= rst_n && u_dut.u_cs.load_i;
  end

  always @(posedge clk) begin
    if (cs_due) begin
      logic [63:0]        packed_cs;
      logic [EW_CS_W-1:0] want_mult;
      logic               zero;
      logic               nonfinite;
      packed_cs = 64'(tb_score_cs(cs_c4, cs_ks4, int'(cs_fp8_4)));
      zero      = packed_cs[33];
      nonfinite = packed_cs[34];
      want_mult = (zero || nonfinite) ? '0
                : packed_cs[32] ? -EW_CS_W'(packed_cs[31:0]) : EW_CS_W'(packed_cs[31:0]);
      if (u_dut.u_cs.cs_o.mult != want_mult || u_dut.u_cs.cs_o.nonfinite != nonfinite
          || (!zero && !nonfinite
              && int'(u_dut.u_cs.cs_o.exp) != int'(signed'(packed_cs[63:48])))) begin
        $fatal(1, "cs of c %h, ks %h, fp8 %0d: mult %h exp %0d nonfinite %0d, model %h",
               cs_c4, cs_ks4, cs_fp8_4, u_dut.u_cs.cs_o.mult, u_dut.u_cs.cs_o.exp,
               u_dut.u_cs.cs_o.nonfinite, packed_cs);
      end
      cs_checked++;
      if (cs_fp8_4 && !zero && !nonfinite && packed_cs[31:0] == 32'h8000_0000
          && cs_c4[22:0] != '0 && cs_ks4[22:0] != '0) cs_carried++;
    end
  end

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  int unsigned rng_state = 32'h1234_5678;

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
  // Emulated query store
  // ===========================================================================

  bf16_t         qmem      [MAX_PASSES][EW_ROWS][256];
  logic [7:0]    qexp_tab  [MAX_PASSES][EW_ROWS];
  logic          qnf_tab   [MAX_PASSES][EW_ROWS];
  ew_qinfo_t     qinfo_tab [MAX_PASSES];
  int            lpage0_tab[MAX_PASSES];
  logic [EW_ROWS-1:0][EW_TOKENS-1:0] mask_tab [MAX_PASSES][MAX_PAGES];

  int passes;
  int qcur;
  int qdelay;
  int qother;

  always_comb begin
    int page;
    q_valid = (qcur < passes) && ((qdelay == 0) || (qother != 0));
    q_info  = qinfo_tab[qcur % MAX_PASSES];
    // A buffer of another pass, which the array must not use
    if (qdelay != 0) begin
      q_info.scale_c    = ~q_info.scale_c;
      q_info.cmd        = q_info.cmd + 1'b1;
      q_info.pass       = ~q_info.pass;
      q_info.err        = EW_ST_PAGEFAULT;
      q_info.err_detail = 32'hDEAD;
    end
    page    = int'(mask_lpage) - lpage0_tab[qcur % MAX_PASSES];
    for (int row = 0; row < EW_ROWS; row++) begin
      q_exp[row]       = qexp_tab[qcur % MAX_PASSES][row];
      q_nonfinite[row] = qnf_tab[qcur % MAX_PASSES][row];
      mask[row]        = (page >= 0 && page < MAX_PAGES) ?
          mask_tab[qcur % MAX_PASSES][page % MAX_PAGES][row] : 16'hxxxx;
      for (int lane = 0; lane < EW_LANES; lane++) begin
        q_chunk[row][lane] = qmem[qcur % MAX_PASSES][row][64 * int'(q_chunk_sel) + lane];
        if (qdelay != 0) q_chunk[row][lane] = q_chunk[row][lane] ^ 16'h8000;
      end
      if (qdelay != 0) mask[row] = ~mask[row];
    end
  end

  // ===========================================================================
  // Stimulus and expected scores
  // ===========================================================================

  ew_kchunk_t chunk_q[$];
  ew_score_t  expect_q[$];

  // Suspend point of the stale cases, and their scores, which are not checked
  ew_cut_t    stale_cut;
  int         stale_seen;
  int         stale_due;

  int cmd_slot;
  int pass_in_cmd;
  int scores_checked;
  int tokens_sent;

  // Sign and density of the saturation class, drawn per row and per token
  bit row_sign;
  bit tok_sign;
  int tok_zero_percent;
  int cur_dcode;

  function automatic bf16_t gen_q(vmode_e mode);
    logic [15:0] x;
    int          e;
    x = 16'(rnd());
    case (mode)
      V_ZERO:       return {x[15], 15'd0};
      V_NEG:        e = 110 + rnd_below(30);
      V_WIDE:       e = 1 + rnd_below(254);
      V_HUGE:       e = 230 + rnd_below(25);
      V_TINY:       e = 1 + rnd_below(12);
      V_SPARSE:     begin
        if (chance(80)) return {x[15], 15'd0};
        e = chance(10) ? 200 : 100 + rnd_below(60);
      end
      V_NONFINITE:  begin
        if (chance(4)) return chance(50) ? {x[15], 8'hFF, 7'd0} : 16'h7FC0;
        e = 120 + rnd_below(14);
      end
      V_FLUSH:      e = chance(50) ? 0 : 120 + rnd_below(14);
      V_EDGE:       e = chance(50) ? 1 : 254;
      V_KILL:       e = chance(10) ? KILL_QEXP : KILL_QEXP - 19 - rnd_below(3);
      V_SAT:        begin
        x[15] = row_sign;
        e     = SAT_QEXP;
      end
      default:      e = 118 + rnd_below(18);
    endcase
    if (mode == V_NEG) x[15] = 1'b1;
    return {x[15], 8'(e), x[6:0]};
  endfunction

  function automatic logic [15:0] gen_k(vmode_e mode);
    logic [15:0] x;
    int          e;
    x = 16'(rnd());
    case (mode)
      V_ZERO:      return {x[15], 15'd0};
      V_NEG:       e = 110 + rnd_below(30);
      V_WIDE:      e = 1 + rnd_below(254);
      V_HUGE:      e = 230 + rnd_below(25);
      V_TINY:      e = 1 + rnd_below(12);
      V_SPARSE:    begin
        if (chance(80)) return {x[15], 15'd0};
        e = chance(10) ? 180 : 100 + rnd_below(60);
      end
      V_NONFINITE: begin
        if (chance(3)) begin
          case (rnd_below(3))
            0:       return 16'h7F80;
            1:       return 16'hFF80;
            default: return 16'h7FC0;
          endcase
        end
        e = 120 + rnd_below(14);
      end
      V_FLUSH:     e = chance(50) ? 0 : 120 + rnd_below(14);
      V_EDGE:      e = chance(50) ? 1 : 254;
      V_KILL:      e = chance(10) ? KILL_KEXP : KILL_KEXP - 16 - rnd_below(3);
      V_SAT:       begin
        // Row and token exponents put a full sum of large terms just around
        // the top of the score
        if (chance(tok_zero_percent)) return {x[15], 15'd0};
        x[15] = tok_sign;
        e     = 262 - cur_dcode - SAT_QEXP + int'(rnd_below(2));
      end
      default:     e = 118 + rnd_below(18);
    endcase
    if (mode == V_NEG) x[15] = 1'b1;
    return {x[15], 8'(e), x[6:0]};
  endfunction

  function automatic vmode_e pick_mode();
    return vmode_e'(rnd_below(V_BOUND));
  endfunction

  // Terms at the kill boundary, counted where one LSB of the sum shows in
  // the score and the score is not saturated
  int seen_kill37_one;
  int seen_kill37_zero;
  int seen_kill38;

  function automatic void count_kills(qrow_t q, krow_t k, int d, int q_bound, int k_bound,
                                      logic [31:0] c, bit fp8, logic [EW_SCORE_W-1:0] want);
    if (fp8 || int'(c[30:23]) - 150 + q_bound + k_bound - 258 < -23 || c[30:23] == 8'hFF
        || c[30:23] == 8'd0 || want == {1'b0, {(EW_SCORE_W - 1) {1'b1}}}
        || want == {1'b1, {(EW_SCORE_W - 1) {1'b0}}}) return;
    for (int e = 0; e < d; e++) begin
      int          q_exp;
      int          k_exp;
      int          shift;
      logic [15:0] product;
      q_exp = int'(q[e][14:7]);
      k_exp = int'(k[e][14:7]);
      if (q_exp == 0 || k_exp == 0) continue;
      shift   = (q_bound - q_exp) + (k_bound - k_exp);
      product = {1'b1, q[e][6:0]} * {1'b1, k[e][6:0]};
      if (shift == 37 && product[15]) seen_kill37_one++;
      if (shift == 37 && !product[15]) seen_kill37_zero++;
      if (shift == 38) seen_kill38++;
    end
  endfunction

  // Sums at the saturation bounds of the score. Every set bit b of the target
  // sum is one query element of significand 1.0 at exponent BOUND_QEXP - 36 +
  // b, which adds exactly 2^b against a key of 1.0. Rows 0 and 1 hit a bound,
  // rows 2 and 3 pass it by one LSB of the sum, rows 4 to 7 repeat them with
  // the sign flipped.
  bit   bound_bottom;
  int   seen_bound;

  function automatic void bound_target(int row, output longint unsigned magnitude,
                                       output bit negative, output logic [EW_SCORE_W-1:0] want);
    magnitude = (bound_bottom ? BOUND_BOTTOM_S : BOUND_TOP_S) + ((row % 4 >= 2) ? 1 : 0);
    negative  = (row >= 4) ^ row[0];
    if (bound_bottom) begin
      want = negative ? {1'b1, {(EW_SCORE_W - 1) {1'b0}}} : {1'b0, {(EW_SCORE_W - 1) {1'b1}}};
    end else if (row % 4 >= 2) begin
      want = negative ? {1'b1, {(EW_SCORE_W - 1) {1'b0}}} : {1'b0, {(EW_SCORE_W - 1) {1'b1}}};
    end else begin
      want = negative ? {1'b1, {(EW_SCORE_W - 2) {1'b0}}, 1'b1} : {1'b0, {(EW_SCORE_W - 1) {1'b1}}};
    end
  endfunction

  function automatic void bound_row(int row, output bf16_t q [64]);
    longint unsigned       magnitude;
    bit                    negative;
    logic [EW_SCORE_W-1:0] want;
    int                    count;
    bound_target(row, magnitude, negative, want);
    foreach (q[e]) q[e] = '0;
    count = 0;
    for (int b = 36; b >= 0; b--) begin
      if (magnitude[b]) begin
        q[count] = {negative, 8'(BOUND_QEXP - 36 + b), 7'd0};
        count++;
      end
    end
    if (magnitude >= (64'd1 << 37) || !magnitude[36]) $fatal(1, "bound row %0d: sum %h", row, magnitude);
  endfunction

  function automatic void check_bound(int row, logic [EW_SCORE_W-1:0] score);
    longint unsigned       magnitude;
    bit                    negative;
    logic [EW_SCORE_W-1:0] want;
    bound_target(row, magnitude, negative, want);
    if (score != want) $fatal(1, "bound row %0d: model score %h, want %h", row, score, want);
    seen_bound++;
  endfunction

  // Softmax scale c of one pass: near one, extremes, zero, negative and
  // nonfinite, odd significands that tie in the FP8 rounding, and significands
  // just above 2^23 that can carry in it
  function automatic logic [31:0] gen_c(vmode_e mode);
    logic [31:0] x;
    x = {rnd()};
    if (mode == V_KILL) return {1'b0, 8'(KILL_CEXP), x[22:0]};
    if (mode == V_BOUND) return bound_bottom ? BOUND_BOTTOM_C : BOUND_TOP_C;
    if (mode == V_SAT) return {1'b0, 8'd127, x[22:0]};
    case (rnd_below(16))
      0:       return {x[31], 8'd1, x[22:0]};
      1:       return {x[31], 8'd254, x[22:0]};
      2:       return {x[31], 8'(2 + rnd_below(40)), x[22:0]};
      3:       return {x[31], 8'(200 + rnd_below(54)), x[22:0]};
      4:       return {x[31], 8'd0, chance(50) ? 23'd0 : x[22:0]};
      5:       return chance(50) ? {x[31], 8'hFF, 23'd0} : {x[31], 8'hFF, x[22:1], 1'b1};
      6:       return {1'b1, 8'(120 + rnd_below(10)), x[22:0]};
      7, 8:    return {1'b0, 8'(120 + rnd_below(10)), x[22:1], 1'b1};
      9, 10:   return {1'b0, 8'(120 + rnd_below(10)), 23'(1 + rnd_below(90))};
      default: return {1'b0, 8'(120 + rnd_below(10)), x[22:0]};
    endcase
  endfunction

  // One pass with its pages, chunks and expected scores
  // K scales: near one, wide, tiny, huge, zero, negative and nonfinite
  int fp8_percent;
  int fp8_tokens;
  int seen_fp8_sat;
  logic [63:0] chunk_scale_q[$];
  logic [31:0] expect_vs_q[$];

  // Smallest K significand whose product with c's rounds up to 2^32, which
  // exists only for c significands just above 2^23
  function automatic logic [31:0] carry_kscale(logic [31:0] c, logic [31:0] x);
    logic [47:0] low;
    logic [24:0] sig;
    low = 48'h7FFF_FFFF_C000;
    sig = 25'((low + 48'({1'b1, c[22:0]}) - 1) / 48'({1'b1, c[22:0]}));
    if (sig[24:23] == 2'b01 && 48'(sig) * 48'({1'b1, c[22:0]}) < 48'h8000_0000_0000)
      x[22:0] = sig[22:0];
    return x;
  endfunction

  function automatic logic [31:0] gen_kscale(logic [31:0] c);
    logic [31:0] x;
    x = {rnd()};
    if (c[22:0] != '0 && c[22:0] <= 23'd90 && chance(50)) begin
      x[30:23] = 8'(120 + rnd_below(14));
      return carry_kscale(c, x);
    end
    case (rnd_below(16))
      0, 1, 2: x[30:23] = 8'(120 + rnd_below(14));
      3: x[30:23] = 8'(rnd_below(256));
      4: x[30:23] = 8'(60 + rnd_below(30));
      5: x[30:23] = 8'(150 + rnd_below(30));
      6: x[30:0] = '0;
      7: x[30:23] = 8'hFF;
      8: x = 32'h3F80_0000;
      9: x[30:23] = chance(50) ? 8'd1 : 8'd254;
      10, 11: x[22:0] = {x[22:15], 1'b1, 14'd0};
      12: x[22:0] = '1;
      13, 14: x = carry_kscale(c, x);
      default: x = 32'hBF80_0000;
    endcase
    return x;
  endfunction

  // Ties and carries of the FP8 scale rounding, from the operands
  int seen_cs_tie;
  int seen_cs_carry;

  function automatic void count_cs(logic [31:0] c, logic [31:0] ks);
    logic [47:0] product;
    logic        top;
    if (c[30:23] == 8'd0 || c[30:23] == 8'hFF || ks[30:23] == 8'd0 || ks[30:23] == 8'hFF) return;
    product = {1'b1, c[22:0]} * {1'b1, ks[22:0]};
    top     = product[47];
    if (top ? (product[15:0] == 16'h8000) : (product[14:0] == 15'h4000)) seen_cs_tie++;
    if (top ? (&product[47:15]) : (&product[46:14])) seen_cs_carry++;
  endfunction

  function automatic void gen_pass(int dcode, vmode_e q_mode, vmode_e k_mode, int pages,
                                   int rows, bit pass_last_cmd);
    int          slot;
    int          d;
    logic [31:0] c_fp32;
    bf16_t       bound_q [64];
    qrow_t       qrow [EW_ROWS];
    bit          q_err;
    ew_job_t     job;
    slot      = passes % MAX_PASSES;
    d         = 64 << dcode;
    cur_dcode = dcode;
    bound_bottom = chance(50);
    c_fp32 = gen_c(q_mode);
    q_err  = chance(4);

    // Query rows
    for (int row = 0; row < EW_ROWS; row++) begin
      vmode_e mode;
      mode      = (q_mode == V_MODES) ? pick_mode() : q_mode;
      row_sign  = chance(50);
      qrow[row] = '0;
      qnf_tab[slot][row] = 1'b0;
      if (mode == V_BOUND) bound_row(row, bound_q);
      for (int e = 0; e < 256; e++) begin
        bf16_t v;
        if (mode == V_BOUND) v = (row < rows && e < 64) ? bound_q[e] : '0;
        else v = (row < rows && e < d) ? gen_q(mode) : '0;
        qmem[slot][row][e] = v;
        qrow[row][e]       = v;
        if (bf16_nonfinite(v)) qnf_tab[slot][row] = 1'b1;
      end
      qexp_tab[slot][row] = 8'(tb_max_exp16(qrow[row], d));
      // Rows beyond the pass carry noise the array must ignore
      if (row >= rows) qnf_tab[slot][row] = chance(30);
    end

    qinfo_tab[slot]            = '0;
    qinfo_tab[slot].cmd        = EW_CMD_W'(cmd_slot);
    qinfo_tab[slot].pass       = EW_PASS_W'(pass_in_cmd);
    qinfo_tab[slot].rows       = 4'(rows);
    qinfo_tab[slot].err        = q_err ? EW_ST_RDERR : EW_ST_OK;
    qinfo_tab[slot].err_detail = q_err ? 32'(2 + rnd_below(2)) : 32'd0;
    qinfo_tab[slot].scale_c    = c_fp32;
    lpage0_tab[slot]           = rnd_below(1000);

    // Pages
    for (int page = 0; page < pages; page++) begin
      int          err_tok;
      bit          nodata_page;
      logic [31:0] page_ks;
      logic [31:0] page_vs;
      job            = '0;
      job.cmd        = EW_CMD_W'(cmd_slot);
      job.pass       = EW_PASS_W'(pass_in_cmd);
      job.lpage      = EW_LPAGE_W'(lpage0_tab[slot] + page);
      job.lpage_end  = EW_LPAGE_W'(lpage0_tab[slot] + pages - 1);
      job.ppage      = rnd();
      job.ppage_ok   = 1'b1;
      job.tok_lo     = 4'(rnd());
      job.tok_hi     = 4'(rnd());
      job.part_first = (page == 0);
      job.part_last  = (page == pages - 1);
      job.pass_last  = (page == pages - 1);
      job.cmd_last   = (page == pages - 1) && pass_last_cmd;
      job.dcode      = 2'(dcode);
      job.rows       = 4'(rows);
      job.o_addr     = {rnd(), rnd()};
      job.err        = EW_ST_OK;
      job.fp8        = chance(fp8_percent);
      page_ks        = job.fp8 ? gen_kscale(c_fp32) : {rnd()};
      if (job.fp8) count_cs(c_fp32, page_ks);
      page_vs        = job.fp8 ? {rnd()} : 32'h3F80_0000;
      // A read error can land on any token of a page
      err_tok     = chance(10) ? rnd_below(16) : 16;
      nodata_page = chance(8);
      for (int row = 0; row < EW_ROWS; row++) begin
        mask_tab[slot][page][row] = chance(30) ? 16'hFFFF : 16'(rnd());
      end

      for (int tok = 0; tok < EW_TOKENS; tok++) begin
        krow_t     krow;
        vmode_e    mode;
        bit        nodata;
        bit        key_nonfinite;
        int        kexp;
        ew_score_t exp_score;
        ew_job_t   tok_job;

        tok_job = job;
        if (tok >= err_tok) begin
          tok_job.err        = EW_ST_RDERR;
          tok_job.err_detail = 32'd3;
        end
        nodata           = nodata_page || (tok >= err_tok);
        mode             = (k_mode == V_MODES) ? pick_mode() : k_mode;
        tok_sign         = chance(50);
        tok_zero_percent = rnd_below(60);
        krow          = '0;
        key_nonfinite = 1'b0;
        for (int e = 0; e < d; e++) begin
          // Keys of 1.0 (exponent field 126 is the row bound of that class)
          if (mode == V_BOUND) krow[e] = nodata ? 16'd0 : 16'h3F80;
          else krow[e] = nodata ? 16'd0 : gen_k(mode);
          if (bf16_nonfinite(krow[e])) key_nonfinite = 1'b1;
        end
        kexp = tb_max_exp16(krow, d);

        for (int chunk = 0; chunk < (1 << dcode); chunk++) begin
          ew_kchunk_t kc;
          kc         = '0;
          kc.job     = tok_job;
          kc.tok     = 4'(tok);
          kc.chunk   = 2'(chunk);
          kc.tok_end = (chunk == (1 << dcode) - 1);
          kc.nodata  = nodata;
          kc.kexp    = 8'(kexp);
          for (int lane = 0; lane < EW_LANES; lane++) kc.data[lane] = krow[64 * chunk + lane];
          chunk_q.push_back(kc);
          chunk_scale_q.push_back({page_vs, page_ks});
        end

        exp_score     = '0;
        exp_score.job = tok_job;
        exp_score.tok = 4'(tok);
        if (tok_job.err == EW_ST_OK && qinfo_tab[slot].err != EW_ST_OK) begin
          exp_score.job.err        = qinfo_tab[slot].err;
          exp_score.job.err_detail = qinfo_tab[slot].err_detail;
        end
        for (int row = 0; row < EW_ROWS; row++) begin
          exp_score.score[row] = EW_SCORE_W'(tb_score(qrow[row], krow, d, c_fp32, page_ks,
                                                       int'(job.fp8)));
          count_kills(qrow[row], krow, d, int'(qexp_tab[slot][row]), kexp, c_fp32, job.fp8,
                      exp_score.score[row]);
          if (row < rows && q_mode == V_BOUND && mode == V_BOUND && !nodata && !job.fp8) begin
            check_bound(row, exp_score.score[row]);
          end
          exp_score.vis[row]       = (row < rows) && !nodata && mask_tab[slot][page][row][tok];
          exp_score.nonfinite[row] = (row < rows) && (qnf_tab[slot][row] || key_nonfinite ||
                                                      fp32_nonfinite(c_fp32) ||
                                                      (job.fp8 && fp32_nonfinite(page_ks)));
          if (exp_score.nonfinite[row] && fp32_nonfinite(c_fp32)) seen_c_nonfinite++;
          if (exp_score.nonfinite[row] && job.fp8 && fp32_nonfinite(page_ks)) seen_ks_nonfinite++;
          if (row < rows && !nodata && c_fp32[30:23] == 8'd0 && tb_score_sum(qrow[row], krow, d) != 0)
            seen_c_zero++;
        end
        expect_q.push_back(exp_score);
        expect_vs_q.push_back(page_vs);
        if (job.fp8) fp8_tokens++;
        job_err_tab.push_back(tok_job.err);
        tokens_sent++;
      end
    end

    passes++;
    pass_in_cmd++;
    if (pass_last_cmd) begin
      pass_in_cmd = 0;
      cmd_slot    = (cmd_slot + 1) % 4;
    end
  endfunction

  // A pass of three pages cut after its first page: one part of the second
  // page arrives, then the staging buffer's closing token of that page and
  // the marker, whose pass is still open, so the marker frees the query
  function automatic void gen_stale_pass(int dcode);
    int         first_chunk;
    int         first_expect;
    int         chunks;
    int         partial;
    ew_kchunk_t closing;
    ew_kchunk_t marker;
    logic [63:0] scale;
    first_chunk  = chunk_q.size();
    first_expect = expect_q.size();
    gen_pass(dcode, V_NORMAL, V_NORMAL, 3, 1 + rnd_below(8), 1'b1);
    chunks  = 1 << dcode;
    partial = rnd_below(EW_TOKENS * chunks);
    closing = chunk_q[first_chunk+EW_TOKENS*chunks];
    scale   = chunk_scale_q[first_chunk+EW_TOKENS*chunks];
    stale_cut           = '0;
    stale_cut.valid     = 1'b1;
    stale_cut.cmd       = chunk_q[first_chunk].job.cmd;
    stale_cut.pass      = chunk_q[first_chunk].job.pass;
    stale_cut.lpage     = chunk_q[first_chunk].job.lpage;
    while (chunk_q.size() > first_chunk + EW_TOKENS * chunks + partial) begin
      void'(chunk_q.pop_back());
      void'(chunk_scale_q.pop_back());
    end
    while (expect_q.size() > first_expect + EW_TOKENS) begin
      void'(expect_q.pop_back());
      void'(expect_vs_q.pop_back());
      void'(job_err_tab.pop_back());
    end
    closing.tok     = 4'(EW_TOKENS - 1);
    closing.chunk   = 2'(chunks - 1);
    closing.tok_end = 1'b1;
    closing.nodata  = 1'b1;
    closing.data    = '0;
    chunk_q.push_back(closing);
    chunk_scale_q.push_back(scale);
    marker               = closing;
    marker.job.susp      = 1'b1;
    marker.job.pass_last = 1'b1;
    marker.job.cmd_last  = 1'b0;
    marker.job.ppage_ok  = 1'b0;
    chunk_q.push_back(marker);
    chunk_scale_q.push_back(scale);
    stale_due = partial / chunks + 2;
  endfunction

  // One command of one to three passes
  function automatic void gen_cmd(int dcode, vmode_e q_mode, vmode_e k_mode);
    int npass;
    npass = 1 + rnd_below(3);
    for (int pass = 0; pass < npass; pass++) begin
      gen_pass(dcode, q_mode, k_mode, 1 + rnd_below(3), 1 + rnd_below(8), pass == npass - 1);
    end
  endfunction

  // ===========================================================================
  // Driver, query emulation and checker
  // ===========================================================================

  int  seen_sat_max;
  int  seen_sat_min;
  int  seen_minus_one;
  int  seen_near_max;
  int  seen_near_min;
  int  seen_nonfinite;
  int  seen_query_err;
  int  seen_other_buffer;
  int  seen_c_nonfinite;
  int  seen_ks_nonfinite;
  int  seen_c_zero;

  // Error the job carried before the query's error was folded in
  ew_status_e job_err_tab[$];

  int  gap_percent;
  int  ready_percent;
  int  release_delay_max;
  bit  traffic_en;
  int  cycle;
  int  first_key_cycle;
  int  first_score_cycle;
  int  last_score_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d scores left", expect_q.size());

    if (!rst_n) begin
      // A chunk may already wait while reset is asserted
      score_ready <= 1'b0;
      key_valid   <= traffic_en && (chunk_q.size() != 0);
      key         <= (chunk_q.size() != 0) ? chunk_q[0] : 'x;
      key_kscale  <= (chunk_q.size() != 0) ? chunk_scale_q[0][31:0] : 'x;
      key_vscale  <= (chunk_q.size() != 0) ? chunk_scale_q[0][63:32] : 'x;
    end else begin
      // Score check
      if (score_valid && score_ready && job_stale(stale_cut, score.job)) begin
        stale_seen <= stale_seen + 1;
      end else if (score_valid && score_ready) begin
        ew_score_t want;
        if (expect_q.size() == 0) $fatal(1, "score with nothing expected");
        want = expect_q.pop_front();
        if (score_vscale !== expect_vs_q.pop_front()) $fatal(1, "V scale mismatch");
        if (want.job.fp8 && (want.score[0] == {1'b0, {(EW_SCORE_W - 1) {1'b1}}} ||
                             want.score[0] == {1'b1, {(EW_SCORE_W - 1) {1'b0}}})) seen_fp8_sat++;
        if (score !== want) begin
          for (int row = 0; row < EW_ROWS; row++) begin
            $display("row %0d got %h vis %b nf %b, want %h vis %b nf %b", row,
                     score.score[row], score.vis[row], score.nonfinite[row],
                     want.score[row], want.vis[row], want.nonfinite[row]);
          end
          $display("got job %h tok %0d, want job %h tok %0d", score.job, score.tok, want.job,
                   want.tok);
          $fatal(1, "score mismatch after %0d good scores", scores_checked);
        end
        for (int row = 0; row < EW_ROWS; row++) begin
          if (want.score[row] == {1'b0, {(EW_SCORE_W - 1) {1'b1}}}) seen_sat_max++;
          if (want.score[row] == {1'b1, {(EW_SCORE_W - 1) {1'b0}}}) seen_sat_min++;
          if (want.score[row] == '1) seen_minus_one++;
          if (want.score[row][47:46] == 2'b01 && !(&want.score[row][45:0])) seen_near_max++;
          if (want.score[row][47:46] == 2'b10 && (|want.score[row][45:0])) seen_near_min++;
          if (want.nonfinite[row]) seen_nonfinite++;
        end
        if (want.job.err != job_err_tab.pop_front()) seen_query_err++;
        scores_checked <= scores_checked + 1;
        if (first_score_cycle < 0) first_score_cycle <= cycle;
        last_score_cycle <= cycle;
      end
      score_ready <= chance(ready_percent);

      // Key driver
      if (key_valid && key_ready) begin
        void'(chunk_q.pop_front());
        void'(chunk_scale_q.pop_front());
        if (first_key_cycle < 0) first_key_cycle <= cycle;
      end
      if (!key_valid || key_ready) begin
        if (traffic_en && chunk_q.size() != 0 && !chance(gap_percent)) begin
          key_valid  <= 1'b1;
          key        <= chunk_q[0];
          key_kscale <= chunk_scale_q[0][31:0];
          key_vscale <= chunk_scale_q[0][63:32];
        end else begin
          key_valid  <= 1'b0;
          key        <= 'x;
          key_kscale <= 'x;
          key_vscale <= 'x;
        end
      end

      // Query buffer turnover
      if (q_valid && qdelay != 0) seen_other_buffer <= seen_other_buffer + 1;
      if (q_release) begin
        if (!q_valid) $fatal(1, "release without a current buffer");
        qcur   <= qcur + 1;
        qdelay <= (release_delay_max > 0 && chance(40)) ? rnd_below(release_delay_max + 1) : 0;
        qother <= chance(50);
      end else if (qdelay > 0) begin
        qdelay <= qdelay - 1;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic drain(string name);
    int start;
    start = cycle;
    while (chunk_q.size() != 0 || expect_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    $display("%-28s done, %0d scores checked, %0d cycles", name, scores_checked, cycle - start);
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int throughput_tokens;
    int throughput_cycles;
    int seed;

    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (32'(seed) * 32'h9E37_79B9);

    rst_n             = 1'b1;
    stale_cut         = '0;
    stale_seen        = 0;
    stale_due         = 0;
    key_valid         = 1'b0;
    score_ready       = 1'b0;
    traffic_en        = 1'b0;
    passes            = 0;
    qcur              = 0;
    qdelay            = 0;
    qother            = 0;
    cmd_slot          = 0;
    pass_in_cmd       = 0;
    cycle             = 0;
    scores_checked    = 0;
    tokens_sent       = 0;
    gap_percent       = 0;
    ready_percent     = 100;
    release_delay_max = 0;
    first_key_cycle   = -1;
    first_score_cycle = -1;
    last_score_cycle  = -1;
    seen_sat_max      = 0;
    seen_sat_min      = 0;
    seen_minus_one    = 0;
    seen_near_max     = 0;
    seen_near_min     = 0;
    seen_kill37_one   = 0;
    seen_kill37_zero  = 0;
    seen_kill38       = 0;
    seen_cs_tie       = 0;
    seen_cs_carry     = 0;
    seen_c_nonfinite  = 0;
    seen_ks_nonfinite = 0;
    seen_c_zero       = 0;
    seen_bound        = 0;
    seen_nonfinite    = 0;
    seen_query_err    = 0;
    seen_other_buffer = 0;
    fp8_percent       = 0;
    fp8_tokens        = 0;
    seen_fp8_sat      = 0;

    // Reset falls after time zero so the asynchronous reset sees an edge
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (key_ready || score_valid || q_release) $fatal(1, "outputs active in reset");
    rst_n <= 1'b1;

    // Latency and full rate, D = 64, no gaps, consumer always ready
    for (int n = 0; n < 4; n++) gen_pass(0, V_NORMAL, V_NORMAL, 3, 8, 1'b1);
    throughput_tokens = tokens_sent;
    traffic_en = 1'b1;
    drain("full rate D=64");
    throughput_cycles = last_score_cycle - first_key_cycle + 1;
    $display("MEASURE score_array latency %0d cycles key chunk to score, %0d tokens in %0d cycles at D=64",
             first_score_cycle - first_key_cycle, throughput_tokens, throughput_cycles);
    if (first_score_cycle - first_key_cycle != LATENCY) $fatal(1, "latency changed");
    if (throughput_cycles > throughput_tokens + LATENCY + 1) $fatal(1, "chunk rate below one");

    // FP8 pages at full rate, D = 64
    fp8_percent = 100;
    throughput_tokens = tokens_sent;
    first_key_cycle   = -1;
    first_score_cycle = -1;
    for (int n = 0; n < 4; n++) gen_pass(0, V_NORMAL, V_NORMAL, 3, 8, 1'b1);
    throughput_tokens = tokens_sent - throughput_tokens;
    drain("full rate FP8 D=64");
    throughput_cycles = last_score_cycle - first_key_cycle + 1;
    $display("MEASURE score_array FP8 latency %0d cycles key chunk to score, %0d tokens in %0d cycles at D=64",
             first_score_cycle - first_key_cycle, throughput_tokens, throughput_cycles);
    if (first_score_cycle - first_key_cycle != LATENCY) $fatal(1, "FP8 latency changed");
    if (throughput_cycles > throughput_tokens + LATENCY + 1) $fatal(1, "FP8 chunk rate below one");
    fp8_percent = 40;

    // Directed value classes at every head dimension
    for (int dcode = 0; dcode < 3; dcode++) begin
      for (int mode = 0; mode < V_BOUND; mode++) begin
        gen_pass(dcode, vmode_e'(mode), vmode_e'(mode), 1, 1 + rnd_below(8), 1'b1);
      end
      gen_pass(dcode, V_HUGE, V_HUGE, 1, 8, 1'b1);
      gen_pass(dcode, V_TINY, V_TINY, 1, 8, 1'b1);
      gen_pass(dcode, V_HUGE, V_TINY, 1, 8, 1'b1);
      gen_pass(dcode, V_ZERO, V_NORMAL, 1, 8, 1'b1);
      gen_pass(dcode, V_BOUND, V_BOUND, 1, 8, 1'b1);
      gen_pass(dcode, V_BOUND, V_BOUND, 1, 8, 1'b1);
      gen_pass(dcode, V_KILL, V_KILL, 2, 8, 1'b1);
      gen_pass(dcode, V_NORMAL, V_ZERO, 1, 8, 1'b1);
    end
    drain("directed value classes");

    // Random traffic with gaps, backpressure and late query buffers
    gap_percent       = 30;
    ready_percent     = 60;
    release_delay_max = 12;
    for (int n = 0; n < 12; n++) gen_cmd(rnd_below(3), V_MODES, V_MODES);
    drain("random, D mixed");

    // Heavy backpressure
    ready_percent = 15;
    gap_percent   = 5;
    for (int n = 0; n < 6; n++) gen_cmd(rnd_below(3), V_MODES, V_MODES);
    drain("heavy backpressure");

    // Stale pages and the marker after a cut
    for (int n = 0; n < 9; n++) begin
      stale_seen = 0;
      gen_stale_pass(n % 3);
      drain("stale pages and marker");
      for (int wait_cycles = 0; (wait_cycles < 2000) && (stale_seen != stale_due); wait_cycles++) begin
        @(posedge clk);
      end
      if (stale_seen != stale_due) $fatal(1, "%0d stale scores, expected %0d", stale_seen, stale_due);
      if (qcur != passes) $fatal(1, "the marker did not free the query buffer");
      stale_cut = '0;
      gen_cmd(rnd_below(3), V_MODES, V_MODES);
      drain("after a cut");
    end

    // Reset in mid-traffic, then traffic from the first cycle after reset
    ready_percent = 70;
    gap_percent   = 10;
    for (int n = 0; n < 4; n++) gen_cmd(rnd_below(3), V_MODES, V_MODES);
    repeat (40 + rnd_below(60)) @(posedge clk);
    traffic_en = 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    chunk_q.delete();
    chunk_scale_q.delete();
    expect_vs_q.delete();
    expect_q.delete();
    job_err_tab.delete();
    qcur   = passes;
    qdelay = 0;
    repeat (2) @(posedge clk);
    if (key_ready || score_valid || q_release) $fatal(1, "outputs active in reset");
    for (int n = 0; n < 6; n++) gen_cmd(rnd_below(3), V_MODES, V_MODES);
    traffic_en = 1'b1;
    rst_n <= 1'b1;
    drain("after mid-traffic reset");

    $display("%0d scores checked: %0d at the top, %0d at the bottom, %0d at -2^-32,",
             scores_checked, seen_sat_max, seen_sat_min, seen_minus_one);
    $display("%0d unsaturated in [2^14, 2^15), %0d unsaturated in (-2^15, -2^14)",
             seen_near_max, seen_near_min);
    $display("%0d terms at shift 37 giving one, %0d giving zero, %0d at shift 38",
             seen_kill37_one, seen_kill37_zero, seen_kill38);
    $display("%0d scores at a saturation bound built exactly", seen_bound);
    $display("%0d nonfinite rows, %0d tokens with the query's error", seen_nonfinite,
             seen_query_err);
    $display("%0d cycles with another pass's buffer presented", seen_other_buffer);
    if (seen_sat_max == 0 || seen_sat_min == 0 || seen_minus_one == 0 || seen_nonfinite == 0 ||
        seen_query_err == 0 || seen_other_buffer == 0 || seen_near_max == 0 ||
        seen_near_min == 0 || seen_kill37_one == 0 || seen_kill37_zero == 0 ||
        seen_kill38 == 0 || seen_bound == 0 || seen_c_zero == 0 || seen_c_nonfinite == 0) begin
      $fatal(1, "a directed class was never reached");
    end
    $display("%0d rows with a zero c and a nonzero sum, %0d marked by a nonfinite c",
             seen_c_zero, seen_c_nonfinite);
    $display("%0d FP8 tokens, %0d FP8 row 0 scores saturated, %0d rows marked by a nonfinite K scale",
             fp8_tokens, seen_fp8_sat, seen_ks_nonfinite);
    $display("%0d FP8 pages with a tie in the scale rounding, %0d with a carry", seen_cs_tie,
             seen_cs_carry);
    $display("%0d combined scales checked, %0d FP8 scales rounded up to 2^31", cs_checked,
             cs_carried);
    if (fp8_tokens == 0 || seen_fp8_sat == 0 || seen_ks_nonfinite == 0 || seen_cs_tie == 0 ||
        seen_cs_carry == 0 || cs_checked == 0 || cs_carried == 0) begin
      $fatal(1, "an FP8 class was never reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
