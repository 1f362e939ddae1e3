// =============================================================================
// ew_tb_cmd.svh
// One attend command: shape, memory image and expected results
// =============================================================================

class ew_tb_cmd;

  // Directed source element: row j (keys 0 to T - 1, values T to 2T - 1)
  typedef struct {
    int unsigned row;
    int unsigned elem;
    bit [15:0]   value;
  } app_spot_t;

  // Shape
  bit [15:0] tag;
  int unsigned groups;
  int unsigned tokens;
  int unsigned dcode;
  int unsigned len;
  int unsigned mask_mode = int'(EW_MASK_NONE);
  bit window_en = 1'b0;
  int unsigned window = 0;
  bit [7:0] tree[8];
  bit [15:0] part_pages = 256;
  real sharpness = 1.0;
  bit poison = 1'b1;  // nonfinite data where no row looks
  int fault_lpage = -1;  // all-ones block-table entry
  int unsigned extra_shift = 0;
  bit fp8 = 1'b0;
  bit append = 1'b0;

  // Append source and inverse scales (pair 0 for the page of L - T)
  longint unsigned app_addr;
  bit [31:0] k_inv[2] = '{32'h3F80_0000, 32'h3F80_0000};
  bit [31:0] v_inv[2] = '{32'h3F80_0000, 32'h3F80_0000};
  int app_emin = 121;
  int app_emax = 127;
  // Read by the scoreboard through the handle, which the linter does not follow
  // verilator lint_off UNUSEDSIGNAL
  bit app_skip_rows = 1'b0;  // rows of a failed source read may hold either image
  // verilator lint_on UNUSEDSIGNAL
  bit app_no_write = 1'b0;  // a failed translation writes no row
  app_spot_t app_spots[$];

  // Data ranges, as biased BF16 exponents
  int q_emin = 121;
  int q_emax = 127;
  int k_emin = 121;
  int k_emax = 127;
  int v_emin = 118;
  int v_emax = 127;
  bit v_positive = 1'b0;

  // Directed data
  bit scale_given = 1'b0;
  bit [31:0] scale_bits;
  int dominant = -1;  // position whose key follows query row 0
  int dominant_exp = 0;
  int cancel_col = -1;  // column whose visible values cancel in pairs
  int residual_exp = 0;
  bit check_accuracy = 1'b1;

  // Layout
  int unsigned dim;
  int unsigned rows;
  int unsigned block_bytes;
  int unsigned page_shift;
  int unsigned first_page;
  int unsigned last_page;
  int unsigned ppage[];
  longint unsigned bt_base;
  longint unsigned k_base;
  longint unsigned v_base;
  longint unsigned q_addr;
  longint unsigned o_addr;
  longint unsigned lse_addr;
  longint unsigned out_span;
  longint unsigned lse_span;
  bit [31:0] scale_c;
  bit [31:0] words[32];
  longint unsigned desc_addr;
  bit [31:0] rec[8];
  int unsigned fetched[int unsigned];  // logical page by physical page

  // Set and read by the environment and scoreboard through the handle, which
  // the linter does not follow
  // verilator lint_off UNUSEDSIGNAL
  bit high;
  bit accepted;
  bit key_seen;
  longint unsigned accept_cycle;
  longint unsigned first_key_cycle;
  longint unsigned record_aw_cycle;
  longint unsigned app_last_aw;  // AW cycle of the last write to an appended row
  // verilator lint_on UNUSEDSIGNAL

  function new(bit [15:0] tag_value, int unsigned groups_value, int unsigned tokens_value,
               int unsigned dcode_value, int unsigned len_value);
    tag    = tag_value;
    groups = groups_value;
    tokens = tokens_value;
    dcode  = dcode_value;
    len    = len_value;
    foreach (tree[i]) tree[i] = 8'hFF;
  endfunction

  function int unsigned status();
    return 32'(rec[0][23:16]);
  endfunction

  function void set_scale(bit [31:0] bits);
    scale_given = 1'b1;
    scale_bits  = bits;
  endfunction

  // Outputs of a successful command go to the float64 check unless the test
  // expects results that the float64 reference cannot give. The scoreboard
  // dumps BF16 rows and this class keeps no FP8 scales, so an FP8 command
  // built here is compared with the model only.
  function bit accuracy_wanted();
    return status() == 0 && check_accuracy && !fp8;
  endfunction

  function string describe();
    return $sformatf(
        "tag %0d G %0d T %0d D %0d L %0d mask %0d window %0d/%0d",
        tag,
        groups,
        tokens,
        dim,
        len,
        mask_mode,
        window_en,
        window
    );
  endfunction

  // A four-beat burst at a 256-byte step of a K or V block this command fetches
  function bit kv_burst(longint unsigned addr, int unsigned arlen, bit key);
    longint unsigned base = key ? k_base : v_base;
    longint unsigned offset;
    if (arlen != 3 || addr < base || dim == 0) return 1'b0;
    offset = addr - base;
    if (!fetched.exists(int'(offset >> page_shift))) return 1'b0;
    offset &= (64'd1 << page_shift) - 1;
    return offset < 64'(block_bytes) && offset[7:0] == 0;
  endfunction

  function longint unsigned key_block(int unsigned lpage);
    return k_base + (longint'(ppage[lpage]) << page_shift);
  endfunction

  function longint unsigned value_block(int unsigned lpage);
    return v_base + (longint'(ppage[lpage]) << page_shift);
  endfunction

  // Logical page of a K or V burst this command fetches, -1 for other reads
  function int page_of(longint unsigned addr, int unsigned arlen, bit key);
    longint unsigned base = key ? k_base : v_base;
    if (!kv_burst(addr, arlen, key)) return -1;
    return int'(fetched[int'((addr-base)>>page_shift)]);
  endfunction

  // Writes the descriptor, runs the model on it and keeps the expected record
  function void place(ew_tb_mem mem, longint unsigned addr);
    desc_addr = addr;
    for (int i = 0; i < 32; i++) mem.put32(desc_addr + 4 * i, words[i]);
    void'(tb_model_run(desc_addr));
    for (int i = 0; i < 8; i++) rec[i] = tb_model_record(i);
  endfunction

  // Token positions below this are seen by no row
  function int unsigned seen_lo();
    int lo = int'(len) - int'(tokens) - int'(window) + 1;
    if (!window_en || lo < 0) return 0;
    return lo;
  endfunction

  // ===========================================================================
  // Memory image
  // ===========================================================================

  function void build(ew_tb_mem mem, ew_tb_alloc alloc);
    int unsigned pool;
    int unsigned order[];
    int unsigned row_bytes;
    bit    [7:0] flags;

    dim         = 64 << dcode;
    rows        = groups * tokens;
    block_bytes = EW_TOKENS * dim * 2;
    row_bytes   = 2 * dim;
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
    bt_base  = alloc.get(round_up(4 * (64'(last_page) + 1), 64) + 128, 64);
    k_base   = alloc.get(longint'(pool) << page_shift, 64'd1 << page_shift);
    v_base   = alloc.get(longint'(pool) << page_shift, 64'd1 << page_shift);
    q_addr   = alloc.get(rows * row_bytes, 256);
    out_span = round_up((64'(rows) + 1) * 64'(row_bytes), 256);
    o_addr   = alloc.get(out_span, 256);
    lse_span = round_up(64'(4 * rows), 64) + 64;
    lse_addr = alloc.get(lse_span, 64);

    // Block table, all ones outside the fetched pages
    mem.fill(bt_base, round_up(4 * (64'(last_page) + 1), 64) + 128, 32'hFFFF_FFFF);
    for (int unsigned lp = first_page; lp <= last_page; lp++) begin
      mem.put32(bt_base + 4 * lp, (int'(lp) == fault_lpage) ? 32'hFFFF_FFFF : ppage[lp]);
    end

    // Keys and values of the fetched pages
    for (int unsigned lp = first_page; lp <= last_page; lp++) begin
      longint unsigned kp = k_base + (longint'(ppage[lp]) << page_shift);
      longint unsigned vp = v_base + (longint'(ppage[lp]) << page_shift);
      for (int unsigned t = 0; t < EW_TOKENS; t++) begin
        int unsigned pos = EW_TOKENS * lp + t;
        bit          unseen = (pos >= len) || (pos < seen_lo());
        for (int unsigned l = 0; l < row_bytes / 64; l++) begin
          put_data_line(mem, kp + t * row_bytes + 64 * l, unseen, k_emin, k_emax, 1'b0);
          put_data_line(mem, vp + t * row_bytes + 64 * l, unseen, v_emin, v_emax, v_positive);
        end
      end
    end

    // Queries
    for (int unsigned l = 0; l < rows * row_bytes / 64; l++) begin
      put_data_line(mem, q_addr + 64 * l, 1'b0, q_emin, q_emax, 1'b0);
    end
    put_append_source(mem, alloc);
    if (cancel_col >= 0) put_cancel_pairs(mem);
    if (dominant >= 0) put_dominant_key(mem);

    // Sentinels around the outputs
    mem.fill(o_addr, out_span, 32'hA5A5_5A5A);
    mem.fill(lse_addr, lse_span, 32'hC3C3_3C3C);

    scale_c = scale_given ? scale_bits : real_to_fp32(LOG2E / $sqrt(real'(dim)) * sharpness);

    // Descriptor words
    flags = 8'(mask_mode << EW_FL_MASK) | 8'(window_en << EW_FL_WINDOW) | 8'(fp8 << EW_FL_FP8) |
        8'(append << EW_FL_APPEND);
    foreach (words[i]) words[i] = '0;
    words[EW_DW_HDR] = {8'(EW_OP_ATTEND), flags, tag};
    words[EW_DW_SHAPE] = {
      2'b0, 6'd3, 2'b0, 6'(page_shift), 6'b0, 2'(dcode), 4'(tokens), 4'(groups)
    };
    words[EW_DW_LEN] = len;
    words[EW_DW_PAGES] = {part_pages, 16'(first_page)};
    for (int i = 0; i < 4; i++) begin
      words[EW_DW_INLINE+i] = (first_page + i <= last_page) ? ppage[first_page+i] : 32'h0;
    end
    set_addr(EW_DW_BT, bt_base);
    set_addr(EW_DW_KBASE, k_base);
    set_addr(EW_DW_VBASE, v_base);
    set_addr(EW_DW_QADDR, q_addr);
    set_addr(EW_DW_OADDR, o_addr);
    set_addr(EW_DW_LSEADDR, lse_addr);
    words[EW_DW_SCALE]  = scale_c;
    words[EW_DW_WINDOW] = window;
    for (int i = 0; i < 8; i++) words[EW_DW_TREE+i/4][8*(i%4)+:8] = tree[i];
    set_append_words();
  endfunction

  function void set_addr(int word, longint unsigned addr);
    words[word]   = addr[31:0];
    words[word+1] = addr[63:32];
  endfunction

  // 32 elements of one row, random or nonfinite
  function void put_data_line(ew_tb_mem mem, longint unsigned addr, bit unseen, int emin, int emax,
                              bit positive);
    line_t line;
    for (int e = 0; e < 32; e++) begin
      if (unseen && poison) begin
        line[16*e+:16] = POISON[stim_range(POISON_COUNT-1)];
      end else begin
        line[16*e+:16] = rand_bf16(emin, emax);
        if (positive) line[16*e+15] = 1'b0;
      end
    end
    mem.put_line(addr, line);
  endfunction

  // ===========================================================================
  // Append
  // ===========================================================================

  // Positions L - T to L - 1
  function bit appended(int unsigned pos);
    return append && pos < len && pos + tokens >= len;
  endfunction

  function int unsigned elem_bytes();
    return fp8 ? 1 : 2;
  endfunction

  // Cache address of the row of token pos on one side
  function longint unsigned cache_row(bit value_side, int unsigned pos);
    return (value_side ? v_base : k_base) + (longint'(ppage[pos/EW_TOKENS]) << page_shift) +
        64'(pos % EW_TOKENS) * 64'(dim * elem_bytes());
  endfunction

  function longint unsigned source_bytes();
    return 64'(4 * tokens * dim);
  endfunction

  // The source is drawn from a generator of its own and the cache rows are
  // filled without draws, so the other data of a seed stay as they were
  function void put_append_source(ew_tb_mem mem, ew_tb_alloc alloc);
    longint unsigned saved = stim_state;
    if (!append) return;
    app_addr   = alloc.get(source_bytes() + 64, 64);
    stim_state = saved ^ 64'h5DEE_CE66_D1CE_4E5B;
    if (stim_state == 0) stim_state = 1;
    for (longint unsigned a = 0; a < source_bytes(); a += 64) begin
      put_data_line(mem, app_addr + a, 1'b0, app_emin, app_emax, 1'b0);
    end
    stim_state = saved;
    foreach (app_spots[i]) begin
      put16(mem, app_addr + 64'(2 * dim * app_spots[i].row + 2 * app_spots[i].elem),
            app_spots[i].value);
    end

    // Guard line after the source
    mem.fill(app_addr + source_bytes(), 64, 32'h7FC0_7FC0);

    // Nonfinite rows where the new tokens go, so attention that reads them
    // from memory instead of the source fails
    for (int unsigned pos = len - tokens; pos < len; pos++) begin
      for (int side = 0; side < 2; side++) begin
        mem.fill(cache_row(1'(side), pos), 64'(dim * elem_bytes()),
                 fp8 ? 32'hFF7F_7FFF : 32'hFF80_7FC0);
      end
    end
  endfunction

  function void set_append_words();
    if (!append) return;
    set_addr(EW_DW_APPADDR, app_addr);
    words[EW_DW_KINV0] = k_inv[0];
    words[EW_DW_VINV0] = v_inv[0];
    words[EW_DW_KINV1] = k_inv[1];
    words[EW_DW_VINV1] = v_inv[1];
  endfunction

  // Bytes of the cache rows an append may write
  function bit append_row_byte(longint unsigned addr);
    longint unsigned row_bytes = 64'(dim * elem_bytes());
    if (!append || app_no_write || dim == 0) return 1'b0;
    for (int unsigned pos = len - tokens; pos < len; pos++) begin
      for (int side = 0; side < 2; side++) begin
        longint unsigned row = cache_row(1'(side), pos);
        if (addr >= row && addr < row + row_bytes) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Directed data
  // ===========================================================================

  function longint unsigned key_addr(int unsigned pos);
    return k_base + (longint'(ppage[pos/EW_TOKENS]) << page_shift) +
        64'(pos % EW_TOKENS) * 64'(2 * dim);
  endfunction

  function longint unsigned value_addr(int unsigned pos);
    return v_base + (longint'(ppage[pos/EW_TOKENS]) << page_shift) +
        64'(pos % EW_TOKENS) * 64'(2 * dim);
  endfunction

  function bit [15:0] get16(ew_tb_mem mem, longint unsigned addr);
    bit [31:0] word = mem.get32(addr & ~64'h3);
    return addr[1] ? word[31:16] : word[15:0];
  endfunction

  function void put16(ew_tb_mem mem, longint unsigned addr, bit [15:0] x);
    bit [31:0] word = mem.get32(addr & ~64'h3);
    if (addr[1]) word[31:16] = x;
    else word[15:0] = x;
    mem.put32(addr & ~64'h3, word);
  endfunction

  // Token t and t + 8 of a page share their key, so their probabilities are
  // equal, and their values in the cancel column are opposite. A visible token
  // without a partner holds a small residual there, which is the whole exact
  // output of that column.
  function void put_cancel_pairs(ew_tb_mem mem);
    int unsigned col = cancel_col;
    for (int unsigned pos = seen_lo(); pos < len; pos++) begin
      int unsigned t = pos % EW_TOKENS;
      bit paired = (t < EW_TOKENS / 2) ? (pos + EW_TOKENS / 2 < len) :
          (pos - EW_TOKENS / 2 >= seen_lo());
      if (!paired) begin
        put16(mem, value_addr(pos) + 2 * col, rand_bf16(residual_exp, residual_exp));
      end else if (t >= EW_TOKENS / 2) begin
        int unsigned partner = pos - EW_TOKENS / 2;
        for (int unsigned l = 0; l < 2 * dim / 64; l++) begin
          mem.put_line(key_addr(pos) + 64 * l, mem.get_line(key_addr(partner) + 64 * l));
        end
        put16(mem, value_addr(pos) + 2 * col, get16(mem, value_addr(partner) + 2 * col) ^ 16'h8000);
      end
    end
  endfunction

  // The key has the signs of query row 0, so that row scores it far above the rest
  function void put_dominant_key(ew_tb_mem mem);
    for (int unsigned d = 0; d < dim; d++) begin
      bit [15:0] x = rand_bf16(dominant_exp, dominant_exp);
      x[15] = 1'(get16(mem, q_addr + 2 * d) >> 15);
      put16(mem, key_addr(dominant) + 2 * d, x);
    end
  endfunction

endclass
