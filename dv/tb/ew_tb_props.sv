// =============================================================================
// ew_tb_props.sv
// Acceptance properties bound into the top level
// =============================================================================

module ew_tb_props
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Command slots
    input logic                cmd_valid_i,
    input logic                cmd_ready_i,
    input logic [EW_CMD_W-1:0] cmd_slot_i,
    input logic                done_valid_i,
    input logic                done_ready_i,
    input logic [EW_CMD_W-1:0] done_slot_i,
    input logic                accept_high_i,
    input logic [EW_CMD_W-1:0] accept_slot_i,
    input logic                slot_free_i,
    input logic [EW_CMD_W-1:0] free_slot_i,
    input logic                retire_high_i,

    // Write path, per slot
    input logic [(1<<EW_CMD_W)-1:0] wr_out_busy_i,
    input logic [(1<<EW_CMD_W)-1:0] wr_app_pend_i,

    // Page consumption
    input logic                  page_done_i,
    input logic [  EW_CMD_W-1:0] page_cmd_i,
    input logic [ EW_PASS_W-1:0] page_pass_i,
    input logic [EW_LPAGE_W-1:0] page_lpage_i,
    input logic [EW_LPAGE_W-1:0] page_lpage_end_i,
    input logic                  page_susp_i,
    input logic                  page_cmd_first_i,
    input logic                  page_pass_last_i,
    input logic                  page_cmd_last_i,

    // Read ports and landing
    input logic [1:0]                 arvalid_i,
    input logic [1:0]                 arready_i,
    input logic [1:0]                 ar_key_i,
    input logic [1:0][EW_CMD_W-1:0]   ar_cmd_i,
    input logic [1:0]                 rvalid_i,
    input logic [1:0]                 rready_i,
    input logic [1:0]                 entry_page_i,
    input logic [1:0]                 entry_hoist_i,
    input logic [1:0]                 entry_discard_i,
    input logic [1:0]                 replay_i,
    input logic [1:0]                 replay_stale_i,
    input logic [1:0]                 stage_wr_valid_i,
    input logic [1:0]                 hoist_beat_i,
    input logic [EW_CLIENTS-1:0][1:0] cl_rsp_valid_i,

    // Counters
    input logic [1:0][EW_ID_W:0] trk_normal_i,
    input logic [1:0][EW_ID_W:0] trk_high_i,
    input logic [1:0][EW_ID_W:0] trk_hoist_i,
    input logic [1:0][      7:0] stage_free_i,
    input logic [1:0][      7:0] plan_free_i,
    input logic [      7:0]      cpl_held_i,
    input logic [      7:0]      cpl_unsent_i,
    input logic [1:0][      7:0] desc_credit_i,
    input logic [      3:0]      susp_used_i,
    input logic [      7:0]      wr_order_i,
    input logic [      7:0]      app_held_i,
    input logic [      7:0]      app_land_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned STAGE_UNITS = CFG.stage_bytes / 256;
  localparam int unsigned HIGH_BOUND = 96;

  // ===========================================================================
  // 1. Every accepted command completes exactly once
  // ===========================================================================

  // Slot life: idle, with the scheduler, done, then free again
  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_RUN,
    SLOT_DONE
  } slot_e;

  slot_e [SLOTS-1:0] slot_q;
  logic              cmd_take;
  logic              done_take;

  assign cmd_take  = cmd_valid_i && cmd_ready_i;
  assign done_take = done_valid_i && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= {SLOTS{SLOT_IDLE}};
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (cmd_take && (cmd_slot_i == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_RUN;
        end else if (done_take && (done_slot_i == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_DONE;
        end else if (slot_free_i && (free_slot_i == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_IDLE;
        end
      end
    end
  end

  a_cmd_slot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_take |-> slot_q[cmd_slot_i] == SLOT_IDLE);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_take |-> slot_q[done_slot_i] == SLOT_RUN);
  a_free_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_free_i |-> slot_q[free_slot_i] == SLOT_DONE);
  a_done_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_i |-> !wr_out_busy_i[done_slot_i] && !wr_app_pend_i[done_slot_i]);

  // ===========================================================================
  // 2. Pages consumed once per pass, in block-table order
  // ===========================================================================

  logic [SLOTS-1:0]                 seen_q;
  logic [SLOTS-1:0][EW_PASS_W-1:0]  seen_pass_q;
  logic [SLOTS-1:0][EW_LPAGE_W-1:0] seen_page_q;
  logic [SLOTS-1:0]                 seen_last_q;
  logic                             page_take;
  logic                             page_next;

  assign page_take = page_done_i && !page_susp_i;

  // A new pass starts after the last page of the previous one. Within a pass
  // the next page follows the last one consumed, across partitions and
  // across a suspend and its resume.
  always_comb begin
    page_next = 1'b1;
    if (page_take && !page_cmd_first_i && seen_q[page_cmd_i]) begin
      if (page_pass_i == seen_pass_q[page_cmd_i]) begin
        page_next = page_lpage_i == seen_page_q[page_cmd_i] + EW_LPAGE_W'(1);
      end else begin
        page_next = seen_last_q[page_cmd_i] && (page_pass_i == seen_pass_q[page_cmd_i] + EW_PASS_W'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      if (page_take) begin
        seen_q[page_cmd_i] <= !page_cmd_last_i;
      end
      if (slot_free_i) begin
        seen_q[free_slot_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_take) begin
      seen_pass_q[page_cmd_i] <= page_pass_i;
      seen_page_q[page_cmd_i] <= page_lpage_i;
      seen_last_q[page_cmd_i] <= page_pass_last_i;
    end
  end

  a_page_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_next);
  a_page_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    page_take |-> page_lpage_i <= page_lpage_end_i);

  // ===========================================================================
  // 3. Read tracking loses and duplicates no beat
  // ===========================================================================

  logic [1:0] beat;
  logic [1:0] beat_q;
  logic [1:0] keep_q;
  logic [1:0] client_q;
  logic [1:0] hoist_q;
  logic [1:0] replay_q;
  logic [1:0] rsp_any;
  logic [1:0] rsp_one;

  assign beat = rvalid_i & rready_i;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rsp_any[p] = 1'b0;
      rsp_one[p] = 1'b1;
      for (int c = 0; c < EW_CLIENTS; c++) begin
        if (cl_rsp_valid_i[c][p]) begin
          rsp_one[p] = !rsp_any[p];
          rsp_any[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= '0;
      keep_q   <= '0;
      client_q <= '0;
      hoist_q  <= '0;
      replay_q <= '0;
    end else begin
      beat_q   <= beat;
      keep_q   <= beat & entry_page_i & ~entry_discard_i;
      client_q <= beat & ~entry_page_i & ~entry_hoist_i;
      hoist_q  <= beat & entry_hoist_i;
      replay_q <= replay_i & ~replay_stale_i;
    end
  end

  // Each beat lands at exactly one place, or nowhere when its burst is stale
  // or cut off. A replay of the first-key buffer uses cycles without a beat.
  a_beat_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_wr_valid_i == (keep_q | replay_q));
  a_beat_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_any == client_q) && (rsp_one == 2'b11));
  a_beat_hoist :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hoist_beat_i == hoist_q);
  a_replay_no_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (replay_q & beat_q) == '0);

  // ===========================================================================
  // 4. First key read of a high command within the bound
  // ===========================================================================

  // The bound holds for a high command with no other high command accepted
  // and not yet retired, and without AR backpressure while it waits.
  logic [3:0]          high_live_q;
  logic                wait_q;
  logic                waive_q;
  logic [EW_CMD_W-1:0] wait_slot_q;
  logic [7:0]          wait_age_q;
  logic                key_seen;

  always_comb begin
    key_seen = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (arvalid_i[p] && arready_i[p] && ar_key_i[p] && (ar_cmd_i[p] == wait_slot_q)) begin
        key_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_live_q <= '0;
      wait_q      <= 1'b0;
      waive_q     <= 1'b0;
      wait_age_q  <= '0;
    end else begin
      high_live_q <= high_live_q + 4'(accept_high_i) - 4'(slot_free_i && retire_high_i);
      if (accept_high_i) begin
        wait_q     <= 1'b1;
        waive_q    <= high_live_q != '0;
        wait_age_q <= '0;
      end else if (wait_q && key_seen) begin
        wait_q <= 1'b0;
      end else if (wait_q) begin
        wait_age_q <= wait_age_q + 8'(wait_age_q != '1);
        if ((arvalid_i & ~arready_i) != '0) begin
          waive_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_high_i) begin
      wait_slot_q <= accept_slot_i;
    end
  end

  a_high_first_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wait_q && !waive_q) |-> wait_age_q < 8'(HIGH_BOUND));

  // ===========================================================================
  // 5. Credit and slot counters within their range
  // ===========================================================================

  a_trk_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(trk_normal_i[0]) <= CFG.trk_normal) && (32'(trk_normal_i[1]) <= CFG.trk_normal) &&
    (32'(trk_normal_i[0]) + 32'(trk_high_i[0]) < CFG.trk_entries) &&
    (32'(trk_normal_i[1]) + 32'(trk_high_i[1]) < CFG.trk_entries) &&
    (trk_hoist_i[0] <= (EW_ID_W + 1)'(1)) && (trk_hoist_i[1] == '0));
  a_stage_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(stage_free_i[0]) <= STAGE_UNITS) && (32'(stage_free_i[1]) <= STAGE_UNITS) &&
    (32'(plan_free_i[0]) <= STAGE_UNITS) && (32'(plan_free_i[1]) <= STAGE_UNITS));
  a_cpl_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(cpl_held_i) <= CFG.cpl_queue) && (cpl_unsent_i <= cpl_held_i) &&
    (32'(desc_credit_i[0]) + 32'(desc_credit_i[1]) <= CFG.cmd_slots));
  a_susp_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($countones(susp_used_i) <= 2) && (32'(wr_order_i) <= SLOTS));
  a_append_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_land_i <= app_held_i);

endmodule

// =============================================================================
// Binding
// =============================================================================

bind ew_top ew_tb_props #(
    .CFG(CFG)
) u_tb_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cmd_valid_i     (cmd_valid),
    .cmd_ready_i     (cmd_ready),
    .cmd_slot_i      (cmd.slot),
    .done_valid_i    (done_valid),
    .done_ready_i    (done_ready),
    .done_slot_i     (done.cmd),
    .accept_high_i   (stat_accept_high),
    .accept_slot_i   (stat_accept_slot),
    .slot_free_i     (stat_slot_free),
    .free_slot_i     (stat_free_slot),
    .retire_high_i   (stat_retire_high),
    .wr_out_busy_i   ({(u_write_path.out_q[3] != '0), (u_write_path.out_q[2] != '0),
                       (u_write_path.out_q[1] != '0), (u_write_path.out_q[0] != '0)}),
    .wr_app_pend_i   (u_write_path.app_pend_q),
    .page_done_i     (page_done),
    .page_cmd_i      (page_done_job.cmd),
    .page_pass_i     (page_done_job.pass),
    .page_lpage_i    (page_done_job.lpage),
    .page_lpage_end_i(page_done_job.lpage_end),
    .page_susp_i     (page_done_job.susp),
    .page_cmd_first_i(page_done_job.cmd_first),
    .page_pass_last_i(page_done_job.pass_last),
    .page_cmd_last_i (page_done_job.cmd_last),
    .arvalid_i       ({m_axi_rd1_arvalid_o, m_axi_rd0_arvalid_o}),
    .arready_i       ({m_axi_rd1_arready_i, m_axi_rd0_arready_i}),
    .ar_key_i        (stat_ar_key),
    .ar_cmd_i        (stat_ar_cmd),
    .rvalid_i        ({m_axi_rd1_rvalid_i, m_axi_rd0_rvalid_i}),
    .rready_i        ({m_axi_rd1_rready_o, m_axi_rd0_rready_o}),
    .entry_page_i    ({u_kv_fetch.g_port[1].u_mgr.rd_entry.page,
                       u_kv_fetch.g_port[0].u_mgr.rd_entry.page}),
    .entry_hoist_i   ({u_kv_fetch.g_port[1].u_mgr.rd_entry.hoist,
                       u_kv_fetch.g_port[0].u_mgr.rd_entry.hoist}),
    .entry_discard_i ({u_kv_fetch.g_port[1].u_mgr.stale_now || u_kv_fetch.g_port[1].u_mgr.drop_now,
                       u_kv_fetch.g_port[0].u_mgr.stale_now || u_kv_fetch.g_port[0].u_mgr.drop_now}),
    .replay_i        ({u_kv_fetch.g_port[1].u_mgr.replay_go, u_kv_fetch.g_port[0].u_mgr.replay_go}),
    .replay_stale_i  ({u_kv_fetch.g_port[1].u_mgr.replay_stale_i,
                       u_kv_fetch.g_port[0].u_mgr.replay_stale_i}),
    .stage_wr_valid_i(stage_wr_valid),
    .hoist_beat_i    (u_kv_fetch.port_hoist_beat),
    .cl_rsp_valid_i  (cl_rsp_valid),
    .trk_normal_i    ({u_kv_fetch.g_port[1].u_mgr.u_tracker.held_normal_q,
                       u_kv_fetch.g_port[0].u_mgr.u_tracker.held_normal_q}),
    .trk_high_i      ({u_kv_fetch.g_port[1].u_mgr.u_tracker.held_high_q,
                       u_kv_fetch.g_port[0].u_mgr.u_tracker.held_high_q}),
    .trk_hoist_i     ({u_kv_fetch.g_port[1].u_mgr.u_tracker.held_hoist_q,
                       u_kv_fetch.g_port[0].u_mgr.u_tracker.held_hoist_q}),
    .stage_free_i    ({8'(u_kv_fetch.stage_free_q[1]), 8'(u_kv_fetch.stage_free_q[0])}),
    .plan_free_i     ({8'(u_kv_fetch.u_plan.vfree_q), 8'(u_kv_fetch.u_plan.kfree_q)}),
    .cpl_held_i      (8'(u_cmd_proc.u_cpl.held_q)),
    .cpl_unsent_i    (8'(u_cmd_proc.u_cpl.unsent_q)),
    .desc_credit_i   ({8'(u_cmd_proc.u_fetch.credit_q[1]), 8'(u_cmd_proc.u_fetch.credit_q[0])}),
    .susp_used_i     (4'(u_susp_store.used_q)),
    .wr_order_i      (8'(u_write_path.order_cnt_q)),
    .app_held_i      (8'(u_append.held_q)),
    .app_land_i      (8'(u_append.u_beat.land_count_q))
);
