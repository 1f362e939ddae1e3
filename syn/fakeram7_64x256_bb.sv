// =============================================================================
// fakeram7_64x256_bb.sv
// Black box of the ASAP7 64 x 256 one-port macro
// =============================================================================

(* blackbox *)
module fakeram7_64x256 (
  output logic [255:0] rd_out,
  input  logic [5:0]   addr_in,
  input  logic         we_in,
  input  logic [255:0] wd_in,
  input  logic         clk,
  input  logic         ce_in
);
endmodule
