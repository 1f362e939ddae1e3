// =============================================================================
// ew_tb_cmd.svh
// One attend command: shape, memory image and expected results
// =============================================================================

class ew_tb_cmd;

  // Shape
  bit              [15:0] tag;
  int unsigned            groups                = 1;
  int unsigned            tokens                = 1;
  int unsigned            dcode                 = 1;
  int unsigned            len                   = 16;
  int unsigned            mask_mode             = int'(EW_MASK_NONE);
  bit                     window_en             = 1'b0;
  int unsigned            window                = 0;
  bit              [ 7:0] tree            [ 8];
  int unsigned            part_pages            = 256;
  real                    sharpness             = 1.0;
  bit                     poison                = 1'b1;  // nonfinite data where no row looks
  int                     fault_lpage           = -1;  // all-ones block-table entry
  int unsigned            extra_shift           = 0;

  // Layout
  int unsigned            dim;
  int unsigned            rows;
  int unsigned            block_bytes;
  int unsigned            page_shift;
  int unsigned            first_page;
  int unsigned            last_page;
  int unsigned            ppage           [];
  longint unsigned        bt_base;
  longint unsigned        k_base;
  longint unsigned        v_base;
  longint unsigned        q_addr;
  longint unsigned        o_addr;
  longint unsigned        lse_addr;
  longint unsigned        out_span;
  longint unsigned        lse_span;
  bit              [31:0] scale_c;
  bit              [31:0] words           [32];

  // Filled by the environment
  int unsigned            ring_slot;
  longint unsigned        desc_addr;
  bit              [31:0] rec             [ 8];
  bit                     accepted;
  bit                     done;
  longint unsigned        accept_cycle;
  longint unsigned        record_aw_cycle;

  function int unsigned status();
    return 32'(rec[0][23:16]);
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
    int unsigned flags;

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
          put_data_line(mem, kp + t * row_bytes + 64 * l, unseen, 121, 127);
          put_data_line(mem, vp + t * row_bytes + 64 * l, unseen, 118, 127);
        end
      end
    end

    // Queries
    for (int unsigned l = 0; l < rows * row_bytes / 64; l++) begin
      put_data_line(mem, q_addr + 64 * l, 1'b0, 121, 127);
    end

    // Sentinels around the outputs
    mem.fill(o_addr, out_span, 32'hA5A5_5A5A);
    mem.fill(lse_addr, lse_span, 32'hC3C3_3C3C);

    scale_c = real_to_fp32(LOG2E / $sqrt(real'(dim)) * sharpness);

    // Descriptor words
    flags   = (mask_mode << EW_FL_MASK) | (int'(window_en) << EW_FL_WINDOW);
    foreach (words[i]) words[i] = '0;
    words[EW_DW_HDR] = {8'(EW_OP_ATTEND), 8'(flags), tag};
    words[EW_DW_SHAPE] = {
      2'b0, 6'd3, 2'b0, 6'(page_shift), 6'b0, 2'(dcode), 4'(tokens), 4'(groups)
    };
    words[EW_DW_LEN] = len;
    words[EW_DW_PAGES] = {16'(part_pages), 16'(first_page)};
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
  endfunction

  function void set_addr(int word, longint unsigned addr);
    words[word]   = addr[31:0];
    words[word+1] = addr[63:32];
  endfunction

  // 32 elements of one row, random or nonfinite
  function void put_data_line(ew_tb_mem mem, longint unsigned addr, bit unseen, int emin, int emax);
    line_t line;
    for (int e = 0; e < 32; e++) begin
      if (unseen && poison) begin
        line[16*e+:16] = POISON[stim_range(POISON_COUNT-1)];
      end else begin
        line[16*e+:16] = rand_bf16(emin, emax);
      end
    end
    mem.put_line(addr, line);
  endfunction

endclass
