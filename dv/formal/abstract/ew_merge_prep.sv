// =============================================================================
// ew_merge_prep.sv
// Formal stand-in for the row reciprocal and LSE, timing only
// =============================================================================

module ew_merge_prep
  import ew_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic [EW_ROWS-1:0][      31:0] l_i,
    input  logic [EW_ROWS-1:0][EW_M_W-1:0] m_i,
    output logic                           rc_valid_o,
    output logic [        2:0]             rc_row_o,
    output logic [       24:0]             rc_o,
    output logic                           lse_valid_o,
    output logic [        2:0]             lse_row_o,
    output logic [       31:0]             lse_o
);

  localparam int ROWS = EW_ROWS;
  localparam int STAGES = 9;
  localparam int RC_AT = 3;
  localparam int LSE_AT = STAGES - 1;

  // ===========================================================================
  // Row sequencing, as in the unit
  // ===========================================================================

  logic                   busy_q;
  logic [       2:0]      row_q;
  logic [STAGES-1:0]      valid_q;
  logic [STAGES-1:0][2:0] stage_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      row_q   <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], busy_q};
      if (start_i) begin
        busy_q <= 1'b1;
        row_q  <= '0;
      end else if (busy_q) begin
        row_q <= row_q + 1'b1;
        if (row_q == 3'(ROWS - 1)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_row_q <= {stage_row_q[STAGES-2:0], row_q};
  end

  assign rc_valid_o  = valid_q[RC_AT];
  assign rc_row_o    = stage_row_q[RC_AT];
  assign rc_o        = '0;
  assign lse_valid_o = valid_q[LSE_AT];
  assign lse_row_o   = stage_row_q[LSE_AT];
  assign lse_o       = '0;

endmodule
