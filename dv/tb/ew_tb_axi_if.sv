// =============================================================================
// ew_tb_axi_if.sv
// AXI4 port bundle for the memory model
// =============================================================================

// The memory model classes drive the subordinate outputs and read the clock,
// reset and cycle count through a virtual interface, which the linter does not
// follow, so those signals are waived here and nowhere else.

interface ew_tb_axi_if (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n
    // verilator lint_on UNUSEDSIGNAL
);

  import ew_pkg::*;

  // Write address
  logic            [  EW_ID_W-1:0] awid;
  logic            [EW_ADDR_W-1:0] awaddr;
  logic            [          7:0] awlen;
  logic            [          2:0] awsize;
  logic            [          1:0] awburst;
  logic                            awvalid;
  // verilator lint_off UNDRIVEN
  logic                            awready;
  // verilator lint_on UNDRIVEN

  // Write data
  logic            [EW_DATA_W-1:0] wdata;
  logic            [EW_STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            wvalid;
  // verilator lint_off UNDRIVEN
  logic                            wready;

  // Write response
  logic            [  EW_ID_W-1:0] bid;
  logic            [          1:0] bresp;
  logic                            bvalid;
  // verilator lint_on UNDRIVEN
  logic                            bready;

  // Read address
  logic            [  EW_ID_W-1:0] arid;
  logic            [EW_ADDR_W-1:0] araddr;
  logic            [          7:0] arlen;
  logic            [          2:0] arsize;
  logic            [          1:0] arburst;
  logic                            arvalid;
  // verilator lint_off UNDRIVEN
  logic                            arready;

  // Read data
  logic            [  EW_ID_W-1:0] rid;
  logic            [EW_DATA_W-1:0] rdata;
  logic            [          1:0] rresp;
  logic                            rlast;
  logic                            rvalid;
  // verilator lint_on UNDRIVEN
  logic                            rready;

  // verilator lint_off UNUSEDSIGNAL
  longint unsigned                 cycle;
  // verilator lint_on UNUSEDSIGNAL

endinterface
