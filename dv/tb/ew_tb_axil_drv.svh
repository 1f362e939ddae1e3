// =============================================================================
// ew_tb_axil_drv.svh
// AXI4-Lite CSR driver
// =============================================================================

class ew_tb_axil_drv;

  localparam int unsigned WAIT_LIMIT = 1000;

  virtual ew_tb_axil_if vif;
  bit                   order_random = 1'b0;  // AW and W in random order

  function new(virtual ew_tb_axil_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b1;
    vif.rready  <= 1'b1;
  endfunction

  task write(bit [11:0] addr, bit [31:0] data);
    bit          aw_done = 1'b0;
    bit          w_done = 1'b0;
    int unsigned waited = 0;
    int unsigned skew = order_random ? $urandom_range(2) : 0;

    // Address and data, optionally skewed
    vif.awaddr <= addr;
    vif.wdata  <= data;
    vif.wstrb  <= 4'hF;
    if (skew != 2) vif.awvalid <= 1'b1;
    if (skew != 1) vif.wvalid <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        vif.wvalid <= 1'b0;
      end
      if (!aw_done && !vif.awvalid) vif.awvalid <= 1'b1;
      if (!w_done && !vif.wvalid) vif.wvalid <= 1'b1;
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: write %h not accepted", addr);
    end

    // Response
    while (!(vif.bvalid && vif.bready)) begin
      @(posedge vif.clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: no write response for %h", addr);
    end
    if (vif.bresp != 2'b00) $fatal(1, "csr: write %h answered %0d", addr, vif.bresp);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    int unsigned waited = 0;
    vif.araddr  <= addr;
    vif.arvalid <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: read %h not accepted", addr);
    end while (!(vif.arvalid && vif.arready));
    vif.arvalid <= 1'b0;
    do begin
      @(posedge vif.clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "csr: no read data for %h", addr);
    end while (!(vif.rvalid && vif.rready));
    if (vif.rresp != 2'b00) $fatal(1, "csr: read %h answered %0d", addr, vif.rresp);
    data = vif.rdata;
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] value, bit [31:0] mask = '1);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (value & mask)) begin
      $fatal(1, "csr: %h reads %h, expected %h (mask %h)", addr, data, value, mask);
    end
  endtask

endclass
