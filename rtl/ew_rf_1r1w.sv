// =============================================================================
// ew_rf_1r1w.sv
// One-read one-write register file wrapper over ASAP7 macros
// =============================================================================

module ew_rf_1r1w #(
    parameter int unsigned WORDS = 32,
    parameter int unsigned WIDTH = 46
) (
    input logic clk_i,

    // Write port, bits with a clear mask keep their contents
    input logic                     we_i,
    input logic [$clog2(WORDS)-1:0] waddr_i,
    input logic [        WIDTH-1:0] wdata_i,
    input logic [        WIDTH-1:0] wmask_i,

    // Read port, data one cycle after the address and held without a read
    input  logic                     re_i,
    input  logic [$clog2(WORDS)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

  localparam bit SHALLOW = (WORDS <= 32);
  localparam int unsigned MACRO_WORDS = SHALLOW ? 32 : 64;
  localparam int unsigned MACRO_WIDTH = SHALLOW ? 46 : 64;
  localparam int unsigned TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned FULL = TILES * MACRO_WIDTH;
  localparam int unsigned ADDR_W = $clog2(MACRO_WORDS);

  logic [  FULL-1:0] wdata;
  logic [  FULL-1:0] wmask;
  logic [  FULL-1:0] rdata;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;

  assign wdata = FULL'(wdata_i);
  assign wmask = FULL'(wmask_i);
  assign waddr = ADDR_W'(waddr_i);
  assign raddr = ADDR_W'(raddr_i);

  if (WORDS > 64) begin : g_unsupported
    $error("ew_rf_1r1w: no macro for this shape");
  end else if (SHALLOW) begin : g_32x46
    for (genvar t = 0; t < TILES; t++) begin : g_tile
      fakeregfile_32x46 u_macro (
          .rdata_out(rdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
          .raddr_in (raddr),
          .ren_in   (re_i),
          .rclk     (clk_i),
          .waddr_in (waddr),
          .wen_in   (we_i),
          .wdata_in (wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wmask[t*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i)
      );
    end
  end else begin : g_64x64
    for (genvar t = 0; t < TILES; t++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rdata_out(rdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
          .raddr_in (raddr),
          .ren_in   (re_i),
          .rclk     (clk_i),
          .waddr_in (waddr),
          .wen_in   (we_i),
          .wdata_in (wdata[t*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wmask[t*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i)
      );
    end
  end

  assign rdata_o = rdata[WIDTH-1:0];

  // The padding bits of the last tile are never written or used
  if (FULL > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata[FULL-1:WIDTH];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The wrapper has no reset, so only an access cycle is checked
  a_write_known :
  assert property (@(posedge clk_i) !$isunknown({we_i, re_i}));
  a_write_address :
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i) && (32'(waddr_i) < WORDS));
  a_read_address :
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i) && (32'(raddr_i) < WORDS));
`endif

endmodule
