// =============================================================================
// ew_cmd_fetch_fv.sv
// Formal wrapper and credit properties for ew_cmd_fetch
// =============================================================================

`ifndef FV_CFG
`define FV_CFG EW_CFG_SMALL
`endif

module ew_cmd_fetch_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = `FV_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      enable_i,
    input logic [1:0][EW_ADDR_W-8:0] ring_base_i,
    input logic [1:0][         15:0] ring_head_i,
    input logic [1:0][         15:0] ring_tail_i,
    input logic [1:0]                ring_halted_i,
    input logic [1:0]                queue_room_i,
    input logic                      retire_i,
    input logic                      retire_high_i,

    input logic                rd_req_ready_i,
    input logic [1:0]          rd_rsp_valid_i,
    input ew_rd_rsp_t [1:0]    rd_rsp_i,
    input logic [1:0]          desc_ready_i
);

  localparam int unsigned SLOTS = CFG.cmd_slots;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1);
  localparam int unsigned CNT_W = CREDIT_W + 1;

  // ===========================================================================
  // Descriptor fetch under test
  // ===========================================================================

  logic [1:0]         ring_advance;
  logic [1:0]         ring_halt;
  logic [1:0][   1:0] ring_halt_resp;
  logic               rd_req_valid;
  ew_rd_req_t         rd_req;
  logic [1:0]         desc_valid;
  logic [1:0][1023:0] desc_raw;
  logic               busy;

  ew_cmd_fetch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .ring_base_i     (ring_base_i),
      .ring_head_i     (ring_head_i),
      .ring_tail_i     (ring_tail_i),
      .ring_halted_i   (ring_halted_i),
      .ring_advance_o  (ring_advance),
      .ring_halt_o     (ring_halt),
      .ring_halt_resp_o(ring_halt_resp),
      .queue_room_i    (queue_room_i),
      .retire_i        (retire_i),
      .retire_high_i   (retire_high_i),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req),
      .rd_rsp_valid_i  (rd_rsp_valid_i),
      .rd_rsp_i        (rd_rsp_i),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready_i),
      .desc_raw_o      (desc_raw),
      .busy_o          (busy)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Per ring: a request presented or in flight, beats landed of it, and
  // descriptors handed on whose record has not been retired
  logic [1:0]            open_q;
  logic [1:0]            beat_q;
  logic [1:0][CNT_W-1:0] pending_q;
  logic                  req_take;
  logic [1:0]            ring_beat;
  logic [1:0]            ring_retire;

  assign req_take = rd_req_valid && rd_req_ready_i;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ring_beat[r]   = 1'b0;
      for (int p = 0; p < 2; p++) begin
        ring_beat[r] = ring_beat[r] || (rd_rsp_valid_i[p] && (rd_rsp_i[p].tag == EW_TAG_W'(r)));
      end
      ring_retire[r] = retire_i && (retire_high_i == 1'(r));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      beat_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (req_take && (rd_req.tag == EW_TAG_W'(r))) begin
          open_q[r] <= 1'b1;
          beat_q[r] <= 1'b0;
        end else if (ring_beat[r]) begin
          open_q[r] <= !beat_q[r] ? 1'b1 : 1'b0;
          beat_q[r] <= 1'b1;
        end
        pending_q[r] <= pending_q[r] + CNT_W'(desc_valid[r] && desc_ready_i[r])
                        - CNT_W'(ring_retire[r]);
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Two beats answer each request, on either lane, at most one per ring per
  // cycle, with the ring's tag. A record retires only for a descriptor handed
  // on and not yet retired, and the queue takes only an offered descriptor.
  logic rsp_legal;
  logic retire_legal;
  logic take_legal;

  always_comb begin
    rsp_legal = 1'b1;
    for (int p = 0; p < 2; p++) begin
      if (rd_rsp_valid_i[p]) begin
        rsp_legal = rsp_legal && (rd_rsp_i[p].tag < EW_TAG_W'(2))
                    && open_q[rd_rsp_i[p].tag[0]] && (rd_rsp_i[p].beat == 2'(beat_q[rd_rsp_i[p].tag[0]]))
                    && (rd_rsp_i[p].last == beat_q[rd_rsp_i[p].tag[0]])
                    && !(req_take && (rd_req.tag == rd_rsp_i[p].tag));
      end
    end
    rsp_legal = rsp_legal && !(rd_rsp_valid_i[0] && rd_rsp_valid_i[1]
                               && (rd_rsp_i[0].tag == rd_rsp_i[1].tag));
  end

  assign retire_legal = !retire_i || (pending_q[retire_high_i] != '0);
  assign take_legal   = (desc_ready_i & ~desc_valid) == '0;

`ifdef FORMAL
  always_comb begin
    m_rsp_legal    : assume (rsp_legal);
    m_retire_legal : assume (retire_legal);
    m_take_legal   : assume (take_legal);
  end
`else
  m_rsp_legal : assume property (@(posedge clk_i) rsp_legal);
  m_retire_legal : assume property (@(posedge clk_i) retire_legal);
  m_take_legal : assume property (@(posedge clk_i) take_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every credit belongs to a descriptor being fetched or held, or to one
  // handed on whose record has not been retired. The normal class leaves one
  // credit for the high class.
  logic [1:0][CREDIT_W-1:0] credit;
  logic [1:0]               fetching;
  logic                     credit_exact;
  logic                     credit_bound;
  logic                     credit_high;
  logic                     reset_quiet;

  assign credit   = u_dut.credit_q;
  assign fetching = {u_dut.state_q[1] != 2'd0, u_dut.state_q[0] != 2'd0};

  assign credit_exact = (CNT_W'(credit[0]) == CNT_W'(fetching[0]) + pending_q[0])
                        && (CNT_W'(credit[1]) == CNT_W'(fetching[1]) + pending_q[1]);
  assign credit_bound = (32'(credit[0]) + 32'(credit[1]) <= SLOTS)
                        && (32'(credit[0]) <= ((SLOTS > 1) ? SLOTS - 1 : 1));
  assign credit_high  = (credit[1] != '0) || (32'(credit[0]) < SLOTS);
  assign reset_quiet  = !rd_req_valid && (desc_valid == '0) && !busy;

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_credit_exact : assert (credit_exact);
      f_credit_bound : assert (credit_bound);
      f_credit_high  : assert (credit_high);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_credit_full : cover ((32'(credit[0]) + 32'(credit[1]) == SLOTS) && (credit[1] != '0));
      c_halt        : cover (ring_halt[0] && (pending_q[1] != '0));
      c_retire_both : cover (ring_retire[1] && (credit[0] != '0) && (pending_q[0] != '0));
      c_halt_retire : cover (ring_halt[1] && ring_retire[1]);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_credit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_exact);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_bound);
  a_credit_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_high);
`endif

endmodule
