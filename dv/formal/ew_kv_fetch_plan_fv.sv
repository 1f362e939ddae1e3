// =============================================================================
// ew_kv_fetch_plan_fv.sv
// Formal wrapper and properties for staging allocation
// =============================================================================

module ew_kv_fetch_plan_fv
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL,
    parameter bit      CUT = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    job_valid_i,
    input ew_job_t job_i,

    input logic            page_ready_i,
    input logic [1:0]      free_valid_i,
    input logic [1:0][5:0] free_units_i,

    input logic blk_ready_i,
    input logic blk_idle_i,

    input logic [EW_SLOTS-1:0]               abort_i,
    input logic [EW_SLOTS-1:0][EW_POS_W-1:0] abort_pos_i,
    input logic [         1:0]               abort_resp_i,

    input ew_cut_t                cut_i,
    input logic    [EW_SLOTS-1:0] accept_i,
    input logic                   skip_i
);

  localparam int unsigned RING_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam int unsigned FREE_W = $clog2(RING_UNITS + 1);
  localparam int unsigned OWED_W = FREE_W + 1;
  localparam logic [EW_UNIT_W-1:0] RING_MASK = EW_UNIT_W'(RING_UNITS - 1);

  // ===========================================================================
  // Plan under test
  // ===========================================================================

  logic           job_ready;
  logic           page_valid;
  ew_stage_page_t page;
  logic           blk_valid;
  ew_fetch_blk_t  blk;
  logic                 first_valid;
  logic [ EW_CMD_W-1:0] first_cmd;
  logic [EW_ADDR_W-1:0] first_kaddr;
  logic [EW_UNIT_W-1:0] first_unit;
  logic                 first_need;
  logic                 first_take;
  ew_cut_t              cut;
  logic                 skip;

  // The cut, the read-ahead skip and suspend markers are free only in the
  // cut proof
  assign cut  = CUT ? cut_i : '0;
  assign skip = CUT && skip_i;

  ew_kv_fetch_plan #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (job_valid_i),
      .job_ready_o (job_ready),
      .job_i       (job_i),
      .page_valid_o(page_valid),
      .page_ready_i(page_ready_i),
      .page_o      (page),
      .free_valid_i(free_valid_i),
      .free_units_i(free_units_i),
      .blk_valid_o (blk_valid),
      .blk_o       (blk),
      .blk_ready_i (blk_ready_i),
      .blk_idle_i  (blk_idle_i),
      .abort_i      (abort_i),
      .abort_pos_i  (abort_pos_i),
      .abort_resp_i (abort_resp_i),
      .drop_i       ('0),
      .drop_pass_i  ('0),
      .drop_resp_i  ('0),
      .cut_i        (cut),
      .accept_i     (accept_i),
      .first_valid_o(first_valid),
      .first_cmd_o  (first_cmd),
      .first_kaddr_o(first_kaddr),
      .first_unit_o (first_unit),
      .first_need_o (first_need),
      .first_take_o (first_take),
      .first_skip_i (skip)
  );

  // ===========================================================================
  // Reset and history
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);

  always_comb assume (CUT || !job_valid_i || !job_i.susp);
`endif

  logic    live_q;
  logic    job_wait_q;
  ew_job_t job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      job_wait_q <= 1'b0;
    end else begin
      live_q     <= 1'b1;
      job_wait_q <= job_valid_i && !job_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  // ===========================================================================
  // Reserved units and ring heads
  // ===========================================================================

  logic                 blk_take;
  logic                 key_take;
  logic                 value_take;
  logic [   OWED_W-1:0] key_owed_q;
  logic [   OWED_W-1:0] value_owed_q;
  logic [EW_UNIT_W-1:0] key_head_q;
  logic [EW_UNIT_W-1:0] value_head_q;
  logic [          1:0] value_due_q;

  assign blk_take   = blk_valid && blk_ready_i;
  assign key_take   = blk_take && !blk.side;
  assign value_take = blk_take && blk.side;

  // Both sides are reserved when the key block goes out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_owed_q   <= '0;
      value_owed_q <= '0;
      key_head_q   <= '0;
      value_head_q <= '0;
      value_due_q  <= '0;
    end else begin
      key_owed_q <= key_owed_q + (key_take ? OWED_W'(blk.unit_count) : '0)
                    - (free_valid_i[0] ? OWED_W'(free_units_i[0]) : '0);
      value_owed_q <= value_owed_q + (key_take ? OWED_W'(blk.unit_count) : '0)
                      - (free_valid_i[1] ? OWED_W'(free_units_i[1]) : '0);
      if (key_take) begin
        key_head_q <= (key_head_q + EW_UNIT_W'(blk.unit_count)) & RING_MASK;
      end
      if (value_take) begin
        value_head_q <= (value_head_q + EW_UNIT_W'(blk.unit_count)) & RING_MASK;
      end
      value_due_q <= value_due_q + 2'(key_take) - 2'(value_take);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic job_hold;
  logic job_legal;
  logic free_legal;
  logic idle_legal;

  assign job_hold   = !(live_q && job_wait_q) || (job_valid_i && (job_i == job_q));
  assign job_legal  = !job_valid_i || (job_i.dcode != 2'd3);
  assign free_legal = (!free_valid_i[0] || (OWED_W'(free_units_i[0]) <= key_owed_q)) &&
                      (!free_valid_i[1] || (OWED_W'(free_units_i[1]) <= value_owed_q));
  assign idle_legal = !blk_idle_i || blk_ready_i;

`ifdef FORMAL
  always_comb begin
    m_job_hold   : assume (job_hold);
    m_job_legal  : assume (job_legal);
    m_free_legal : assume (free_legal);
    m_idle_legal : assume (idle_legal);
  end
`else
  m_job_hold   : assume property (@(posedge clk_i) job_hold);
  m_job_legal  : assume property (@(posedge clk_i) job_legal);
  m_free_legal : assume property (@(posedge clk_i) free_legal);
  m_idle_legal : assume property (@(posedge clk_i) idle_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [FREE_W-1:0] key_free;
  logic [FREE_W-1:0] value_free;
  logic              reset_quiet;

  assign key_free    = u_dut.kfree_q;
  assign value_free  = u_dut.vfree_q;
  assign reset_quiet = !job_ready && !page_valid && !blk_valid;

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_key_bound   : assert (key_free <= FREE_W'(RING_UNITS));
      f_value_bound : assert (value_free <= FREE_W'(RING_UNITS));
      f_key_sum     : assert ((OWED_W'(key_free) + key_owed_q) == OWED_W'(RING_UNITS));
      f_value_sum   : assert ((OWED_W'(value_free) + value_owed_q) == OWED_W'(RING_UNITS));
      f_key_room    : assert (!key_take || (OWED_W'(blk.unit_count) <= OWED_W'(key_free)));
      f_key_order   : assert (!key_take || (blk.unit == key_head_q));
      f_value_order : assert (!value_take || (blk.unit == value_head_q));
      f_value_due   : assert ((value_due_q <= 2'd2) && (!value_take || (value_due_q != '0)));
      f_rec_bound   : assert (u_dut.rec_count <= 2'd2);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_key_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_free <= FREE_W'(RING_UNITS));
  a_value_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) value_free <= FREE_W'(RING_UNITS));
  a_key_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (OWED_W'(key_free) + key_owed_q) == OWED_W'(RING_UNITS));
  a_value_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (OWED_W'(value_free) + value_owed_q) == OWED_W'(RING_UNITS));
  a_key_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_take |-> OWED_W'(blk.unit_count) <= OWED_W'(key_free));
  a_key_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_take |-> blk.unit == key_head_q);
  a_value_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) value_take |-> blk.unit == value_head_q);
  a_value_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (value_due_q <= 2'd2) && (!value_take || (value_due_q != '0)));
  a_rec_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.rec_count <= 2'd2);
`endif

endmodule
