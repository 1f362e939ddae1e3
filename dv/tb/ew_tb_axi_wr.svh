// =============================================================================
// ew_tb_axi_wr.svh
// AXI4 write subordinate of the memory model
// =============================================================================

class ew_tb_axi_wr;

  typedef struct {
    bit [EW_ID_W-1:0] id;
    longint unsigned  addr;
    int unsigned      len;
    longint unsigned  cycle;
  } aw_t;

  typedef struct {
    line_t           data;
    strb_t           strb;
    bit              last;
    longint unsigned cycle;
  } w_t;

  typedef struct {
    bit [EW_ID_W-1:0] id;
    bit [1:0]         resp;
    longint unsigned  due;
    bit               record;
  } b_t;

  // Cycles [start, stop) with BVALID low (b set) or WREADY low
  typedef struct {
    bit              b;
    longint unsigned start;
    longint unsigned stop;
  } hold_t;

  localparam int unsigned WQ_DEPTH = 32;

  virtual ew_tb_axi_if vif;
  ew_tb_mem            mem;
  ew_tb_scoreboard     sb;
  ew_tb_jitter         jitter;

  // Knobs
  int unsigned         latency          = 100;
  int unsigned         aw_stall_pct     = 0;
  int unsigned         w_stall_pct      = 0;
  bit                  w_block          = 1'b0;  // WREADY held low
  bit                  b_block          = 1'b0;  // BVALID held low

  // Write holds, set windows and drawn ones. A drawn hold lasts 1 to
  // hold_max cycles on B or W and the next one starts 0 to hold_gap cycles
  // after it ends. Draws come from a stream of their own.
  hold_t               holds       [$];
  int unsigned         hold_max         = 0;
  int unsigned         hold_gap         = 0;
  ew_tb_jitter         hold_draws;
  longint unsigned     hold_next;
  longint unsigned     held_cycles [2];
  int unsigned         drawn_holds;

  aw_t                 awq         [$];
  w_t                  wq          [$];
  b_t                  bq          [$];
  int unsigned         since_reset;
  longint unsigned     bursts;
  longint unsigned     beats;
  longint unsigned     beat_cycles [$];

  function new(virtual ew_tb_axi_if port_vif, ew_tb_mem memory, ew_tb_scoreboard board,
               ew_tb_jitter timing);
    vif    = port_vif;
    mem    = memory;
    sb     = board;
    jitter = timing;
  endfunction

  task run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function int unsigned outstanding();
    return awq.size() + wq.size() + bq.size();
  endfunction

  // ===========================================================================
  // One clock edge
  // ===========================================================================

  function void step();
    longint unsigned now = vif.cycle;
    bit              aw_hold;
    bit              w_hold;
    bit              b_held;

    if (!vif.rst_n) begin
      awq.delete();
      wq.delete();
      bq.delete();
      since_reset = 0;
      jitter.clear_runs();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.bvalid  <= 1'b0;
      return;
    end
    since_reset++;

    if (since_reset > RESET_GRACE && vif.bready !== 1'b1) begin
      $fatal(1, "wr: BREADY low outside reset");
    end

    // B taken
    if (vif.bvalid && vif.bready) begin
      b_t b = bq.pop_front();
      if (b.record) sb.on_record_b(now);
    end

    // AW and W taken
    if (vif.awvalid && vif.awready) accept_aw(now);
    if (vif.wvalid && vif.wready) begin
      wq.push_back('{data: vif.wdata, strb: vif.wstrb, last: vif.wlast, cycle: now});
      beats++;
      beat_cycles.push_back(now);
    end

    // Complete bursts
    while (awq.size() > 0 && wq.size() > awq[0].len) complete_burst();
    if (awq.size() > 0) begin
      for (int i = 0; i < wq.size() && i < awq[0].len; i++) begin
        if (wq[i].last) $fatal(1, "wr: WLAST on beat %0d of a %0d-beat burst", i, awq[0].len + 1);
      end
    end

    // Drive
    draw_hold(now);
    aw_hold = jitter.stall(0);
    w_hold  = jitter.stall(1) | held(1'b0, now + 1);
    b_held  = held(1'b1, now + 1);
    vif.awready <= ($urandom_range(99) >= aw_stall_pct) && !aw_hold;
    vif.wready <= ($urandom_range(
        99
    ) >= w_stall_pct) && (wq.size() < WQ_DEPTH - 1) && !w_hold && !w_block;
    if (bq.size() > 0 && bq[0].due <= now && !b_held && !b_block) begin
      vif.bvalid <= 1'b1;
      vif.bid    <= bq[0].id;
      vif.bresp  <= bq[0].resp;
    end else begin
      vif.bvalid <= 1'b0;
    end
  endfunction

  // ===========================================================================
  // Write holds
  // ===========================================================================

  // BREADY is always high, so a BVALID driven in one cycle is taken at the
  // next edge and can be lowered from any cycle on
  function void add_hold(bit b, longint unsigned start, longint unsigned cycles);
    holds.push_back('{b: b, start: start, stop: start + cycles});
  endfunction

  // Whether the channel is held in a cycle. Windows that have ended are
  // counted and dropped.
  function bit held(bit b, longint unsigned cycle);
    bit on = 1'b0;
    for (int i = holds.size() - 1; i >= 0; i--) begin
      if (holds[i].stop <= cycle) begin
        held_cycles[holds[i].b] += holds[i].stop - holds[i].start;
        holds.delete(i);
      end else if (holds[i].b == b && holds[i].start <= cycle) begin
        on = 1'b1;
      end
    end
    return on;
  endfunction

  function void draw_hold(longint unsigned now);
    int unsigned cycles;
    bit          b;
    if (hold_max == 0 || now < hold_next) return;
    b      = 1'(hold_draws.upto(1));
    cycles = 1 + hold_draws.upto(hold_max - 1);
    add_hold(b, now + 1, 64'(cycles));
    hold_next = now + 1 + 64'(cycles) + 64'(hold_draws.upto(hold_gap));
    drawn_holds++;
  endfunction

  function void accept_aw(longint unsigned now);
    aw_t a;
    a.id    = vif.awid;
    a.addr  = 64'(vif.awaddr);
    a.len   = 32'(vif.awlen);
    a.cycle = now;

    if (vif.awburst !== 2'b01) $fatal(1, "wr: AWBURST %0d is not INCR", vif.awburst);
    if (vif.awsize !== 3'd6) $fatal(1, "wr: AWSIZE %0d is not 6", vif.awsize);
    if (a.id != 0) $fatal(1, "wr: AWID %0d is not 0", a.id);
    if (a.addr[5:0] != 0) $fatal(1, "wr: AWADDR %h not beat aligned", a.addr);
    if (a.len > 3) $fatal(1, "wr: AWLEN %0d over four beats", a.len);
    if ((a.addr & 64'hFF) + 64 * (64'(a.len) + 1) > 256) begin
      $fatal(1, "wr: burst at %h crosses a 256-byte boundary", a.addr);
    end
    awq.push_back(a);
    bursts++;
  endfunction

  function void complete_burst();
    aw_t                   a = awq.pop_front();
    bit              [1:0] resp = mem.write_resp(a.addr, 64 * (64'(a.len) + 1));
    longint unsigned       last_cycle = a.cycle;

    for (int i = 0; i <= a.len; i++) begin
      w_t w = wq.pop_front();
      longint unsigned addr = a.addr + 64 * i;
      if (w.last != (i == a.len)) begin
        $fatal(1, "wr: WLAST %0d on beat %0d of a %0d-beat burst at %h", w.last, i, a.len + 1,
               a.addr);
      end
      sb.on_write_beat(addr, w.data, w.strb, a.cycle);
      if (resp == EW_RESP_OKAY) mem.dut_write(addr, w.data, w.strb);
      if (w.cycle > last_cycle) last_cycle = w.cycle;
    end
    // Responses leave in AW order, as one AWID requires, so a short drawn
    // delay behind a long one waits for it
    bq.push_back('{id: a.id, resp: resp,
                 due: last_cycle + 64'(latency) - 1 + 64'(jitter.b_extra()),
                 record: sb.is_record_addr(a.addr)});
  endfunction

endclass
