// =============================================================================
// ew_tb_axil_drv.svh
// AXI4-Lite CSR driver
// =============================================================================

class ew_tb_axil_drv;

  localparam int unsigned WAIT_LIMIT = 1000;
  localparam int unsigned DELAY_MAX = 3;

  virtual ew_tb_axil_if vif;
  bit order_random = 1'b0;  // AW and W in random order
  int unsigned stall_pct = 0;  // VALID delays and BREADY, RREADY low
  longint unsigned aw_cycle;  // handshakes of the last write
  longint unsigned w_cycle;

  function new(virtual ew_tb_axil_if port_vif);
    vif = port_vif;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b1;
    vif.rready  <= 1'b1;
  endfunction

  // Cycle of the later of the last write's AW and W handshakes
  function longint unsigned write_taken();
    return (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
  endfunction

  function bit stall();
    return stall_pct != 0 && $urandom_range(99) < stall_pct;
  endfunction

  function int unsigned delay();
    return (stall_pct != 0) ? $urandom_range(DELAY_MAX) : 0;
  endfunction

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit          aw_done = 1'b0;
    bit          w_done = 1'b0;
    int unsigned waited = 0;
    int unsigned skew = order_random ? $urandom_range(2) : 0;
    int unsigned aw_delay = delay();
    int unsigned w_delay = delay();

    // Address and data, optionally skewed or delayed
    vif.awaddr <= addr;
    vif.wdata  <= data;
    vif.wstrb  <= strb;
    if (stall_pct != 0) vif.bready <= !stall();
    if (skew != 2 && aw_delay == 0) vif.awvalid <= 1'b1;
    if (skew != 1 && w_delay == 0) vif.wvalid <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done  = 1'b1;
        aw_cycle = vif.cycle;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done  = 1'b1;
        w_cycle = vif.cycle;
        vif.wvalid <= 1'b0;
      end
      if (aw_delay != 0) aw_delay--;
      if (w_delay != 0) w_delay--;
      if (!aw_done && !vif.awvalid && aw_delay == 0) vif.awvalid <= 1'b1;
      if (!w_done && !vif.wvalid && w_delay == 0) vif.wvalid <= 1'b1;
      if (stall_pct != 0 && !(vif.bvalid && vif.bready)) vif.bready <= !stall();
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: write %h not accepted", addr);
    end

    // Response, which may come in the cycle of the last handshake or later
    while (!(vif.bvalid && vif.bready)) begin
      if (stall_pct != 0) vif.bready <= !stall();
      @(posedge vif.clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: no write response for %h", addr);
    end
    if (vif.bresp != 2'b00) $fatal(1, "csr: write %h answered %0d", addr, vif.bresp);
    vif.bready <= 1'b1;
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    int unsigned waited = 0;
    int unsigned ar_delay = delay();
    vif.araddr <= addr;
    if (stall_pct != 0) vif.rready <= !stall();
    while (ar_delay != 0) begin
      @(posedge vif.clk);
      ar_delay--;
    end
    vif.arvalid <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: read %h not accepted", addr);
    end while (!(vif.arvalid && vif.arready));
    vif.arvalid <= 1'b0;
    while (!(vif.rvalid && vif.rready)) begin
      if (stall_pct != 0) vif.rready <= !stall();
      @(posedge vif.clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: no read data for %h", addr);
    end
    if (vif.rresp != 2'b00) $fatal(1, "csr: read %h answered %0d", addr, vif.rresp);
    data = vif.rdata;
    vif.rready <= 1'b1;
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] value, bit [31:0] mask = '1);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (value & mask)) begin
      $fatal(1, "csr: %h reads %h, expected %h (mask %h)", addr, data, value, mask);
    end
  endtask

endclass
