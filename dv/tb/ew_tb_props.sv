// =============================================================================
// ew_tb_props.sv
// Acceptance properties, bound into the engine top
// =============================================================================

module ew_tb_props
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t     CFG        = EW_CFG_DEFAULT,
    parameter int unsigned LAND_DEPTH = 16
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk_i,
    input logic rst_ni,

    // Acceptance and slots
    input logic                acc_valid_i,
    input logic                acc_ok_i,
    input logic                acc_high_i,
    input logic [EW_CMD_W-1:0] acc_slot_i,
    input logic                cmd_valid_i,
    input logic                cmd_ready_i,
    input ew_cmd_t             cmd_i,
    input logic                done_valid_i,
    input logic                done_ready_i,
    input ew_done_t            done_i,
    input logic                rec_done_i,
    input logic                slot_free_i,
    input logic [EW_CMD_W-1:0] free_slot_i,
    input logic                retire_high_i,

    // Write path, per slot
    input logic [(1<<EW_CMD_W)-1:0] wr_busy_i,
    input logic [(1<<EW_CMD_W)-1:0] wr_app_pend_i,

    // Page consumption
    input logic                     page_done_i,
    input ew_job_t                  page_done_job_i,
    input logic [(1<<EW_CMD_W)-1:0] abort_i,

    // Read ports
    input logic [1:0]               arvalid_i,
    input logic [1:0]               arready_i,
    input logic [1:0][ EW_ID_W-1:0] arid_i,
    input logic [1:0][         7:0] arlen_i,
    input logic [1:0]               rvalid_i,
    input logic [1:0]               rready_i,
    input logic [1:0][ EW_ID_W-1:0] rid_i,
    input logic [1:0]               rlast_i,
    input logic [1:0]               ar_page_i,
    input logic [1:0]               ar_key_i,
    input logic [1:0][EW_CMD_W-1:0] ar_cmd_i,

    // Tracker entry of each R beat, and landing
    input ew_cut_t                        cut_i,
    input ew_trk_entry_t [           1:0] entry_i,
    input logic          [           1:0] entry_stale_i,
    input logic                           replay_valid_i,
    input logic                           replay_stale_i,
    input logic                           replay_end_i,
    input logic          [           1:0] stage_wr_valid_i,
    input logic          [           1:0] stage_done_valid_i,
    input ew_stage_done_t[           1:0] stage_done_i,
    input logic          [           1:0] hoist_beat_i,
    input logic          [EW_CLIENTS-1:0][1:0] cl_rsp_valid_i,

    // Counters
    input logic [1:0][7:0] trk_normal_i,
    input logic [1:0][7:0] trk_high_i,
    input logic [1:0][7:0] trk_hoist_i,
    input logic [1:0][7:0] stage_free_i,
    input logic [1:0][7:0] plan_free_i,
    input logic [7:0]      cpl_held_i,
    input logic [7:0]      cpl_unsent_i,
    input logic [1:0][7:0] desc_credit_i,
    input logic [7:0]      susp_used_i,
    input logic [7:0]      wr_order_i,
    input logic [7:0]      wr_b_count_i,
    input logic [7:0]      wr_out_sum_i,
    input logic [7:0]      app_held_i,
    input logic [7:0]      app_land_i,
    input logic [7:0]      score_credit_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned IDS = 1 << EW_ID_W;
  localparam int unsigned STAGE_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam int unsigned SCORE_CREDITS = 8;
  localparam int unsigned WR_B_DEPTH = 32;
  localparam int unsigned HIGH_BOUND = 96;

  // ===========================================================================
  // 1. Every accepted command completes exactly once
  // ===========================================================================

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_QUEUED,
    SLOT_RUN,
    SLOT_DONE
  } slot_e;

  slot_e [SLOTS-1:0] slot_q;
  logic              slot_take;
  logic              invalid_take;
  logic              cmd_take;
  logic              done_take;
  logic              invalid_free;
  logic [      7:0]  invalid_owed_q;
  logic [      7:0]  slots_used;

  assign slot_take    = acc_valid_i && acc_ok_i;
  assign invalid_take = acc_valid_i && !acc_ok_i;
  assign cmd_take     = cmd_valid_i && cmd_ready_i;
  assign done_take    = done_valid_i && done_ready_i;
  assign invalid_free = rec_done_i && !slot_free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= {SLOTS{SLOT_IDLE}};
      invalid_owed_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_take && (acc_slot_i == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_QUEUED;
        end else if (cmd_take && (cmd_i.slot == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_RUN;
        end else if (done_take && (done_i.cmd == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_DONE;
        end else if (slot_free_i && (free_slot_i == EW_CMD_W'(s))) begin
          slot_q[s] <= SLOT_IDLE;
        end
      end
      invalid_owed_q <= invalid_owed_q + 8'(invalid_take) - 8'(invalid_free);
    end
  end

  always_comb begin
    slots_used = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slots_used = slots_used + 8'(slot_q[s] != SLOT_IDLE);
    end
  end

  // ===========================================================================
  // 2. Each page consumed once per pass, in block-table order
  // ===========================================================================

  logic [SLOTS-1:0]                 seen_q;
  logic [SLOTS-1:0][ EW_PASS_W-1:0] seen_pass_q;
  logic [SLOTS-1:0][EW_LPAGE_W-1:0] seen_page_q;
  logic [SLOTS-1:0]                 seen_last_q;
  logic                             page_take;
  logic                             page_next;
  logic [SLOTS-1:0]                 aborted_q;
  // verilator lint_off UNUSEDSIGNAL
  ew_job_t                          page_job;
  // verilator lint_on UNUSEDSIGNAL

  assign page_job  = page_done_job_i;
  assign page_take = page_done_i && !page_job.susp;

  // Within a pass a page follows the one consumed before it, across
  // partitions and across a suspend and its resume. A pass starts only after
  // the last page of the pass before.
  always_comb begin
    page_next = 1'b1;
    if (page_take && seen_q[page_job.cmd]) begin
      if (page_job.pass == seen_pass_q[page_job.cmd]) begin
        page_next = !seen_last_q[page_job.cmd]
                    && (page_job.lpage == seen_page_q[page_job.cmd] + EW_LPAGE_W'(1));
      end else begin
        page_next = seen_last_q[page_job.cmd]
                    && (page_job.pass == seen_pass_q[page_job.cmd] + EW_PASS_W'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      if (page_take) begin
        seen_q[page_job.cmd] <= !page_job.cmd_last;
      end
      if (slot_take) begin
        seen_q[acc_slot_i] <= 1'b0;
      end
    end
  end

  // A command aborted by its query, scale or append read can end early with a
  // job that carries no error of its own, so the abort itself is remembered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (abort_i[s]) begin
          aborted_q[s] <= 1'b1;
        end else if (slot_take && (acc_slot_i == EW_CMD_W'(s))) begin
          aborted_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_take) begin
      seen_pass_q[page_job.cmd] <= page_job.pass;
      seen_page_q[page_job.cmd] <= page_job.lpage;
      seen_last_q[page_job.cmd] <= page_job.pass_last;
    end
  end

  // ===========================================================================
  // 3. Read tracking loses and duplicates no beat
  // ===========================================================================

  // Reference of every outstanding ARID, taken at the AR handshake
  logic [1:0][IDS-1:0]       out_q;
  logic [1:0][IDS-1:0]       page_kind_q;
  logic [1:0][IDS-1:0][1:0]  len_q;
  logic [1:0][IDS-1:0][1:0]  count_q;
  logic [1:0]                ar_take;
  logic [1:0]                beat;
  logic [1:0]                beat_client;
  logic                      beat_hoist;
  logic [1:0]                beat_keep;
  logic [1:0]                beat_done;
  logic [1:0]                expect_client_q;
  logic                      expect_hoist_q;
  logic [1:0]                expect_wr_q;
  logic [1:0]                expect_done_q;
  logic [1:0]                expect_stale_q;
  logic [1:0]                replay_beat;
  logic [1:0]                rsp_any;
  logic [1:0]                rsp_many;
  logic [1:0][7:0]           held_ids;

  assign ar_take     = arvalid_i & arready_i;
  assign beat        = rvalid_i & rready_i;
  assign replay_beat = {1'b0, replay_valid_i};
  assign beat_hoist  = beat[0] && entry_i[0].hoist;

  for (genvar p = 0; p < 2; p++) begin : g_beat
    logic drop;

    assign drop = entry_i[p].drop || cut_drop(
        cut_i, entry_i[p].high, entry_i[p].cmd, entry_i[p].pass, entry_i[p].lpage
    );
    assign beat_client[p] = beat[p] && !page_kind_q[p][rid_i[p]];
    assign beat_keep[p]   = beat[p] && entry_i[p].page && !entry_stale_i[p] && !drop;
    assign beat_done[p]   = beat[p] && entry_i[p].page && rlast_i[p] && !drop;
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rsp_any[p]  = 1'b0;
      rsp_many[p] = 1'b0;
      for (int c = 0; c < EW_CLIENTS; c++) begin
        rsp_many[p] = rsp_many[p] || (rsp_any[p] && cl_rsp_valid_i[c][p]);
        rsp_any[p]  = rsp_any[p] || cl_rsp_valid_i[c][p];
      end
      held_ids[p] = 8'($countones(out_q[p])) + 8'(arvalid_i[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q           <= '0;
      expect_client_q <= '0;
      expect_hoist_q  <= 1'b0;
      expect_wr_q     <= '0;
      expect_done_q   <= '0;
      expect_stale_q  <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (beat[p]) begin
          count_q[p][rid_i[p]] <= count_q[p][rid_i[p]] + 2'd1;
          if (rlast_i[p]) begin
            out_q[p][rid_i[p]] <= 1'b0;
          end
        end
        if (ar_take[p]) begin
          out_q[p][arid_i[p]] <= 1'b1;
          count_q[p][arid_i[p]] <= '0;
        end
      end
      expect_client_q <= beat_client;
      expect_hoist_q  <= beat_hoist;
      expect_wr_q     <= beat_keep | (replay_beat & {1'b0, !replay_stale_i});
      expect_done_q   <= beat_done | {1'b0, replay_end_i};
      expect_stale_q  <= (beat_done & entry_stale_i) | {1'b0, replay_end_i && replay_stale_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (ar_take[p]) begin
        len_q[p][arid_i[p]]       <= arlen_i[p][1:0];
        page_kind_q[p][arid_i[p]] <= ar_page_i[p];
      end
    end
  end

  // ===========================================================================
  // 4. First key read of a high command within the bound
  // ===========================================================================

  // The bound applies to a high command accepted once the previous high
  // command's first-key burst has landed and its replay window, if any, has
  // closed. The previous command is settled by a replay that ends after its
  // burst has landed, by the latest close its window may have, four cycles
  // after max(t + 2, A - 1) with t the landing and A the AR of its next key
  // burst, or by the release of its slot. Every cycle from the last R beat of
  // the latest descriptor burst counts, those with a refused AR included.
  logic                desc_end;
  logic [7:0]          desc_age_q;
  logic                high_take;
  logic                key_seen;
  logic                check_take;

  // Previous high command
  logic                prev_q;
  logic [EW_CMD_W-1:0] prev_slot_q;
  logic [1:0]          prev_keys_q;
  logic                prev_landed_q;
  logic                prev_replayed_q;
  logic [7:0]          since_land_q;
  logic [7:0]          since_next_q;
  logic                prev_key;
  logic                prev_land;
  logic                prev_settle;

  // Checked command waiting for its first key read
  logic                wait_q;
  logic [EW_CMD_W-1:0] wait_slot_q;
  logic [7:0]          wait_age_q;
  logic [7:0]          wait_refused_q;
  logic                wait_free;
  int unsigned         checked_count;
  int unsigned         waived_count;

  assign high_take = slot_take && acc_high_i;

  always_comb begin
    desc_end = 1'b0;
    key_seen = 1'b0;
    prev_key = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (beat[p] && rlast_i[p] && !page_kind_q[p][rid_i[p]] && (len_q[p][rid_i[p]] == 2'd1)) begin
        desc_end = 1'b1;
      end
      if (ar_take[p] && ar_key_i[p] && (ar_cmd_i[p] == wait_slot_q)) begin
        key_seen = 1'b1;
      end
      if (ar_take[p] && ar_key_i[p] && (ar_cmd_i[p] == prev_slot_q)) begin
        prev_key = 1'b1;
      end
    end
  end

  assign prev_land = beat_hoist && rlast_i[0] && (entry_i[0].cmd == prev_slot_q);
  assign prev_settle = !prev_q
                       || (prev_replayed_q && rready_i[0])
                       || (prev_landed_q && (since_land_q >= 8'd6) && (prev_keys_q == 2'd2)
                           && (since_next_q >= 8'd3))
                       || (slot_free_i && (free_slot_i == prev_slot_q));
  assign check_take = high_take && prev_settle;
  assign wait_free = slot_free_i && (free_slot_i == wait_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_age_q      <= '1;
      prev_q          <= 1'b0;
      prev_keys_q     <= '0;
      prev_landed_q   <= 1'b0;
      prev_replayed_q <= 1'b0;
      since_land_q    <= '0;
      since_next_q    <= '0;
      wait_q          <= 1'b0;
      wait_age_q      <= '0;
      wait_refused_q  <= '0;
    end else begin
      desc_age_q <= desc_end ? '0 : desc_age_q + 8'(desc_age_q != '1);

      // Previous high command
      if (high_take) begin
        prev_q          <= 1'b1;
        prev_keys_q     <= '0;
        prev_landed_q   <= 1'b0;
        prev_replayed_q <= 1'b0;
      end else if (prev_q && prev_settle) begin
        prev_q <= 1'b0;
      end else if (prev_q) begin
        if (prev_key && (prev_keys_q != 2'd2)) prev_keys_q <= prev_keys_q + 2'd1;
        if (prev_land) prev_landed_q <= 1'b1;
        if (prev_landed_q && replay_end_i) prev_replayed_q <= 1'b1;
      end
      since_land_q <= prev_land ? '0 : since_land_q + 8'(since_land_q != '1);
      since_next_q <= (prev_key && (prev_keys_q == 2'd1)) ? '0
                      : since_next_q + 8'(since_next_q != '1);

      // Waiting command
      if (check_take) begin
        wait_q         <= 1'b1;
        wait_age_q     <= desc_end ? '0 : desc_age_q + 8'(desc_age_q != '1);
        wait_refused_q <= '0;
      end else if (wait_q && (key_seen || wait_free)) begin
        wait_q <= 1'b0;
      end else if (wait_q) begin
        wait_age_q     <= wait_age_q + 8'(wait_age_q != '1);
        wait_refused_q <= wait_refused_q
                          + 8'(arvalid_i[0] && !arready_i[0] && (wait_refused_q != '1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (high_take) begin
      prev_slot_q <= acc_slot_i;
    end
    if (check_take) begin
      wait_slot_q <= acc_slot_i;
    end
  end

  // Tally for the log, so a run that waives every command shows it
  initial begin
    checked_count = 0;
    waived_count  = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && check_take) checked_count <= checked_count + 1;
    if (rst_ni && high_take && !check_take) waived_count <= waived_count + 1;
    if (rst_ni && wait_q && key_seen) begin
      $display("props: slot %0d first key read %0d cycles after its descriptor, %0d refused",
               wait_slot_q, wait_age_q + 8'd1, wait_refused_q);
    end
  end

  final begin
    $display("props: %0d high commands checked against the first-key bound, %0d not checked",
             checked_count, waived_count);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Command life
  a_cpl_accept_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_take |-> slot_q[acc_slot_i] == SLOT_IDLE);
  a_cpl_sched_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_take |-> slot_q[cmd_i.slot] == SLOT_QUEUED);
  a_cpl_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_take |-> slot_q[done_i.cmd] == SLOT_RUN);
  a_cpl_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_free_i |-> slot_q[free_slot_i] == SLOT_DONE);
  a_cpl_invalid_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    invalid_free |-> invalid_owed_q != '0);
  a_cpl_done_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_i |-> !wr_busy_i[done_i.cmd] && !wr_app_pend_i[done_i.cmd]);

  // Page order
  a_page_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_next);
  a_page_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    page_take |-> slot_q[page_job.cmd] == SLOT_RUN);
  a_page_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (page_take && page_job.cmd_first) |-> !seen_q[page_job.cmd] && (page_job.pass == '0));
  a_page_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    page_take |-> (page_job.lpage <= page_job.lpage_end)
                  && (page_job.pass_last == (page_job.lpage == page_job.lpage_end)
                      || (page_job.err != EW_ST_OK) || aborted_q[page_job.cmd]));

  // Read tracking, port 0
  a_trk0_arid_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_take[0] |-> !out_q[0][arid_i[0]]);
  a_trk0_rid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat[0] |-> out_q[0][rid_i[0]]);
  a_trk0_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat[0] |-> rlast_i[0] == (count_q[0][rid_i[0]] == len_q[0][rid_i[0]]));
  a_trk0_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat[0] |-> (entry_i[0].page || entry_i[0].hoist) == page_kind_q[0][rid_i[0]]);
  a_trk0_land :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_wr_valid_i[0] == expect_wr_q[0]) && (rsp_any[0] == expect_client_q[0])
    && !rsp_many[0] && (hoist_beat_i[0] == expect_hoist_q));
  a_trk0_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_done_valid_i[0] == expect_done_q[0]);
  a_trk0_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expect_done_q[0] |-> stage_done_i[0].stale == expect_stale_q[0]);
  a_trk0_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(replay_valid_i && beat[0]));

  // Read tracking, port 1
  a_trk1_arid_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_take[1] |-> !out_q[1][arid_i[1]]);
  a_trk1_rid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat[1] |-> out_q[1][rid_i[1]]);
  a_trk1_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat[1] |-> rlast_i[1] == (count_q[1][rid_i[1]] == len_q[1][rid_i[1]]));
  a_trk1_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat[1] |-> entry_i[1].page == page_kind_q[1][rid_i[1]]);
  a_trk1_land :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_wr_valid_i[1] == expect_wr_q[1]) && (rsp_any[1] == expect_client_q[1])
    && !rsp_many[1] && !hoist_beat_i[1]);
  a_trk1_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_done_valid_i[1] == expect_done_q[1]);
  a_trk1_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expect_done_q[1] |-> stage_done_i[1].stale == expect_stale_q[1]);

  // First key read
  a_high_first_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q |-> wait_age_q < 8'(HIGH_BOUND))
  else
    $error(
        "a_high_first_key: slot %0d waits %0d cycles after its descriptor, %0d with AR 0 refused",
        wait_slot_q,
        wait_age_q + 8'd1,
        wait_refused_q
    );

  // Counters
  a_cnt_tracker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(trk_normal_i[0]) <= CFG.trk_normal) && (32'(trk_normal_i[1]) <= CFG.trk_normal)
    && (32'(trk_normal_i[0]) + 32'(trk_high_i[0]) < CFG.trk_entries)
    && (32'(trk_normal_i[1]) + 32'(trk_high_i[1]) < CFG.trk_entries)
    && (trk_hoist_i[0] <= 8'd1) && (trk_hoist_i[1] == '0));
  a_cnt_tracker_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (trk_normal_i[0] + trk_high_i[0] + trk_hoist_i[0] == held_ids[0])
    && (trk_normal_i[1] + trk_high_i[1] + trk_hoist_i[1] == held_ids[1]));
  a_cnt_staging :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(stage_free_i[0]) <= STAGE_UNITS) && (32'(stage_free_i[1]) <= STAGE_UNITS)
    && (stage_free_i == plan_free_i));
  a_cnt_cpl_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(cpl_held_i) <= CFG.cpl_queue) && (cpl_unsent_i <= cpl_held_i));
  a_cnt_desc_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(desc_credit_i[0]) < CFG.cmd_slots)
    && (32'(desc_credit_i[0]) + 32'(desc_credit_i[1]) <= CFG.cmd_slots)
    && (desc_credit_i[0] + desc_credit_i[1] >= slots_used + invalid_owed_q));
  a_cnt_susp_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) susp_used_i <= 8'd2);
  a_cnt_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wr_order_i) <= SLOTS) && (32'(wr_b_count_i) <= WR_B_DEPTH)
    && (wr_out_sum_i <= wr_b_count_i));
  a_cnt_append_land :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(app_held_i) <= LAND_DEPTH) && (app_land_i <= app_held_i));
  a_cnt_score_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(score_credit_i) <= SCORE_CREDITS);

endmodule

// =============================================================================
// Binding
// =============================================================================

bind ew_top ew_tb_props #(
    .CFG(CFG)
) u_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .acc_valid_i       (u_cmd_proc.acc_valid),
    .acc_ok_i          (u_cmd_proc.acc_ok),
    .acc_high_i        (u_cmd_proc.acc_high),
    .acc_slot_i        (u_cmd_proc.acc_slot),
    .cmd_valid_i       (cmd_valid),
    .cmd_ready_i       (cmd_ready),
    .cmd_i             (cmd),
    .done_valid_i      (done_valid),
    .done_ready_i      (done_ready),
    .done_i            (done),
    .rec_done_i        (rec_done),
    .slot_free_i       (stat_slot_free),
    .free_slot_i       (stat_free_slot),
    .retire_high_i     (stat_retire_high),
    .wr_busy_i         ({(u_write_path.out_q[3] != '0), (u_write_path.out_q[2] != '0),
                         (u_write_path.out_q[1] != '0), (u_write_path.out_q[0] != '0)}),
    .wr_app_pend_i     (u_write_path.app_pend_q),
    .page_done_i       (page_done),
    .page_done_job_i   (page_done_job),
    .abort_i           (u_sched.abort_i | u_sched.app_abort_i),
    .arvalid_i         ({m_axi_rd1_arvalid_o, m_axi_rd0_arvalid_o}),
    .arready_i         ({m_axi_rd1_arready_i, m_axi_rd0_arready_i}),
    .arid_i            ({m_axi_rd1_arid_o, m_axi_rd0_arid_o}),
    .arlen_i           ({m_axi_rd1_arlen_o, m_axi_rd0_arlen_o}),
    .rvalid_i          ({m_axi_rd1_rvalid_i, m_axi_rd0_rvalid_i}),
    .rready_i          ({m_axi_rd1_rready_o, m_axi_rd0_rready_o}),
    .rid_i             ({m_axi_rd1_rid_i, m_axi_rd0_rid_i}),
    .rlast_i           ({m_axi_rd1_rlast_i, m_axi_rd0_rlast_i}),
    .ar_page_i         (stat_ar_page),
    .ar_key_i          (stat_ar_key),
    .ar_cmd_i          (stat_ar_cmd),
    .cut_i             (cut),
    .entry_i           ({u_kv_fetch.g_port[1].u_mgr.rd_entry, u_kv_fetch.g_port[0].u_mgr.rd_entry}),
    .entry_stale_i     ({u_kv_fetch.g_port[1].u_mgr.stale_now, u_kv_fetch.g_port[0].u_mgr.stale_now}),
    .replay_valid_i    (u_kv_fetch.replay_valid),
    .replay_stale_i    (u_kv_fetch.replay_stale),
    .replay_end_i      (u_kv_fetch.replay_end),
    .stage_wr_valid_i  (stage_wr_valid),
    .stage_done_valid_i(stage_done_valid),
    .stage_done_i      (stage_done),
    .hoist_beat_i      (u_kv_fetch.port_hoist_beat),
    .cl_rsp_valid_i    (cl_rsp_valid),
    .trk_normal_i      ({8'(u_kv_fetch.g_port[1].u_mgr.u_tracker.held_normal_q),
                         8'(u_kv_fetch.g_port[0].u_mgr.u_tracker.held_normal_q)}),
    .trk_high_i        ({8'(u_kv_fetch.g_port[1].u_mgr.u_tracker.held_high_q),
                         8'(u_kv_fetch.g_port[0].u_mgr.u_tracker.held_high_q)}),
    .trk_hoist_i       ({8'(u_kv_fetch.g_port[1].u_mgr.u_tracker.held_hoist_q),
                         8'(u_kv_fetch.g_port[0].u_mgr.u_tracker.held_hoist_q)}),
    .stage_free_i      ({8'(u_kv_fetch.stage_free_q[1]), 8'(u_kv_fetch.stage_free_q[0])}),
    .plan_free_i       ({8'(u_kv_fetch.u_plan.vfree_q), 8'(u_kv_fetch.u_plan.kfree_q)}),
    .cpl_held_i        (8'(u_cmd_proc.u_cpl.held_q)),
    .cpl_unsent_i      (8'(u_cmd_proc.u_cpl.unsent_q)),
    .desc_credit_i     ({8'(u_cmd_proc.u_fetch.credit_q[1]), 8'(u_cmd_proc.u_fetch.credit_q[0])}),
    .susp_used_i       (8'($countones(u_susp_store.used_q))),
    .wr_order_i        (8'(u_write_path.order_cnt_q)),
    .wr_b_count_i      (8'(u_write_path.b_count)),
    .wr_out_sum_i      (8'(u_write_path.out_q[0]) + 8'(u_write_path.out_q[1])
                        + 8'(u_write_path.out_q[2]) + 8'(u_write_path.out_q[3])),
    .app_held_i        (8'(u_append.held_q)),
    .app_land_i        (8'(u_append.u_beat.land_count_q)),
    .score_credit_i    (8'(u_score_array.credits_q))
);
