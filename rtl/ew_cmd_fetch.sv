// =============================================================================
// ew_cmd_fetch.sv
// Descriptor fetch from the two command rings
// =============================================================================

module ew_cmd_fetch
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
    parameter type     rd_req_t = ew_rd_req_t,
    parameter type     rd_rsp_t = ew_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring state, index 0 normal and 1 high
    input  logic                      enable_i,
    input  logic [1:0][EW_ADDR_W-8:0] ring_base_i,
    input  logic [1:0][         15:0] ring_head_i,
    input  logic [1:0][         15:0] ring_tail_i,
    input  logic [1:0]                ring_halted_i,
    output logic [1:0]                ring_advance_o,
    output logic [1:0]                ring_halt_o,
    output logic [1:0][          1:0] ring_halt_resp_o,

    // Room in the class queues, and records retired per class
    input logic [1:0] queue_room_i,
    input logic       retire_i,
    input logic       retire_high_i,

    // Read client
    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output rd_req_t       rd_req_o,
    input  logic    [1:0] rd_rsp_valid_i,
    input  rd_rsp_t [1:0] rd_rsp_i,

    // Landed descriptors
    output logic [1:0]         desc_valid_o,
    input  logic [1:0]         desc_ready_i,
    output logic [1:0][1023:0] desc_raw_o,

    output logic busy_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned SLOTS = CFG.cmd_slots;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1);
  localparam int RING_BASE_W = EW_ADDR_W - 7;
  localparam int BEAT_W = EW_DATA_W;

  localparam logic [CREDIT_W-1:0] CREDIT_ALL = CREDIT_W'(SLOTS);
  // One slot is kept for the high class, so a high descriptor never waits
  // for normal commands to complete.
  localparam logic [CREDIT_W-1:0] CREDIT_NORMAL = CREDIT_W'((SLOTS > 1) ? SLOTS - 1 : 1);

  typedef enum logic [1:0] {
    RING_IDLE = 2'd0,
    RING_REQ  = 2'd1,
    RING_WAIT = 2'd2,
    RING_HOLD = 2'd3
  } ring_state_e;

  // ===========================================================================
  // Credits
  // ===========================================================================

  // A credit is held from the fetch request until the descriptor's completion
  // record has been written, or until its read fails.
  logic [         1:0][CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0]               credit_total;
  logic [         1:0]               credit_ok;
  logic [         1:0]               credit_take;
  logic [         1:0]               credit_give;
  logic [         1:0][         1:0] credit_back;

  assign credit_total = credit_q[0] + credit_q[1];
  assign credit_ok[1] = credit_total < CREDIT_ALL;
  assign credit_ok[0] = (credit_total < CREDIT_ALL) && (credit_q[0] < CREDIT_NORMAL);

  for (genvar r = 0; r < 2; r++) begin : g_credit
    // A failed read and a retiring record of the same ring can meet in one
    // cycle, so both credits come back together
    assign credit_back[r] = 2'(ring_halt_o[r]) + 2'(retire_i && (retire_high_i == 1'(r)));
    assign credit_give[r] = credit_back[r] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[r] <= '0;
      end else begin
        credit_q[r] <= credit_q[r] + CREDIT_W'(credit_take[r]) - CREDIT_W'(credit_back[r]);
      end
    end
  end

  assign busy_o = credit_total != '0;

  // ===========================================================================
  // Request
  // ===========================================================================

  ring_state_e [1:0] state_q;
  logic        [1:0] eligible;
  logic              pick_high;
  logic              load;
  logic              req_valid_q;
  rd_req_t           req_q;

  for (genvar r = 0; r < 2; r++) begin : g_eligible
    assign eligible[r] = enable_i && !ring_halted_i[r] && (ring_head_i[r] != ring_tail_i[r])
                         && (state_q[r] == RING_IDLE) && queue_room_i[r] && credit_ok[r];
  end

  assign pick_high   = eligible[1];
  assign load        = !req_valid_q && |eligible;
  assign credit_take = load ? {pick_high, !pick_high} : 2'b00;

  logic [RING_BASE_W-1:0] pick_base;
  logic [           15:0] pick_head;

  assign pick_base = ring_base_i[pick_high];
  assign pick_head = ring_head_i[pick_high];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  // Two beats from the descriptor's 128-byte slot
  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q.addr <= {pick_base + RING_BASE_W'(pick_head), 7'd0};
      req_q.len  <= 2'd1;
      req_q.tag  <= EW_TAG_W'(pick_high);
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  // ===========================================================================
  // Landing
  // ===========================================================================

  logic [1:0][   1:0] beat_hit;
  logic [1:0][1023:0] raw_q;
  logic [1:0][   1:0] err_q;

  for (genvar r = 0; r < 2; r++) begin : g_ring
    logic                 any_hit;
    logic                 lane;
    logic [EW_DATA_W-1:0] beat_data;
    logic                 beat_upper;
    logic [          1:0] beat_err;
    logic                 beat_last;

    for (genvar p = 0; p < 2; p++) begin : g_lane
      assign beat_hit[r][p] = rd_rsp_valid_i[p] && (rd_rsp_i[p].tag == EW_TAG_W'(r))
                              && (state_q[r] == RING_WAIT);
    end

    assign any_hit    = |beat_hit[r];
    assign lane       = beat_hit[r][1];
    assign beat_data  = rd_rsp_i[lane].data;
    assign beat_upper = rd_rsp_i[lane].beat[0];
    assign beat_err   = (err_q[r] != EW_RESP_OKAY) ? err_q[r] : rd_rsp_i[lane].resp;
    assign beat_last  = any_hit && rd_rsp_i[lane].last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[r] <= RING_IDLE;
        err_q[r]   <= EW_RESP_OKAY;
      end else begin
        unique case (state_q[r])
          RING_IDLE: begin
            if (load && (pick_high == 1'(r))) begin
              state_q[r] <= RING_REQ;
            end
          end
          RING_REQ: begin
            err_q[r] <= EW_RESP_OKAY;
            if (rd_req_ready_i) begin
              state_q[r] <= RING_WAIT;
            end
          end
          RING_WAIT: begin
            if (any_hit) begin
              err_q[r] <= beat_err;
            end
            if (beat_last) begin
              state_q[r] <= (beat_err == EW_RESP_OKAY) ? RING_HOLD : RING_IDLE;
            end
          end
          RING_HOLD: begin
            if (desc_ready_i[r]) begin
              state_q[r] <= RING_IDLE;
            end
          end
          default: state_q[r] <= RING_IDLE;
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (any_hit) begin
        if (beat_upper) begin
          raw_q[r][1023:BEAT_W] <= beat_data;
        end else begin
          raw_q[r][BEAT_W-1:0] <= beat_data;
        end
      end
    end

    assign ring_advance_o[r]   = beat_last && (beat_err == EW_RESP_OKAY);
    assign ring_halt_o[r]      = beat_last && (beat_err != EW_RESP_OKAY);
    assign ring_halt_resp_o[r] = beat_err;
    assign desc_valid_o[r]     = state_q[r] == RING_HOLD;
    assign desc_raw_o[r]       = raw_q[r];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> ((state_q[0] == RING_REQ) != (state_q[1] == RING_REQ)));
  a_lanes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(beat_hit[0][0] && beat_hit[0][1]) && !(beat_hit[1][0] && beat_hit[1][1]));
  for (genvar p = 0; p < 2; p++) begin : g_lane_check
    a_beat_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i[p] |-> (beat_hit[0][p] || beat_hit[1][p]));
  end
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (credit_total <= CREDIT_ALL) && (credit_q[0] <= CREDIT_NORMAL));
  for (genvar r = 0; r < 2; r++) begin : g_ring_check
    a_credit_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_give[r] |-> (credit_q[r] >= CREDIT_W'(credit_back[r])));
    a_take_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) desc_ready_i[r] |-> desc_valid_o[r]);
  end
`endif

endmodule
