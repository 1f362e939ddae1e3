// =============================================================================
// ew_tb_mem.svh
// Sparse memory image with error ranges
// =============================================================================

class ew_tb_mem;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
  } range_t;

  // Bursts that match a hold wait for its release, after the first skip
  // matching bursts have passed
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     skip;
    bit              released;
  } hold_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     cycles;
  } delay_t;

  // Errors seen by the bus only, on the next count matching bursts
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
    int unsigned     count;
  } glitch_t;

  line_t lines[line_idx_t];
  range_t read_errors[$];
  range_t write_errors[$];
  hold_t holds[$];
  delay_t delays[$];
  glitch_t glitches[$];

  int unsigned uninit_reads;

  // ===========================================================================
  // Test side: every write is mirrored into the model
  // ===========================================================================

  function void put_line(longint unsigned addr, line_t data);
    lines[line_idx_t'(addr>>6)] = data;
    tb_model_write_line(addr, data);
  endfunction

  function void put32(longint unsigned addr, bit [31:0] data);
    line_t line;
    line_idx_t idx = line_idx_t'(addr >> 6);
    line = lines.exists(idx) ? lines[idx] : '0;
    line[32*addr[5:2]+:32] = data;
    lines[idx] = line;
    tb_model_write32(addr, data);
  endfunction

  // Whole-line fill, for sentinels
  function void fill(longint unsigned addr, longint unsigned bytes, bit [31:0] pattern);
    longint unsigned a = addr;
    while (a < addr + bytes) begin
      if (a[5:0] == 0 && a + 64 <= addr + bytes) begin
        put_line(a, {16{pattern}});
        a += 64;
      end else begin
        put32(a, pattern);
        a += 4;
      end
    end
  endfunction

  function void add_read_error(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    read_errors.push_back('{lo: lo, hi: hi, resp: resp});
    tb_model_read_error(lo, hi, int'(resp));
  endfunction

  function void add_write_error(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    write_errors.push_back('{lo: lo, hi: hi, resp: resp});
    tb_model_write_error(lo, hi, int'(resp));
  endfunction

  // ===========================================================================
  // Read timing hooks
  // ===========================================================================

  function int add_hold(longint unsigned lo, longint unsigned hi, int unsigned skip = 0);
    holds.push_back('{lo: lo, hi: hi, skip: skip, released: 1'b0});
    return holds.size() - 1;
  endfunction

  function void release_hold(int index);
    holds[index].released = 1'b1;
  endfunction

  function void release_holds();
    foreach (holds[i]) holds[i].released = 1'b1;
  endfunction

  function void add_read_delay(longint unsigned lo, longint unsigned hi, int unsigned cycles);
    delays.push_back('{lo: lo, hi: hi, cycles: cycles});
  endfunction

  // The model is not told, so the engine must drop the response
  function void add_glitch(longint unsigned lo, longint unsigned hi, bit [1:0] resp,
                           int unsigned count = 1);
    glitches.push_back('{lo: lo, hi: hi, resp: resp, count: count});
  endfunction

  function void clear_hooks();
    holds.delete();
    delays.delete();
    glitches.delete();
  endfunction

  // Hold taken by a burst at its AR handshake, -1 for none
  function int hold_of(longint unsigned addr, longint unsigned bytes);
    foreach (holds[i]) begin
      if (!holds[i].released && addr < holds[i].hi && addr + bytes > holds[i].lo) begin
        if (holds[i].skip == 0) return i;
        holds[i].skip--;
      end
    end
    return -1;
  endfunction

  function bit held(int index);
    return index >= 0 && index < holds.size() && !holds[index].released;
  endfunction

  function int unsigned read_delay(longint unsigned addr, longint unsigned bytes);
    int unsigned extra = 0;
    foreach (delays[i]) begin
      if (addr < delays[i].hi && addr + bytes > delays[i].lo) extra += delays[i].cycles;
    end
    return extra;
  endfunction

  function bit [1:0] glitch_resp(longint unsigned addr, longint unsigned bytes);
    foreach (glitches[i]) begin
      if (glitches[i].count != 0 && addr < glitches[i].hi && addr + bytes > glitches[i].lo) begin
        glitches[i].count--;
        return glitches[i].resp;
      end
    end
    return EW_RESP_OKAY;
  endfunction

  // ===========================================================================
  // Bus side
  // ===========================================================================

  function line_t get_line(longint unsigned addr);
    line_idx_t idx = line_idx_t'(addr >> 6);
    if (!lines.exists(idx)) begin
      uninit_reads++;
      return '0;
    end
    return lines[idx];
  endfunction

  function bit [31:0] get32(longint unsigned addr);
    line_idx_t idx = line_idx_t'(addr >> 6);
    if (!lines.exists(idx)) return '0;
    return lines[idx][32*addr[5:2]+:32];
  endfunction

  function void dut_write(longint unsigned addr, line_t data, strb_t strb);
    line_t line;
    line_idx_t idx = line_idx_t'(addr >> 6);
    line = lines.exists(idx) ? lines[idx] : '0;
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) line[8*b+:8] = data[8*b+:8];
    end
    lines[idx] = line;
  endfunction

  function bit [1:0] resp_of(ref range_t ranges[$], input longint unsigned addr,
                             input longint unsigned bytes);
    foreach (ranges[i]) begin
      if (addr < ranges[i].hi && addr + bytes > ranges[i].lo) return ranges[i].resp;
    end
    return EW_RESP_OKAY;
  endfunction

  function bit [1:0] read_resp(longint unsigned addr, longint unsigned bytes);
    return resp_of(read_errors, addr, bytes);
  endfunction

  function bit [1:0] write_resp(longint unsigned addr, longint unsigned bytes);
    return resp_of(write_errors, addr, bytes);
  endfunction

endclass
