// =============================================================================
// fakeregfile_32x46_bb.sv
// Black box of the ASAP7 32 x 46 one-read one-write macro
// =============================================================================

(* blackbox *)
module fakeregfile_32x46 (
  output logic [45:0] rdata_out,
  input  logic [4:0]  raddr_in,
  input  logic        ren_in,
  input  logic        rclk,
  input  logic [4:0]  waddr_in,
  input  logic        wen_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in,
  input  logic        wclk
);
endmodule
