// =============================================================================
// ew_skid.sv
// Registered valid/ready slice with a skid entry
// =============================================================================

module ew_skid #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_o
);

  logic live_q;
  logic main_valid_q;
  logic skid_valid_q;
  T     main_q;
  T     skid_q;

  // Input ready comes from this flop, so nothing is taken in reset or in the
  // first cycle after it
  assign in_ready_o  = live_q && !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_o       = main_q;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (!main_valid_q || out_ready_i) begin
        main_valid_q <= skid_valid_q || (in_valid_i && in_ready_o);
        skid_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // Data
  always_ff @(posedge clk_i) begin
    if (!main_valid_q || out_ready_i) begin
      main_q <= skid_valid_q ? skid_q : in_i;
    end
    if (in_ready_o) begin
      skid_q <= in_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(
      out_o
  )));
  a_reset_closed :
  assert property (@(posedge clk_i) !rst_ni |=> rst_ni || (!in_ready_o && !out_valid_o));
  a_skid_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> main_valid_q);
`endif

endmodule
