// =============================================================================
// ew_tb_scoreboard.svh
// Completion, output and write-range checks against the model
// =============================================================================

class ew_tb_scoreboard;

  localparam int unsigned SHOW_LIMIT = 12;

  ew_tb_mem mem;
  ew_tb_cmd live[int];  // by tag
  ew_tb_cmd ring_cmd[longint unsigned];  // by descriptor address, until accepted
  ew_tb_cmd finished[$];

  // Rings
  longint unsigned nring_base;
  int unsigned nring_entries;
  longint unsigned hring_base;
  int unsigned hring_entries;
  longint unsigned cring_base;
  int unsigned cring_entries;
  int unsigned rec_tail;  // next record slot the engine must write
  int unsigned sw_head;  // head last written by software

  // Data mismatches are counted so that one run shows every failing command
  int unsigned mismatches;

  int unsigned ring_full_seen;  // records that left the completion ring full
  longint unsigned sat_elems;  // saturation counts of the records read
  longint unsigned app_rows_compared;

  // Counts since reset
  int unsigned records;
  int unsigned error_records;
  int unsigned submitted;
  longint unsigned class_records[2];  // normal, high
  longint unsigned status_records[8];
  longint unsigned kv_bursts[2];  // by read port
  longint unsigned kv_cycles[2][$];
  longint unsigned class_cycles[2][$];  // record B handshakes by class
  longint unsigned status_cycles[8][$];  // and by status
  bit [3:0] record_kinds[$];  // class and status of records awaiting B
  longint unsigned record_bs;

  // Busy intervals, from the first ARVALID of a descriptor read to the B
  // handshake of a completion record
  longint unsigned busy_starts[$];
  longint unsigned busy_ends[$];

  // First key read latency of each high-class command, by first key AR cycle
  longint unsigned high_latency[longint unsigned];

  // Accuracy dump
  int dump_fd;
  int unsigned dumped_cmds;

  function new(ew_tb_mem memory);
    mem         = memory;
    dump_fd     = 0;
    dumped_cmds = 0;
  endfunction

  function void set_rings(longint unsigned nbase, int unsigned nentries, longint unsigned hbase,
                          int unsigned hentries, longint unsigned cbase, int unsigned centries);
    nring_base    = nbase;
    nring_entries = nentries;
    hring_base    = hbase;
    hring_entries = hentries;
    cring_base    = cbase;
    cring_entries = centries;
    rec_tail      = 0;
    sw_head       = 0;
  endfunction

  function void reset();
    live.delete();
    ring_cmd.delete();
    rec_tail      = 0;
    sw_head       = 0;
    records       = 0;
    error_records = 0;
    submitted     = 0;
    record_bs     = 0;
    sat_elems     = 0;
    foreach (class_records[i]) class_records[i] = 0;
    foreach (status_records[i]) status_records[i] = 0;
    foreach (kv_bursts[i]) kv_bursts[i] = 0;
    foreach (kv_cycles[i]) kv_cycles[i].delete();
    foreach (class_cycles[i]) class_cycles[i].delete();
    foreach (status_cycles[i]) status_cycles[i].delete();
    record_kinds.delete();
    busy_starts.delete();
    busy_ends.delete();
    high_latency.delete();
  endfunction

  function int unsigned outstanding();
    return live.num();
  endfunction

  function void expect_cmd(ew_tb_cmd c);
    if (live.exists(int'(c.tag))) $fatal(1, "sb: tag %0d already in flight", c.tag);
    live[int'(c.tag)] = c;
    ring_cmd[c.desc_addr] = c;
    submitted++;
  endfunction

  // ===========================================================================
  // Bus monitor callbacks
  // ===========================================================================

  // The descriptor is accepted with its last read beat
  function void on_read_beat(longint unsigned addr, bit last, longint unsigned now);
    longint unsigned desc = addr & ~64'h7F;
    bit in_normal = addr >= nring_base && addr < nring_base + 128 * nring_entries;
    bit in_high = addr >= hring_base && addr < hring_base + 128 * hring_entries;
    if (!last || !(in_normal || in_high) || !ring_cmd.exists(desc)) return;
    ring_cmd[desc].accept_cycle = now;
    ring_cmd[desc].accepted     = 1'b1;
  endfunction

  function bit in_command_ring(longint unsigned addr);
    return (addr >= nring_base && addr < nring_base + 128 * nring_entries) ||
        (addr >= hring_base && addr < hring_base + 128 * hring_entries);
  endfunction

  function void on_read_ar(bit port, longint unsigned addr, int unsigned len,
                           longint unsigned since, longint unsigned now);
    if (in_command_ring(addr)) begin
      if (addr[6:0] == 0) busy_starts.push_back(since);
      return;
    end
    foreach (live[tag]) begin
      ew_tb_cmd c = live[tag];
      if (c.kv_burst(addr, len, 1'b1)) begin
        kv_bursts[port]++;
        kv_cycles[port].push_back(now);
        if (c.high && c.accepted && !c.key_seen) begin
          c.key_seen        = 1'b1;
          c.first_key_cycle = now;
          high_latency[now] = now - c.accept_cycle;
        end
        return;
      end
      if (c.kv_burst(addr, len, 1'b0)) begin
        kv_bursts[port]++;
        kv_cycles[port].push_back(now);
        return;
      end
    end
  endfunction

  function bit is_record_addr(longint unsigned addr);
    return cring_entries != 0 && addr + 64 > cring_base && addr < cring_base + 32 * cring_entries;
  endfunction

  function void on_record_b(longint unsigned now);
    bit [3:0] kind = record_kinds.pop_front();
    busy_ends.push_back(now);
    record_bs++;
    class_cycles[kind[3]].push_back(now);
    status_cycles[kind[2:0]].push_back(now);
  endfunction

  // Events of a queue in [from, to)
  function longint unsigned count_between(longint unsigned cycles[$], longint unsigned from,
                                          longint unsigned to);
    longint unsigned count = 0;
    foreach (cycles[i]) if (cycles[i] >= from && cycles[i] < to) count++;
    return count;
  endfunction

  // Cycles in [from, to) with more descriptor reads started than records answered
  function longint unsigned busy_cycles(longint unsigned from, longint unsigned to);
    longint unsigned starts[$] = busy_starts;
    longint unsigned ends[$] = busy_ends;
    longint unsigned count = 0;
    int open = 0;
    int s = 0;
    int e = 0;
    starts.sort();
    ends.sort();
    for (longint unsigned t = from; t < to; t++) begin
      while (s < starts.size() && starts[s] <= t) begin
        open++;
        s++;
      end
      while (e < ends.size() && ends[e] <= t) begin
        open--;
        e++;
      end
      if (open > 0) count++;
    end
    return count;
  endfunction

  function longint unsigned high_latency_max(longint unsigned from);
    longint unsigned worst = 0;
    foreach (high_latency[at]) begin
      if (at >= from && high_latency[at] > worst) worst = high_latency[at];
    end
    return worst;
  endfunction

  function int unsigned first_strobe(strb_t strb);
    for (int b = 0; b < 64; b++) if (strb[b]) return b;
    return 0;
  endfunction

  function bit write_allowed(longint unsigned addr);
    if (cring_entries != 0 && addr >= cring_base && addr < cring_base + 32 * cring_entries) begin
      return 1'b1;
    end
    foreach (live[tag]) begin
      ew_tb_cmd c = live[tag];
      if (addr >= c.o_addr && addr < c.o_addr + c.rows * 2 * c.dim) return 1'b1;
      if (addr >= c.lse_addr && addr < c.lse_addr + 4 * c.rows) return 1'b1;
      if (c.append_row_byte(addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void on_write_beat(longint unsigned addr, line_t data, strb_t strb,
                              longint unsigned aw_cycle);
    for (int b = 0; b < 64; b++) begin
      if (strb[b] && !write_allowed(addr + 64'(b))) begin
        $fatal(1, "sb: write to %h (strobe %h) outside every command's output, LSE and ring",
               addr + 64'(b), strb);
      end
    end
    foreach (live[tag]) begin
      if (strb != 0 && live[tag].append_row_byte(addr + 64'(first_strobe(strb)))) begin
        if (aw_cycle > live[tag].app_last_aw) live[tag].app_last_aw = aw_cycle;
      end
    end
    if (is_record_addr(addr)) on_record_write(addr, data, strb, aw_cycle);
  endfunction

  function void on_record_write(longint unsigned addr, line_t data, strb_t strb,
                                longint unsigned aw_cycle);
    int unsigned half;
    int unsigned slot;
    bit [15:0] tag;

    if (strb == 64'h0000_0000_FFFF_FFFF) begin
      half = 0;
    end else if (strb == 64'hFFFF_FFFF_0000_0000) begin
      half = 1;
    end else begin
      $fatal(1, "sb: record beat at %h has strobe %h, not one 32-byte half", addr, strb);
    end
    slot = int'((addr + 32 * half - cring_base) >> 5);
    if (slot != rec_tail) begin
      $fatal(1, "sb: record written to slot %0d (%h), expected slot %0d", slot, addr, rec_tail);
    end
    if ((rec_tail + 1) % cring_entries == sw_head) begin
      $fatal(1, "sb: record written to slot %0d of a full ring (head %0d)", slot, sw_head);
    end
    rec_tail = (rec_tail + 1) % cring_entries;
    if ((rec_tail + 1) % cring_entries == sw_head) ring_full_seen++;
    tag = data[256*half+:16];
    record_kinds.push_back({live.exists(int'(tag)) && live[int'(tag)].high, data[256*half+16+:3]});
    if (live.exists(int'(tag))) live[int'(tag)].record_aw_cycle = aw_cycle;
  endfunction

  // ===========================================================================
  // Completion record read by software
  // ===========================================================================

  function void on_record(bit [31:0] rec[8]);
    ew_tb_cmd c;
    int       tag = int'(rec[0][15:0]);

    if (!live.exists(tag)) $fatal(1, "sb: record for tag %0d, which is not in flight", tag);
    c = live[tag];
    if (!c.accepted) $fatal(1, "sb: record for tag %0d before its descriptor was read", tag);
    for (int i = 0; i < 8; i++) begin
      if (rec[i] != c.rec[i]) begin
        $display(
            "ERROR sb: %s record word %0d is %h, model %h (status %0d detail %h, model %0d %h)",
            c.describe(), i, rec[i], c.rec[i], rec[0][23:16], rec[1], c.rec[0][23:16], c.rec[1]);
        mismatches++;
      end
    end
    compare_region(c, c.o_addr, c.out_span, "output");
    compare_region(c, c.lse_addr, c.lse_span, "lse");
    if (c.append) compare_append(c);
    sat_elems += 64'(c.rec[2]);

    records++;
    if (c.status() != 0) error_records++;
    class_records[c.high]++;
    begin
      bit [2:0] code = 3'(c.status());
      status_records[code] = status_records[code] + 1;
    end
    live.delete(tag);
    finished.push_back(c);
    if (dump_fd != 0 && c.accuracy_wanted()) dump(c);
    if (c.status() == 0 && !c.accuracy_wanted())
      $display("sb: %s compared with the model only", c.describe());
  endfunction

  // Engine bytes against model bytes, sentinels included
  function void compare_region(ew_tb_cmd c, longint unsigned base, longint unsigned bytes,
                               string what);
    int unsigned shown = 0;
    for (longint unsigned a = base; a < base + bytes; a += 64) begin
      line_t seen = mem.lines.exists(line_idx_t'(a >> 6)) ? mem.lines[line_idx_t'(a>>6)] : '0;
      line_t want;
      tb_model_read_line(a, want);
      if (seen == want) continue;
      for (int e = 0; e < 32; e++) begin
        longint unsigned ea = a + 2 * e;
        if (seen[16*e+:16] != want[16*e+:16] && ea < base + bytes) begin
          if (shown < SHOW_LIMIT) begin
            if (what == "output") begin
              $display("  sb: %s output row %0d col %0d: engine %h model %h", c.describe(),
                       (ea - base) / (2 * c.dim), ((ea - base) % (2 * c.dim)) / 2, seen[16*e+:16],
                       want[16*e+:16]);
            end else begin
              $display("  sb: %s lse row %0d: engine %h model %h", c.describe(), (ea - base) / 4,
                       seen[32*(e/2)+:32], want[32*(e/2)+:32]);
            end
          end
          shown++;
        end
      end
    end
    if (shown != 0) begin
      $display("ERROR sb: %s %0d %s mismatches against the model", c.describe(), shown, what);
      mismatches++;
    end
  endfunction

  // Every row of the pages the append lands in and of the first page, against
  // the model's memory image. Appended rows are left out after a failed source
  // read, where rows whose beats came before the failure may hold either image.
  function void compare_append(ew_tb_cmd c);
    int unsigned     shown = 0;
    int unsigned     pages                                   [$];
    longint unsigned row_bytes = 64'(c.dim * c.elem_bytes());
    if (c.dim == 0 || c.status() == int'(EW_ST_INVALID)) return;
    pages.push_back(c.first_page);
    pages.push_back((c.len - c.tokens) / EW_TOKENS);
    pages.push_back((c.len - 1) / EW_TOKENS);
    pages = pages.unique();
    foreach (pages[i]) begin
      for (int unsigned t = 0; t < EW_TOKENS; t++) begin
        int unsigned pos = EW_TOKENS * pages[i] + t;
        if (c.app_skip_rows && c.appended(pos)) continue;
        for (int side = 0; side < 2; side++) begin
          longint unsigned row = c.cache_row(1'(side), pos);
          for (longint unsigned a = row & ~64'h3F; a < row + row_bytes; a += 64) begin
            line_t seen = mem.lines.exists(line_idx_t'(a >> 6)) ? mem.lines[line_idx_t'(a>>6)] : '0;
            line_t want;
            tb_model_read_line(a, want);
            for (int b = 0; b < 64; b++) begin
              if (a + 64'(b) < row || a + 64'(b) >= row + row_bytes) continue;
              if (seen[8*b+:8] != want[8*b+:8]) begin
                if (shown < SHOW_LIMIT) begin
                  $display("  sb: %s %s row of position %0d byte %0d: engine %h model %h",
                           c.describe(), (side != 0) ? "value" : "key", pos, a + 64'(b) - row,
                           seen[8*b+:8], want[8*b+:8]);
                end
                shown++;
              end
            end
          end
          if (c.appended(pos)) app_rows_compared++;
        end
      end
    end
    if (shown != 0) begin
      $display("ERROR sb: %s %0d cache bytes differ from the model", c.describe(), shown);
      mismatches++;
    end
  endfunction

  // ===========================================================================
  // Accuracy dump
  // ===========================================================================

  function void dump_row(string kind, longint unsigned addr, int unsigned dim, int index);
    $fwrite(dump_fd, "%s %0d", kind, index);
    for (int unsigned l = 0; l < 2 * dim / 64; l++) begin
      $fwrite(dump_fd, " %h", mem.lines[line_idx_t'((addr+64*l)>>6)]);
    end
    $fwrite(dump_fd, "\n");
  endfunction

  function void dump(ew_tb_cmd c);
    int unsigned row_bytes = 2 * c.dim;
    $fwrite(dump_fd, "cmd %0d %0d %0d %0d %0d %0d %0d %0d %h %h\n", c.tag, c.groups, c.tokens,
            c.dim, c.len, c.mask_mode, c.window_en, c.window, {c.tree[7], c.tree[6], c.tree[5],
                                                               c.tree[4], c.tree[3], c.tree[2],
                                                               c.tree[1], c.tree[0]}, c.scale_c);
    for (int unsigned r = 0; r < c.rows; r++) dump_row("q", c.q_addr + r * row_bytes, c.dim, r);
    for (int unsigned pos = c.first_page * EW_TOKENS; pos < c.len; pos++) begin
      longint unsigned ofs = (longint'(c.ppage[pos/EW_TOKENS]) << c.page_shift) +
                             64'(pos % EW_TOKENS) * 64'(row_bytes);

      // Appended rows are taken from the source, not from what the engine wrote
      if (c.appended(pos)) begin
        int unsigned key_row = pos + c.tokens - c.len;
        int unsigned value_row = key_row + c.tokens;
        dump_row("k", c.app_addr + 64'(key_row * row_bytes), c.dim, pos);
        dump_row("v", c.app_addr + 64'(value_row * row_bytes), c.dim, pos);
        continue;
      end
      dump_row("k", c.k_base + ofs, c.dim, pos);
      dump_row("v", c.v_base + ofs, c.dim, pos);
    end
    for (int unsigned r = 0; r < c.rows; r++) dump_row("o", c.o_addr + r * row_bytes, c.dim, r);
    for (int unsigned r = 0; r < c.rows; r++) begin
      $fwrite(dump_fd, "lse %0d %h\n", r, mem.get32(c.lse_addr + 4 * r));
    end
    $fwrite(dump_fd, "end\n");
    dumped_cmds++;
  endfunction

endclass
