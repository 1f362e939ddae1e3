// =============================================================================
// ew_tb_axil_if.sv
// AXI4-Lite CSR port bundle
// =============================================================================

interface ew_tb_axil_if (
    input logic clk
);

  logic                   rst_n;

  logic            [11:0] awaddr;
  logic                   awvalid;
  logic                   awready;
  logic            [31:0] wdata;
  logic            [ 3:0] wstrb;
  logic                   wvalid;
  logic                   wready;
  logic            [ 1:0] bresp;
  logic                   bvalid;
  logic                   bready;
  logic            [11:0] araddr;
  logic                   arvalid;
  logic                   arready;
  logic            [31:0] rdata;
  logic            [ 1:0] rresp;
  logic                   rvalid;
  logic                   rready;
  logic                   irq;

  longint unsigned        cycle;

endinterface
