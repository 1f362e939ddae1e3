// =============================================================================
// ew_tb_axi_if.sv
// AXI4 port bundle for the memory model
// =============================================================================

interface ew_tb_axi_if (
    input logic clk,
    input logic rst_n
);

  import ew_pkg::*;

  // Write address
  logic            [  EW_ID_W-1:0] awid;
  logic            [EW_ADDR_W-1:0] awaddr;
  logic            [          7:0] awlen;
  logic            [          2:0] awsize;
  logic            [          1:0] awburst;
  logic                            awvalid;
  logic                            awready;

  // Write data
  logic            [EW_DATA_W-1:0] wdata;
  logic            [EW_STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            wvalid;
  logic                            wready;

  // Write response
  logic            [  EW_ID_W-1:0] bid;
  logic            [          1:0] bresp;
  logic                            bvalid;
  logic                            bready;

  // Read address
  logic            [  EW_ID_W-1:0] arid;
  logic            [EW_ADDR_W-1:0] araddr;
  logic            [          7:0] arlen;
  logic            [          2:0] arsize;
  logic            [          1:0] arburst;
  logic                            arvalid;
  logic                            arready;

  // Read data
  logic            [  EW_ID_W-1:0] rid;
  logic            [EW_DATA_W-1:0] rdata;
  logic            [          1:0] rresp;
  logic                            rlast;
  logic                            rvalid;
  logic                            rready;

  longint unsigned                 cycle;

endinterface
