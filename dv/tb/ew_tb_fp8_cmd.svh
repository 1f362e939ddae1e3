// =============================================================================
// ew_tb_fp8_cmd.svh
// FP8 attend command: E4M3 caches and scale table
// =============================================================================

class ew_tb_fp8_cmd extends ew_tb_cmd;

  localparam bit [7:0] FP8_NAN_POS = 8'h7F;
  localparam bit [7:0] FP8_NAN_NEG = 8'hFF;
  localparam bit [31:0] FP32_POISON = 32'h7FC0_0000;

  typedef enum int {
    SCALE_POW2,    // random powers of two, exact in the dequantized dump
    SCALE_RANDOM,  // random FP32 significands, model comparison only
    SCALE_FIXED    // ks_fixed and vs_fixed on every page
  } scale_mode_e;

  typedef struct {
    int unsigned pos;
    int unsigned elem;
    bit [7:0]    code;
  } spot_t;

  // E4M3 data ranges, as exponent fields 0 to 15
  int k8_emin = 4;
  int k8_emax = 9;
  int v8_emin = 1;
  int v8_emax = 12;
  bit v8_largest = 1'b0;  // every value element is +-448
  bit k8_largest = 1'b0;

  // Scales
  scale_mode_e scale_mode = SCALE_POW2;
  int ks_pow_min = -3;
  int ks_pow_max = 1;
  int vs_pow_min = -4;
  int vs_pow_max = 4;
  bit [31:0] ks_fixed = 32'h3F80_0000;
  bit [31:0] vs_fixed = 32'h3F80_0000;
  int unsigned scale_shift = 3;
  bit [31:0] kscale[];  // by logical page
  bit [31:0] vscale[];

  // Directed codes placed after the random fill
  spot_t key_spots[$];
  spot_t value_spots[$];

  longint unsigned scale_base;
  bit float64 = 1'b1;  // cleared where the float64 reference does not apply
  // Set by the FP8 tests through a class handle, which the linter does not follow
  /* verilator lint_off UNUSEDSIGNAL */
  bit dumped = 1'b0;
  /* verilator lint_on UNUSEDSIGNAL */

  function new(bit [15:0] tag_value, int unsigned groups_value, int unsigned tokens_value,
               int unsigned dcode_value, int unsigned len_value);
    super.new(tag_value, groups_value, tokens_value, dcode_value, len_value);
    fp8 = 1'b1;

    // The scoreboard dumps BF16 caches only, so FP8 commands write their own dump
    check_accuracy = 1'b0;
  endfunction

  // ===========================================================================
  // Number formats
  // ===========================================================================

  // These look at some fields only, so the other bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  static function bit fp8_is_nan(bit [7:0] x);
    return x[6:0] == 7'h7F;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  static function real pow2_real(int p);
    return $bitstoreal({1'b0, 11'(1023 + p), 52'b0});
  endfunction

  static function real fp8_to_real(bit [7:0] x);
    real mag;
    if (x[6:3] == 0) mag = real'(x[2:0]) * pow2_real(-9);
    else mag = real'(8 + int'(x[2:0])) * pow2_real(int'(x[6:3]) - 10);
    return x[7] ? -mag : mag;
  endfunction

  // FP32 input as the datapath takes it, with a zero exponent field flushed
  static function real fp32_input(bit [31:0] x);
    if (x[30:23] == 0) return 0.0;
    return fp32_to_real(x);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  static function bit fp32_finite(bit [31:0] x);
    return x[30:23] != 8'hFF;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A scale whose dequantized values are exact in BF16
  static function bit scale_exact(bit [31:0] x);
    return fp32_finite(x) && (x[30:23] == 0 || x[22:0] == 0);
  endfunction

  // Exact BF16 pattern of a real, fatal when the value does not fit
  static function bit [15:0] real_to_bf16(real x);
    bit [63:0] d = $realtobits(x);
    int        e = int'(d[62:52]) - 1023 + 127;
    if (x == 0.0) return 16'h0000;
    if (d[44:0] != 0 || e < 1 || e > 254) $fatal(1, "fp8: %g is not exact in BF16", x);
    return {d[63], 8'(e), d[51:45]};
  endfunction

  // Zero-mean E4M3 with an exponent field in [emin, emax], never NaN
  function bit [7:0] rand_fp8(int emin, int emax);
    bit [7:0] x;
    x[7]   = 1'(stim_range(1));
    x[6:3] = 4'(stim_range(emax, emin));
    x[2:0] = 3'(stim_range(7));
    if (fp8_is_nan(x)) x[2:0] = 3'd6;
    return x;
  endfunction

  function bit [31:0] pow2_fp32(int lo, int hi);
    bit [31:0] x = '0;
    x[30:23] = 8'(127 + int'(stim_range(hi - lo)) + lo);
    return x;
  endfunction

  function bit [31:0] rand_fp32(int lo, int hi);
    bit [31:0] x = pow2_fp32(lo, hi);
    x[22:0] = 23'(stim_next());
    return x;
  endfunction

  // ===========================================================================
  // Memory image
  // ===========================================================================

  function void build(ew_tb_mem mem, ew_tb_alloc alloc);
    int unsigned pool;
    int unsigned order[];
    bit    [7:0] flags;

    dim         = 64 << dcode;
    rows        = groups * tokens;
    block_bytes = EW_TOKENS * dim;
    page_shift  = $clog2(block_bytes) + extra_shift;
    first_page  = seen_lo() / EW_TOKENS;
    last_page   = (len - 1) / EW_TOKENS;

    // Physical pages, distinct and shuffled
    pool        = 2 * (last_page + 1) + 8;
    order       = new[pool];
    foreach (order[i]) order[i] = i;
    for (int i = pool - 1; i > 0; i--) begin
      int j = stim_range(i);
      int unsigned x = order[i];
      order[i] = order[j];
      order[j] = x;
    end
    ppage = new[last_page + 1];
    foreach (ppage[i]) ppage[i] = order[i];
    fetched.delete();
    for (int unsigned lp = first_page; lp <= last_page; lp++) fetched[ppage[lp]] = lp;

    // Addresses
    bt_base    = alloc.get(round_up(4 * (64'(last_page) + 1), 64) + 128, 64);
    k_base     = alloc.get(longint'(pool) << page_shift, 64'd1 << page_shift);
    v_base     = alloc.get(longint'(pool) << page_shift, 64'd1 << page_shift);
    scale_base = alloc.get(longint'(pool) << scale_shift, 8);
    q_addr     = alloc.get(rows * 2 * dim, 256);
    out_span   = round_up((64'(rows) + 1) * 64'(2 * dim), 256);
    o_addr     = alloc.get(out_span, 256);
    lse_span   = round_up(64'(4 * rows), 64) + 64;
    lse_addr   = alloc.get(lse_span, 64);

    // Block table, all ones outside the fetched pages
    mem.fill(bt_base, round_up(4 * (64'(last_page) + 1), 64) + 128, 32'hFFFF_FFFF);
    for (int unsigned lp = first_page; lp <= last_page; lp++) begin
      mem.put32(bt_base + 4 * lp, (int'(lp) == fault_lpage) ? 32'hFFFF_FFFF : ppage[lp]);
    end

    // Scale table, NaN in every entry that no fetched page owns
    draw_scales();
    mem.fill(scale_base, round_up(longint'(pool) << scale_shift, 4), FP32_POISON);
    for (int unsigned lp = first_page; lp <= last_page; lp++) begin
      longint unsigned entry = scale_base + (longint'(ppage[lp]) << scale_shift);
      mem.put32(entry, kscale[lp]);
      mem.put32(entry + 4, vscale[lp]);
    end

    // Keys and values of the fetched pages
    for (int unsigned lp = first_page; lp <= last_page; lp++) begin
      longint unsigned kp = k_base + (longint'(ppage[lp]) << page_shift);
      longint unsigned vp = v_base + (longint'(ppage[lp]) << page_shift);
      for (int unsigned t = 0; t < EW_TOKENS; t++) begin
        int unsigned pos = EW_TOKENS * lp + t;
        bit          unseen = (pos >= len) || (pos < seen_lo());
        for (int unsigned l = 0; l < dim / 64; l++) begin
          put_fp8_line(mem, kp + t * dim + 64 * l, unseen, k8_emin, k8_emax, k8_largest);
          put_fp8_line(mem, vp + t * dim + 64 * l, unseen, v8_emin, v8_emax, v8_largest);
        end
      end
    end
    foreach (key_spots[i])
    put8(mem, fp8_key_addr(key_spots[i].pos) + 64'(key_spots[i].elem), key_spots[i].code);
    foreach (value_spots[i]) begin
      put8(mem, fp8_value_addr(value_spots[i].pos) + 64'(value_spots[i].elem), value_spots[i].code);
    end

    // Queries
    for (int unsigned l = 0; l < rows * 2 * dim / 64; l++) begin
      put_data_line(mem, q_addr + 64 * l, 1'b0, q_emin, q_emax, 1'b0);
    end
    put_append_source(mem, alloc);

    // Sentinels around the outputs
    mem.fill(o_addr, out_span, 32'hA5A5_5A5A);
    mem.fill(lse_addr, lse_span, 32'hC3C3_3C3C);

    scale_c = scale_given ? scale_bits : real_to_fp32(LOG2E / $sqrt(real'(dim)) * sharpness);

    // Descriptor words
    flags = 8'(mask_mode << EW_FL_MASK) | 8'(window_en << EW_FL_WINDOW) | 8'(1 << EW_FL_FP8) |
        8'(append << EW_FL_APPEND);
    foreach (words[i]) words[i] = '0;
    words[EW_DW_HDR] = {8'(EW_OP_ATTEND), flags, tag};
    words[EW_DW_SHAPE] = {
      2'b0, 6'(scale_shift), 2'b0, 6'(page_shift), 6'b0, 2'(dcode), 4'(tokens), 4'(groups)
    };
    words[EW_DW_LEN] = len;
    words[EW_DW_PAGES] = {part_pages, 16'(first_page)};
    for (int i = 0; i < 4; i++) begin
      words[EW_DW_INLINE+i] = (first_page + i <= last_page) ? ppage[first_page+i] : 32'h0;
    end
    set_addr(EW_DW_BT, bt_base);
    set_addr(EW_DW_KBASE, k_base);
    set_addr(EW_DW_VBASE, v_base);
    set_addr(EW_DW_SBASE, scale_base);
    set_addr(EW_DW_QADDR, q_addr);
    set_addr(EW_DW_OADDR, o_addr);
    set_addr(EW_DW_LSEADDR, lse_addr);
    words[EW_DW_SCALE]  = scale_c;
    words[EW_DW_WINDOW] = window;
    for (int i = 0; i < 8; i++) words[EW_DW_TREE+i/4][8*(i%4)+:8] = tree[i];
    set_append_words();
  endfunction

  // Scales already set by a test are kept
  function void draw_scales();
    int unsigned pages = last_page + 1;
    if (kscale.size() == pages && vscale.size() == pages) return;
    kscale = new[pages];
    vscale = new[pages];
    for (int unsigned lp = 0; lp < pages; lp++) begin
      case (scale_mode)
        SCALE_POW2: begin
          kscale[lp] = pow2_fp32(ks_pow_min, ks_pow_max);
          vscale[lp] = pow2_fp32(vs_pow_min, vs_pow_max);
        end
        SCALE_RANDOM: begin
          kscale[lp] = rand_fp32(ks_pow_min, ks_pow_max);
          vscale[lp] = rand_fp32(vs_pow_min, vs_pow_max);
        end
        default: begin
          kscale[lp] = ks_fixed;
          vscale[lp] = vs_fixed;
        end
      endcase
    end
  endfunction

  // 64 elements of one row, random or NaN where no row looks
  function void put_fp8_line(ew_tb_mem mem, longint unsigned addr, bit unseen, int emin, int emax,
                             bit largest);
    line_t line;
    for (int e = 0; e < 64; e++) begin
      if (unseen && poison) begin
        line[8*e+:8] = (stim_range(1) == 1) ? FP8_NAN_NEG : FP8_NAN_POS;
      end else if (largest) begin
        line[8*e+:8] = {1'(stim_range(1)), 7'h7E};
      end else begin
        line[8*e+:8] = rand_fp8(emin, emax);
      end
    end
    mem.put_line(addr, line);
  endfunction

  function longint unsigned fp8_key_addr(int unsigned pos);
    return k_base + (longint'(ppage[pos/EW_TOKENS]) << page_shift) + 64'(pos % EW_TOKENS) *
        64'(dim);
  endfunction

  function longint unsigned fp8_value_addr(int unsigned pos);
    return v_base + (longint'(ppage[pos/EW_TOKENS]) << page_shift) + 64'(pos % EW_TOKENS) *
        64'(dim);
  endfunction

  function bit [7:0] get8(ew_tb_mem mem, longint unsigned addr);
    bit [31:0] word = mem.get32(addr & ~64'h3);
    return word[8*addr[1:0]+:8];
  endfunction

  function bit [7:0] model_byte(longint unsigned addr);
    line_t line;
    tb_model_read_line(addr & ~64'h3F, line);
    return line[8*addr[5:0]+:8];
  endfunction

  function void put8(ew_tb_mem mem, longint unsigned addr, bit [7:0] x);
    bit [31:0] word = mem.get32(addr & ~64'h3);
    word[8*addr[1:0]+:8] = x;
    mem.put32(addr & ~64'h3, word);
  endfunction

  // ===========================================================================
  // Float64 check
  // ===========================================================================

  // The float64 reference sees k x ks and v x vs, which is exact in BF16 only
  // for power-of-two or flushed scales, and NaN-free only where no row looks
  function bit float64_wanted();
    if (status() != 0 || !float64) return 1'b0;
    for (int unsigned lp = first_page; lp <= last_page; lp++) begin
      if (page_seen(lp) && !(scale_exact(kscale[lp]) && scale_exact(vscale[lp]))) return 1'b0;
    end
    foreach (key_spots[i]) if (seen_by_any(key_spots[i].pos)) return 1'b0;
    foreach (value_spots[i]) if (seen_by_any(value_spots[i].pos)) return 1'b0;
    return !scale_given || fp32_finite(scale_c);
  endfunction

  function bit page_seen(int unsigned lp);
    for (int unsigned t = 0; t < EW_TOKENS; t++) if (seen_by_any(EW_TOKENS * lp + t)) return 1'b1;
    return 1'b0;
  endfunction

  function bit seen_by_any(int unsigned pos);
    int unsigned new0 = len - tokens;
    if (pos >= len || pos < seen_lo()) return 1'b0;
    if (pos < new0 || mask_mode == int'(EW_MASK_NONE)) return 1'b1;
    for (int unsigned i = 0; i < tokens; i++) begin
      bit see = (mask_mode == int'(EW_MASK_CAUSAL)) ? (pos - new0 <= i) : tree[i][pos-new0];
      if (see && (!window_en || int'(pos) >= int'(new0 + i) - int'(window) + 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One dequantized row of D BF16 values, as 64-byte lines. Rows under an
  // inexact scale are dumped as NaN, which the check takes only where no row looks.
  function void dump_fp8_row(int fd, ew_tb_mem mem, string kind, longint unsigned addr,
                             bit [31:0] scale, int unsigned pos, bit from_model);
    real s = fp32_input(scale);
    $fwrite(fd, "%s %0d", kind, pos);
    for (int unsigned l = 0; l < 2 * dim / 64; l++) begin
      line_t line;
      for (int e = 0; e < 32; e++) begin
        longint unsigned at = addr + 64'(32 * l) + 64'(e);
        bit [7:0] x = from_model ? model_byte(at) : get8(mem, at);
        if (fp8_is_nan(x) || !scale_exact(scale)) line[16*e+:16] = 16'h7FC0;
        else line[16*e+:16] = real_to_bf16(fp8_to_real(x) * s);
      end
      $fwrite(fd, " %h", line);
    end
    $fwrite(fd, "\n");
  endfunction

  // Same records as the scoreboard's dump, with dequantized keys and values
  function void dump(int fd, ew_tb_mem mem);
    int unsigned row_bytes = 2 * dim;
    $fwrite(fd, "cmd %0d %0d %0d %0d %0d %0d %0d %0d %h %h\n", tag, groups, tokens, dim, len,
            mask_mode, window_en, window, {tree[7], tree[6], tree[5], tree[4], tree[3], tree[2],
                                           tree[1], tree[0]}, scale_c);
    for (int unsigned r = 0; r < rows; r++) dump_lines(fd, mem, "q", q_addr + r * row_bytes, r);

    // Appended rows are the model's quantized bytes, not what the engine wrote
    for (int unsigned pos = first_page * EW_TOKENS; pos < len; pos++) begin
      dump_fp8_row(fd, mem, "k", fp8_key_addr(pos), kscale[pos/EW_TOKENS], pos, appended(pos));
      dump_fp8_row(fd, mem, "v", fp8_value_addr(pos), vscale[pos/EW_TOKENS], pos, appended(pos));
    end
    for (int unsigned r = 0; r < rows; r++) dump_lines(fd, mem, "o", o_addr + r * row_bytes, r);
    for (int unsigned r = 0; r < rows; r++) begin
      $fwrite(fd, "lse %0d %h\n", r, mem.get32(lse_addr + 4 * r));
    end
    $fwrite(fd, "end\n");
    dumped = 1'b1;
  endfunction

  function void dump_lines(int fd, ew_tb_mem mem, string kind, longint unsigned addr,
                           int unsigned index);
    $fwrite(fd, "%s %0d", kind, index);
    for (int unsigned l = 0; l < 2 * dim / 64; l++) $fwrite(fd, " %h", mem.get_line(addr + 64 * l));
    $fwrite(fd, "\n");
  endfunction

endclass
