// =============================================================================
// ew_cmd_cpl.sv
// Command slots, tags and completion records
// =============================================================================

module ew_cmd_cpl
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG    = EW_CFG_DEFAULT,
    parameter type     done_t = ew_done_t,
    parameter type     rec_t  = ew_rec_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Checked descriptor
    input  logic                acc_valid_i,
    input  logic                acc_high_i,
    input  logic                acc_ok_i,
    input  logic [        31:0] acc_detail_i,
    input  logic [        15:0] acc_tag_i,
    output logic [EW_CMD_W-1:0] acc_slot_o,

    // Finished commands
    input  logic  done_valid_i,
    output logic  done_ready_o,
    input  done_t done_i,

    // Record writes
    output logic                 rec_valid_o,
    input  logic                 rec_ready_i,
    output rec_t                 rec_o,
    input  logic                 cring_room_i,
    input  logic [EW_ADDR_W-1:0] cring_addr_i,
    output logic                 rec_sent_o,
    input  logic                 rec_done_i,

    // Record retired
    output logic                retire_high_o,
    output logic                retire_failed_o,
    output logic [         7:0] retire_status_o,
    output logic [        31:0] retire_sat_o,
    output logic                retire_cmd_o,
    output logic [EW_CMD_W-1:0] retire_slot_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned DEPTH = CFG.cpl_queue;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  typedef struct packed {
    logic                high;
    logic                is_cmd;
    logic [EW_CMD_W-1:0] slot;
    logic [15:0]         tag;
    logic [7:0]          status;
    logic [7:0]          flags;
    logic [31:0]         detail;
    logic [31:0]         sat;
  } entry_t;

  // Every queued record holds a fetch credit, so the queue cannot overflow
  // as long as it has an entry per command slot.
  if (CFG.cpl_queue < CFG.cmd_slots) begin : g_depth_check
    $error("ew_cmd_cpl: cpl_queue must be at least cmd_slots");
  end
  if (CFG.cmd_slots > SLOTS) begin : g_slot_check
    $error("ew_cmd_cpl: cmd_slots exceeds the slot field");
  end

  function automatic logic [PTR_W-1:0] step(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_LAST) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // Command slots
  // ===========================================================================

  logic [   SLOTS-1:0]       free_q;
  logic [   SLOTS-1:0][15:0] tag_q;
  logic [   SLOTS-1:0]       high_q;
  logic                      slot_take;
  logic                      slot_give;
  logic [EW_CMD_W-1:0]       give_slot;

  assign slot_take = acc_valid_i && acc_ok_i;

  always_comb begin
    acc_slot_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        acc_slot_o = EW_CMD_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        free_q[s] <= s < CFG.cmd_slots;
      end
    end else begin
      if (slot_take) begin
        free_q[acc_slot_o] <= 1'b0;
      end
      if (slot_give) begin
        free_q[give_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_take) begin
      tag_q[acc_slot_o]  <= acc_tag_i;
      high_q[acc_slot_o] <= acc_high_i;
    end
  end

  // ===========================================================================
  // Record queue
  // ===========================================================================

  // Entries are written, sent to the write path, then retired when their B
  // response returns, each step in queue order.
  entry_t             entry_q      [DEPTH];
  logic   [PTR_W-1:0] wr_ptr_q;
  logic   [PTR_W-1:0] send_ptr_q;
  logic   [PTR_W-1:0] ret_ptr_q;
  logic   [CNT_W-1:0] held_q;
  logic   [CNT_W-1:0] unsent_q;
  logic               live_q;

  logic               invalid_push;
  logic               done_take;
  logic               push;
  logic               send;
  entry_t             push_entry;
  logic               rec_valid_q;
  rec_t               rec_q;

  // An invalid descriptor's record wins the queue's write port
  assign invalid_push = acc_valid_i && !acc_ok_i;
  assign done_ready_o = live_q && !invalid_push;
  assign done_take    = done_valid_i && done_ready_o;
  assign push         = invalid_push || done_take;

  always_comb begin
    push_entry = '0;
    if (invalid_push) begin
      push_entry.high   = acc_high_i;
      push_entry.tag    = acc_tag_i;
      push_entry.status = 8'(EW_ST_INVALID);
      push_entry.detail = acc_detail_i;
    end else begin
      push_entry.high   = high_q[done_i.cmd];
      push_entry.is_cmd = 1'b1;
      push_entry.slot   = done_i.cmd;
      push_entry.tag    = tag_q[done_i.cmd];
      push_entry.status = 8'(done_i.status);
      push_entry.flags  = done_i.flags;
      push_entry.detail = done_i.detail;
      push_entry.sat    = done_i.sat_count;
    end
  end

  assign send = (unsent_q != '0) && cring_room_i && (!rec_valid_q || rec_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= 1'b0;
      wr_ptr_q    <= '0;
      send_ptr_q  <= '0;
      ret_ptr_q   <= '0;
      held_q      <= '0;
      unsent_q    <= '0;
      rec_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (push) begin
        wr_ptr_q <= step(wr_ptr_q);
      end
      if (send) begin
        send_ptr_q <= step(send_ptr_q);
      end
      if (rec_done_i) begin
        ret_ptr_q <= step(ret_ptr_q);
      end
      held_q   <= held_q + CNT_W'(push) - CNT_W'(rec_done_i);
      unsent_q <= unsent_q + CNT_W'(push) - CNT_W'(send);

      if (send) begin
        rec_valid_q <= 1'b1;
      end else if (rec_ready_i) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[wr_ptr_q] <= push_entry;
    end
    if (send) begin
      rec_q.addr <= cring_addr_i;
      rec_q.record <= {
        160'd0,
        entry_q[send_ptr_q].sat,
        entry_q[send_ptr_q].detail,
        entry_q[send_ptr_q].flags,
        entry_q[send_ptr_q].status,
        entry_q[send_ptr_q].tag
      };
    end
  end

  assign rec_valid_o     = rec_valid_q;
  assign rec_o           = rec_q;
  assign rec_sent_o      = send;

  // ===========================================================================
  // Retirement
  // ===========================================================================

  assign slot_give       = rec_done_i && entry_q[ret_ptr_q].is_cmd;
  assign give_slot       = entry_q[ret_ptr_q].slot;
  assign retire_high_o   = entry_q[ret_ptr_q].high;
  assign retire_failed_o = entry_q[ret_ptr_q].status != 8'(EW_ST_OK);
  assign retire_status_o = entry_q[ret_ptr_q].status;
  assign retire_sat_o    = entry_q[ret_ptr_q].sat;
  assign retire_cmd_o    = entry_q[ret_ptr_q].is_cmd;
  assign retire_slot_o   = entry_q[ret_ptr_q].slot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (held_q < CNT_W'(DEPTH)));
  a_unsent_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unsent_q <= held_q);
  a_retire_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_done_i |-> (held_q > unsent_q));
  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_take |-> free_q[acc_slot_o]);
  a_slot_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_give |-> !free_q[give_slot]);
  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> !free_q[done_i.cmd]);
  a_rec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rec_valid_o && !rec_ready_i) |=> (rec_valid_o && $stable(
      rec_o
  )));
`endif

endmodule
