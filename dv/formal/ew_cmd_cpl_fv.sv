// =============================================================================
// ew_cmd_cpl_fv.sv
// Formal wrapper and completion properties for ew_cmd_cpl
// =============================================================================

module ew_cmd_cpl_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        acc_valid_i,
    input logic        acc_high_i,
    input logic        acc_ok_i,
    input logic [31:0] acc_detail_i,
    input logic [15:0] acc_tag_i,

    input logic     done_valid_i,
    input ew_done_t done_i,

    input logic                 rec_ready_i,
    input logic                 cring_room_i,
    input logic [EW_ADDR_W-1:0] cring_addr_i,
    input logic                 rec_done_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned DEPTH = CFG.cpl_queue;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1) + 1;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ===========================================================================
  // Completion unit under test
  // ===========================================================================

  logic [EW_CMD_W-1:0] acc_slot;
  logic                done_ready;
  logic                rec_valid;
  ew_rec_t             rec;
  logic                rec_sent;
  logic                retire_high;
  logic                retire_failed;
  logic [         7:0] retire_status;
  logic [        31:0] retire_sat;
  logic                retire_cmd;
  logic [EW_CMD_W-1:0] retire_slot;

  ew_cmd_cpl #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acc_valid_i    (acc_valid_i),
      .acc_high_i     (acc_high_i),
      .acc_ok_i       (acc_ok_i),
      .acc_detail_i   (acc_detail_i),
      .acc_tag_i      (acc_tag_i),
      .acc_slot_o     (acc_slot),
      .done_valid_i   (done_valid_i),
      .done_ready_o   (done_ready),
      .done_i         (done_i),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready_i),
      .rec_o          (rec),
      .cring_room_i   (cring_room_i),
      .cring_addr_i   (cring_addr_i),
      .rec_sent_o     (rec_sent),
      .rec_done_i     (rec_done_i),
      .retire_high_o  (retire_high),
      .retire_failed_o(retire_failed),
      .retire_status_o(retire_status),
      .retire_sat_o   (retire_sat),
      .retire_cmd_o   (retire_cmd),
      .retire_slot_o  (retire_slot)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  logic     live_q;
  logic     done_wait_q;
  ew_done_t done_q;
  logic     acc_take;
  logic     acc_bad;
  logic     done_take;

  assign acc_take  = acc_valid_i && acc_ok_i;
  assign acc_bad   = acc_valid_i && !acc_ok_i;
  assign done_take = done_valid_i && done_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= 1'b0;
      done_wait_q <= 1'b0;
    end else begin
      live_q      <= 1'b1;
      done_wait_q <= done_valid_i && !done_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    done_q <= done_i;
  end

  // ===========================================================================
  // Reference slots and records
  // ===========================================================================

  // Slot life: idle, running (accepted), queued (record pushed), then idle
  // again when the record's write response returns
  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_RUN,
    SLOT_QUEUED
  } slot_e;

  typedef struct packed {
    logic                is_cmd;
    logic [EW_CMD_W-1:0] slot;
    logic [15:0]         tag;
    logic                high;
  } rec_ref_t;

  slot_e    [SLOTS-1:0]       slot_q;
  logic     [SLOTS-1:0][15:0] tag_q;
  logic     [SLOTS-1:0]       high_q;
  rec_ref_t [DEPTH-1:0]       recs_q;
  logic     [PTR_W-1:0]       wr_q;
  logic     [PTR_W-1:0]       send_q;
  logic     [PTR_W-1:0]       ret_q;
  logic     [CNT_W-1:0]       held_q;
  logic     [CNT_W-1:0]       unsent_q;
  logic     [CNT_W-1:0]       owed_q;
  logic                       push;
  rec_ref_t                   push_rec;

  function automatic logic [PTR_W-1:0] step(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign push = acc_bad || done_take;

  always_comb begin
    push_rec = '0;
    if (acc_bad) begin
      push_rec.tag  = acc_tag_i;
      push_rec.high = acc_high_i;
    end else begin
      push_rec.is_cmd = 1'b1;
      push_rec.slot   = done_i.cmd;
      push_rec.tag    = tag_q[done_i.cmd];
      push_rec.high   = high_q[done_i.cmd];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q   <= {SLOTS{SLOT_IDLE}};
      wr_q     <= '0;
      send_q   <= '0;
      ret_q    <= '0;
      held_q   <= '0;
      unsent_q <= '0;
      owed_q   <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (acc_take && (acc_slot == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_RUN;
        end else if (done_take && (done_i.cmd == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_QUEUED;
        end else if (rec_done_i && recs_q[ret_q].is_cmd && (recs_q[ret_q].slot == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_IDLE;
        end
      end
      if (push) begin
        wr_q <= step(wr_q);
      end
      if (rec_sent) begin
        send_q <= step(send_q);
      end
      if (rec_done_i) begin
        ret_q <= step(ret_q);
      end
      held_q   <= held_q + CNT_W'(push) - CNT_W'(rec_done_i);
      unsent_q <= unsent_q + CNT_W'(push) - CNT_W'(rec_sent);
      owed_q   <= owed_q + CNT_W'(acc_valid_i) - CNT_W'(rec_done_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_take) begin
      tag_q[acc_slot]  <= acc_tag_i;
      high_q[acc_slot] <= acc_high_i;
    end
    if (push) begin
      recs_q[wr_q] <= push_rec;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Descriptors hold a fetch credit until their record retires, so no more
  // than cmd_slots are accepted and not retired. Only a running slot
  // finishes, and a write response returns only for a record sent.
  logic sent_q;
  logic acc_legal;
  logic done_legal;
  logic ret_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= rec_sent;
    end
  end

  assign acc_legal  = !acc_valid_i || (32'(owed_q) < CFG.cmd_slots);
  assign done_legal = (!(live_q && done_wait_q) || (done_valid_i && (done_i == done_q))) &&
                      (!done_valid_i || (slot_q[done_i.cmd] == SLOT_RUN));
  assign ret_legal  = !rec_done_i || (held_q > unsent_q);

`ifdef FORMAL
  always_comb begin
    m_acc_legal  : assume (acc_legal);
    m_done_legal : assume (done_legal);
    m_ret_legal  : assume (ret_legal);
  end
`else
  m_acc_legal  : assume property (@(posedge clk_i) acc_legal);
  m_done_legal : assume property (@(posedge clk_i) done_legal);
  m_ret_legal  : assume property (@(posedge clk_i) ret_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic slot_fresh;
  logic queue_room;
  logic send_match;
  logic retire_match;
  logic counts_match;
  logic slots_match;
  logic reset_quiet;

  // A slot is handed out only when idle, every finished command and every
  // invalid descriptor pushes one record, and records are sent and retired
  // once each in push order, with their tag and slot
  assign slot_fresh   = !acc_take || (slot_q[acc_slot] == SLOT_IDLE);
  assign queue_room   = !push || (32'(held_q) < DEPTH);
  assign send_match   = !rec_sent || ((unsent_q != '0) && cring_room_i);
  assign retire_match = !rec_done_i ||
                        ((retire_cmd == recs_q[ret_q].is_cmd) &&
                         (retire_high == recs_q[ret_q].high) &&
                         (!retire_cmd || (retire_slot == recs_q[ret_q].slot)));
  assign counts_match = (32'(held_q) <= DEPTH) && (unsent_q <= held_q) &&
                        (CNT_W'(u_dut.held_q) == held_q) &&
                        (CNT_W'(u_dut.unsent_q) == unsent_q);
  assign reset_quiet  = !done_ready && !rec_valid;

  // The free vector agrees with the slot states (induction strengthening)
  always_comb begin
    slots_match = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (u_dut.free_q[s] != ((slot_q[s] == SLOT_IDLE) && (s < int'(CFG.cmd_slots)))) begin
        slots_match = 1'b0;
      end
    end
  end

  // The record on the write port carries the tag of the oldest sent record
  logic     rec_tag_ok;
  rec_ref_t sent_ref_q;

  always_ff @(posedge clk_i) begin
    if (rec_sent) begin
      sent_ref_q <= recs_q[send_q];
    end
  end

  assign rec_tag_ok = !(rec_valid && sent_q) || (rec.record[15:0] == sent_ref_q.tag);

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_slot_fresh   : assert (slot_fresh);
      f_queue_room   : assert (queue_room);
      f_send_match   : assert (send_match);
      f_retire_match : assert (retire_match);
      f_counts_match : assert (counts_match);
      f_slots_match  : assert (slots_match);
      f_rec_tag      : assert (rec_tag_ok);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_full       : cover (held_q == CNT_W'(DEPTH));
      c_retire_cmd : cover (rec_done_i && retire_cmd);
      c_retire_bad : cover (rec_done_i && !retire_cmd);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_slot_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_fresh);
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_room);
  a_send_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_match);
  a_retire_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_match);
  a_counts_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_match);
  a_slots_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_match);
  a_rec_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_tag_ok);
`endif

endmodule
