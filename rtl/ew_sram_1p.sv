// =============================================================================
// ew_sram_1p.sv
// One-port RAM wrapper over the fakeram7_64x256 macro
// =============================================================================

module ew_sram_1p #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  if (WORDS == 64 && WIDTH == 256) begin : g_macro
    fakeram7_64x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (en_i)
    );
  end else begin : g_unsupported
    $error("ew_sram_1p: no macro for this shape");
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The wrapper has no reset, so only an access cycle is checked
  a_control_known :
  assert property (@(posedge clk_i) !$isunknown(en_i));
  a_access_known :
  assert property (@(posedge clk_i) en_i |-> !$isunknown({we_i, addr_i}));
  a_address_range :
  assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < WORDS));
`endif

endmodule
