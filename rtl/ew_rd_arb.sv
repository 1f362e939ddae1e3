// =============================================================================
// ew_rd_arb.sv
// Fixed-priority read client arbiter per port
// =============================================================================

module ew_rd_arb
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter type rd_req_t = ew_rd_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    [EW_CLIENTS-1:0] req_valid_i,
    output logic    [EW_CLIENTS-1:0] req_ready_o,
    input  rd_req_t [EW_CLIENTS-1:0] req_i,

    input  logic    [1:0]              port_ready_i,
    output logic    [1:0]              port_valid_o,
    output rd_req_t [1:0]              port_req_o,
    output logic    [1:0][EW_CL_W-1:0] port_client_o
);

  localparam int PORT_BIT = 8;

  logic [1:0][EW_CLIENTS-1:0] want;

  // Lowest client index wins at each port
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      port_valid_o[p]  = 1'b0;
      port_client_o[p] = '0;
      for (int c = EW_CLIENTS - 1; c >= 0; c--) begin
        want[p][c] = req_valid_i[c] && (req_i[c].addr[PORT_BIT] == p[0]);
        if (want[p][c]) begin
          port_valid_o[p]  = 1'b1;
          port_client_o[p] = EW_CL_W'(c);
        end
      end
      port_req_o[p] = req_i[port_client_o[p]];
    end
  end

  always_comb begin
    for (int c = 0; c < EW_CLIENTS; c++) begin
      req_ready_o[c] = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (want[p][c] && port_ready_i[p] && (port_client_o[p] == EW_CL_W'(c))) begin
          req_ready_o[c] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_ready_o & ~req_valid_i) == '0);
  a_one_grant_port0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(req_ready_o & want[0]) <= 1);
  a_one_grant_port1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(req_ready_o & want[1]) <= 1);
`endif

endmodule
