// =============================================================================
// ew_tb_axi_rd.svh
// AXI4 read subordinate of the memory model
// =============================================================================

class ew_tb_axi_rd;

  typedef struct {
    bit [EW_ID_W-1:0] id;
    longint unsigned  addr;
    int unsigned      len;
    int unsigned      beat;
    longint unsigned  due;
    bit [1:0]         resp;
    int               hold;
  } burst_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned addr;
    int unsigned     len;
    bit [1:0]        resp;
  } xfer_t;

  virtual ew_tb_axi_if vif;
  ew_tb_mem            mem;
  ew_tb_scoreboard     sb;
  ew_tb_jitter         jitter;
  int unsigned         port;

  // Knobs
  int unsigned         latency                                                       = 200;
  int unsigned         ar_stall_pct                                                  = 0;
  bit                  reorder                                                       = 1'b0;
  bit                  interleave                                                    = 1'b0;

  burst_t              pending                                         [         $];
  bit                  id_busy                                         [1<<EW_ID_W];
  int                  current;  // burst on R, -1 when none
  int unsigned         since_reset;
  int unsigned         low_run;  // consecutive RREADY-low cycles
  longint unsigned     low_windows;
  longint unsigned     bursts;
  longint unsigned     beats;
  longint unsigned     beat_cycles                                     [         $];
  longint unsigned     ar_since;  // first cycle of the current ARVALID
  bit                  ar_waiting;
  xfer_t               ar_log                                          [         $];
  xfer_t               done_log                                        [         $];

  function new(virtual ew_tb_axi_if port_vif, ew_tb_mem memory, ew_tb_scoreboard board,
               int unsigned index, ew_tb_jitter timing);
    vif     = port_vif;
    mem     = memory;
    sb      = board;
    port    = index;
    jitter  = timing;
    current = -1;
  endfunction

  task run();
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function int unsigned outstanding();
    return pending.size();
  endfunction

  // ===========================================================================
  // One clock edge
  // ===========================================================================

  function void step();
    longint unsigned now = vif.cycle;
    bit              ar_hold;

    // Reset drops every transaction
    if (!vif.rst_n) begin
      pending.delete();
      foreach (id_busy[i]) id_busy[i] = 1'b0;
      current     = -1;
      since_reset = 0;
      low_run     = 0;
      ar_waiting  = 1'b0;
      jitter.clear_runs();
      vif.arready <= 1'b0;
      vif.rvalid  <= 1'b0;
      return;
    end
    since_reset++;

    // Only port 0 lowers RREADY, for exactly four cycles per first-key replay
    if (since_reset > RESET_GRACE && vif.rready !== 1'b1) begin
      if (port != 0) $fatal(1, "rd%0d: RREADY low outside reset", port);
      low_run++;
      if (low_run > 4) $fatal(1, "rd%0d: RREADY low for more than four cycles", port);
    end else if (low_run != 0) begin
      if (low_run != 4) $fatal(1, "rd%0d: RREADY low for %0d cycles", port, low_run);
      low_windows++;
      low_run = 0;
    end

    // R beat taken
    if (vif.rvalid && vif.rready) begin
      burst_t b = pending[current];
      longint unsigned addr = b.addr + 64 * b.beat;
      beats++;
      beat_cycles.push_back(now);
      sb.on_read_beat(addr, b.beat == b.len, now);
      b.beat++;
      if (b.beat > b.len) begin
        done_log.push_back('{cycle: now, addr: b.addr, len: b.len, resp: b.resp});
        id_busy[b.id] = 1'b0;
        pending.delete(current);
        current = -1;
      end else begin
        pending[current] = b;
      end
    end

    // AR taken
    if (vif.arvalid && !ar_waiting) begin
      ar_since   = now;
      ar_waiting = 1'b1;
    end
    if (vif.arvalid && vif.arready) begin
      accept_ar(now);
      ar_waiting = 1'b0;
    end

    // Next beat
    if (!(vif.rvalid && !vif.rready)) begin
      pick_beat(now);
    end
    ar_hold = jitter.stall(0);
    vif.arready <= ($urandom_range(99) >= ar_stall_pct) && !ar_hold;
  endfunction

  function void accept_ar(longint unsigned now);
    burst_t          b;
    longint unsigned bytes;
    b.id   = vif.arid;
    b.addr = 64'(vif.araddr);
    b.len  = 32'(vif.arlen);
    b.beat = 0;
    bytes  = 64 * (64'(b.len) + 1);
    b.due  = now + 64'(latency) - 1 + 64'(mem.read_delay(b.addr, bytes));
    b.due += 64'(jitter.read_extra());

    if (vif.arburst !== 2'b01) $fatal(1, "rd%0d: ARBURST %0d is not INCR", port, vif.arburst);
    if (vif.arsize !== 3'd6) $fatal(1, "rd%0d: ARSIZE %0d is not 6", port, vif.arsize);
    if (b.addr[5:0] != 0) $fatal(1, "rd%0d: ARADDR %h not beat aligned", port, b.addr);
    if (b.len > 3) $fatal(1, "rd%0d: ARLEN %0d over four beats", port, b.len);
    if ((b.addr & 64'hFFF) + bytes > 4096) begin
      $fatal(1, "rd%0d: burst at %h crosses 4 KB", port, b.addr);
    end
    if (b.addr[8] != port[0]) begin
      $fatal(1, "rd%0d: ARADDR %h has bit 8 for the other port", port, b.addr);
    end
    if (id_busy[b.id]) $fatal(1, "rd%0d: ARID %0d already outstanding", port, b.id);

    id_busy[b.id] = 1'b1;
    sb.on_read_ar(port[0], b.addr, b.len, ar_since, now);
    b.resp = mem.read_resp(b.addr, bytes);
    if (b.resp == EW_RESP_OKAY) b.resp = mem.glitch_resp(b.addr, bytes);
    b.hold = mem.hold_of(b.addr, bytes);
    ar_log.push_back('{cycle: now, addr: b.addr, len: b.len, resp: b.resp});
    pending.push_back(b);
    bursts++;
  endfunction

  function void pick_beat(longint unsigned now);
    int choice = -1;
    int ready[$];
    burst_t b;
    line_t data;

    // An idle cycle keeps the burst on R, so its beats stay in order
    if (jitter.r_gap()) begin
      vif.rvalid <= 1'b0;
      return;
    end

    foreach (pending[i]) begin
      if (pending[i].due <= now && !mem.held(pending[i].hold)) ready.push_back(i);
    end
    if (current >= 0 && !interleave) begin
      choice = current;
    end else if (ready.size() > 0) begin
      choice = (reorder || interleave) ? ready[$urandom_range(ready.size()-1)] : ready[0];
    end
    if (choice < 0) begin
      vif.rvalid <= 1'b0;
      return;
    end

    current = choice;
    b = pending[choice];
    if (b.resp == EW_RESP_OKAY) begin
      data = mem.get_line(b.addr + 64 * b.beat);
    end else begin
      data = {16{$urandom()}};
    end
    vif.rvalid <= 1'b1;
    vif.rid    <= b.id;
    vif.rdata  <= data;
    vif.rresp  <= b.resp;
    vif.rlast  <= (b.beat == b.len);
  endfunction

endclass
