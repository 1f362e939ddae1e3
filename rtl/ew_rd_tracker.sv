// =============================================================================
// ew_rd_tracker.sv
// Outstanding read bursts of one port, indexed by ARID
// =============================================================================

module ew_rd_tracker
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input  logic                        alloc_i,
    input  ew_trk_entry_t               alloc_entry_i,
    output logic                        free_ok_o,
    output logic          [EW_ID_W-1:0] free_idx_o,
    output logic                        normal_ok_o,
    output logic                        high_ok_o,

    // Lookup and update by RID
    input  logic          [EW_ID_W-1:0] rd_idx_i,
    output ew_trk_entry_t               rd_entry_o,
    output logic                        rd_held_o,
    input  logic                        beat_i,
    input  logic                        last_i,
    input  logic          [        1:0] resp_i,

    // Stale marking
    input logic    [EW_SLOTS-1:0]               abort_i,
    input logic    [EW_SLOTS-1:0]               abort_port_i,
    input logic    [         1:0][EW_POS_W-1:0] kill_pos_i,
    input ew_cut_t                              cut_i
);

  localparam int unsigned ENTRIES = CFG.trk_entries;
  localparam int unsigned CNT_W = EW_ID_W + 1;
  localparam int unsigned IDX_W = $clog2(ENTRIES);

  ew_trk_entry_t               entry_q       [ENTRIES];
  logic          [ENTRIES-1:0] free_q;
  logic          [ENTRIES-1:0] free_next;
  logic          [ENTRIES-1:0] alloc_hot;
  logic          [ENTRIES-1:0] release_hot;
  logic                        free_ok_q;
  logic          [EW_ID_W-1:0] free_idx_q;
  logic                        next_ok;
  logic          [EW_ID_W-1:0] next_idx;
  logic          [  CNT_W-1:0] held_normal_q;
  logic          [  CNT_W-1:0] held_high_q;
  logic          [  CNT_W-1:0] held_hoist_q;
  logic                        release_high;
  logic                        release_hoist;
  logic                        spare_ok;
  logic          [  IDX_W-1:0] rd_slot;

  // ===========================================================================
  // Free vector and next free entry
  // ===========================================================================

  always_comb begin
    for (int e = 0; e < int'(ENTRIES); e++) begin
      alloc_hot[e]   = alloc_i && (free_idx_q == EW_ID_W'(e));
      release_hot[e] = beat_i && last_i && (rd_idx_i == EW_ID_W'(e));
    end
  end

  assign free_next = (free_q & ~alloc_hot) | release_hot;

  // Lowest free entry, registered so that allocation starts from a flop
  always_comb begin
    next_ok  = 1'b0;
    next_idx = '0;
    for (int e = int'(ENTRIES) - 1; e >= 0; e--) begin
      if (free_next[e]) begin
        next_ok  = 1'b1;
        next_idx = EW_ID_W'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= '1;
      free_ok_q  <= 1'b0;
      free_idx_q <= '0;
    end else begin
      free_q     <= free_next;
      free_ok_q  <= next_ok;
      free_idx_q <= next_idx;
    end
  end

  assign free_ok_o  = free_ok_q;
  assign free_idx_o = free_idx_q;

  // ===========================================================================
  // Entries
  // ===========================================================================

  // A drop mark is never cleared before the burst's last beat, because a unit
  // of a dropped page can be handed to another page while the burst is out.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (alloc_hot[e]) begin
        entry_q[e] <= alloc_entry_i;
        entry_q[e].stale <= alloc_entry_i.stale || (alloc_entry_i.page && kill_hit(
            abort_i, abort_port_i, kill_pos_i, alloc_entry_i.cmd, alloc_entry_i.pass,
            alloc_entry_i.lpage
        ));
        entry_q[e].drop <= alloc_entry_i.drop || (alloc_entry_i.page && cut_drop(
            cut_i, alloc_entry_i.high, alloc_entry_i.cmd, alloc_entry_i.pass, alloc_entry_i.lpage
        ));
        entry_q[e].beat <= '0;
        entry_q[e].resp <= EW_RESP_OKAY;
      end else begin
        if (beat_i && !last_i && (rd_idx_i == EW_ID_W'(e))) begin
          entry_q[e].beat <= entry_q[e].beat + 2'd1;
          entry_q[e].resp <= resp_i;
        end
        if (entry_q[e].page && kill_hit(
                abort_i, abort_port_i, kill_pos_i, entry_q[e].cmd, entry_q[e].pass,
                entry_q[e].lpage
            )) begin
          entry_q[e].stale <= 1'b1;
        end
        if (entry_q[e].page && cut_drop(
                cut_i, entry_q[e].high, entry_q[e].cmd, entry_q[e].pass, entry_q[e].lpage
            )) begin
          entry_q[e].drop <= 1'b1;
        end
      end
    end
  end

  assign rd_slot    = rd_idx_i[IDX_W-1:0];
  assign rd_entry_o = entry_q[rd_slot];

  // IDs past the last entry read as free
  logic [(1 << EW_ID_W)-1:0] free_all;

  assign free_all = {{((1 << EW_ID_W) - ENTRIES) {1'b1}}, free_q};
  assign rd_held_o = !free_all[rd_idx_i];

  // ===========================================================================
  // Per-class occupancy
  // ===========================================================================

  assign release_high = rd_entry_o.high && !rd_entry_o.hoist;
  assign release_hoist = rd_entry_o.hoist;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_normal_q <= '0;
      held_high_q   <= '0;
      held_hoist_q  <= '0;
    end else begin
      held_normal_q <= held_normal_q
                       + CNT_W'(alloc_i && !alloc_entry_i.high)
                       - CNT_W'(beat_i && last_i && !release_high && !release_hoist);
      held_high_q   <= held_high_q
                       + CNT_W'(alloc_i && alloc_entry_i.high && !alloc_entry_i.hoist)
                       - CNT_W'(beat_i && last_i && release_high);
      held_hoist_q  <= held_hoist_q
                       + CNT_W'(alloc_i && alloc_entry_i.hoist)
                       - CNT_W'(beat_i && last_i && release_hoist);
    end
  end

  // Page data and client reads leave one entry for the read-ahead burst
  assign spare_ok    = (32'(held_normal_q) + 32'(held_high_q)) < (ENTRIES - 1);
  assign normal_ok_o = free_ok_q && spare_ok && (held_normal_q < CNT_W'(CFG.trk_normal));
  assign high_ok_o   = free_ok_q && spare_ok;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> free_ok_q && free_q[free_idx_q[IDX_W-1:0]]);
  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_i |-> rd_held_o);
  a_normal_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_normal_q <= CNT_W'(CFG.trk_normal));
  a_held_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(held_normal_q) + 32'(held_high_q) + 32'(held_hoist_q) == ENTRIES - $countones(
      free_q
  ));
  a_hoist_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_hoist_q <= CNT_W'(1));
  a_hoist_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(held_normal_q) + 32'(held_high_q) < ENTRIES);
  a_hoist_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i && alloc_entry_i.hoist |-> alloc_entry_i.high && !alloc_entry_i.page);
  a_size :
  assert property (@(posedge clk_i)
    ENTRIES <= (1 << EW_ID_W) && CFG.trk_normal <= ENTRIES && EW_TRK_CLIENT_W <= EW_LPAGE_W);
`endif

endmodule
