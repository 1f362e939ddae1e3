// =============================================================================
// ew_tb_axil_if.sv
// AXI4-Lite CSR port bundle
// =============================================================================

// The CSR driver class drives the manager outputs and reads the clock,
// interrupt and cycle count through a virtual interface, which the linter does
// not follow, so those signals are waived here and nowhere else.

interface ew_tb_axil_if (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk
    // verilator lint_on UNUSEDSIGNAL
);

  logic                   rst_n;

  // verilator lint_off UNDRIVEN
  logic            [11:0] awaddr;
  logic                   awvalid;
  // verilator lint_on UNDRIVEN
  logic                   awready;
  // verilator lint_off UNDRIVEN
  logic            [31:0] wdata;
  logic            [ 3:0] wstrb;
  logic                   wvalid;
  // verilator lint_on UNDRIVEN
  logic                   wready;
  logic            [ 1:0] bresp;
  logic                   bvalid;
  // verilator lint_off UNDRIVEN
  logic                   bready;
  logic            [11:0] araddr;
  logic                   arvalid;
  // verilator lint_on UNDRIVEN
  logic                   arready;
  logic            [31:0] rdata;
  logic            [ 1:0] rresp;
  logic                   rvalid;
  // verilator lint_off UNDRIVEN
  logic                   rready;
  // verilator lint_on UNDRIVEN

  // verilator lint_off UNUSEDSIGNAL
  logic                   irq;
  longint unsigned        cycle;
  // verilator lint_on UNUSEDSIGNAL

endinterface
