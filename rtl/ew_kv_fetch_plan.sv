// =============================================================================
// ew_kv_fetch_plan.sv
// Page job intake, staging allocation and block order
// =============================================================================

module ew_kv_fetch_plan
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t CFG          = EW_CFG_DEFAULT,
    parameter type     job_t        = ew_job_t,
    parameter type     stage_page_t = ew_stage_page_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Translated jobs
    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    // Staging records and freed units
    output logic                   page_valid_o,
    input  logic                   page_ready_i,
    output stage_page_t            page_o,
    input  logic        [1:0]      free_valid_i,
    input  logic        [1:0][5:0] free_units_i,

    // Blocks to both read managers
    output logic          blk_valid_o,
    output ew_fetch_blk_t blk_o,
    input  logic          blk_ready_i,
    input  logic          blk_idle_i,

    // Page burst errors
    input logic [EW_SLOTS-1:0]               abort_i,
    input logic [EW_SLOTS-1:0][EW_POS_W-1:0] abort_pos_i,
    input logic [         1:0]               abort_resp_i,

    // Aborts from other units, for the jobs of a pass and later passes
    input logic [EW_SLOTS-1:0]                drop_i,
    input logic [EW_SLOTS-1:0][EW_PASS_W-1:0] drop_pass_i,
    input logic [EW_SLOTS-1:0][          1:0] drop_resp_i,

    // Suspend cut, and commands accepted by the scheduler
    input ew_cut_t                cut_i,
    input logic    [EW_SLOTS-1:0] accept_i,

    // First job of a high command, against the read-ahead buffer
    output logic                 first_valid_o,
    output logic [ EW_CMD_W-1:0] first_cmd_o,
    output logic [EW_ADDR_W-1:0] first_kaddr_o,
    output logic [EW_UNIT_W-1:0] first_unit_o,
    output logic                 first_need_o,
    output logic                 first_take_o,
    input  logic                 first_skip_i
);

  localparam int unsigned RING_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam int unsigned FREE_W = $clog2(RING_UNITS + 1);
  localparam logic [EW_UNIT_W-1:0] RING_MASK = EW_UNIT_W'(RING_UNITS - 1);
  localparam int unsigned REC_DEPTH = 2;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Intake register
  // ===========================================================================

  logic skid_in_ready;
  logic in_valid;
  logic in_ready;
  job_t in_job;

  assign job_ready_o = skid_in_ready && run_q;

  ew_skid #(
      .T(job_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i && run_q),
      .in_ready_o (skid_in_ready),
      .in_i       (job_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_o      (in_job)
  );

  // ===========================================================================
  // Block addresses and size
  // ===========================================================================

  logic [EW_ADDR_W-1:0] page_ofs;
  logic [          5:0] in_units;
  logic                 in_fp8;
  logic                 in_app;

  // Bytes per block are 16 x D x element size, in 256-byte units
  assign page_ofs = EW_ADDR_W'(in_job.ppage) << in_job.page_shift;
  assign in_units = in_job.fp8 ? (6'd4 << in_job.dcode) : (6'd8 << in_job.dcode);
  assign in_fp8   = CFG.fp8_en && in_job.fp8;
  assign in_app   = CFG.append_en && in_job.app_here;

  logic                 alloc_valid_q;
  job_t                 alloc_job_q;
  logic                 alloc_ok_q;
  logic [EW_ADDR_W-1:0] alloc_kaddr_q;
  logic [EW_ADDR_W-1:0] alloc_vaddr_q;
  logic [          5:0] alloc_units_q;
  logic [          5:0] alloc_skip_lo_q;
  logic [          5:0] alloc_skip_hi_q;
  logic                 alloc_skip_first;
  logic                 alloc_take;

  assign in_ready = !alloc_valid_q || alloc_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else if (in_ready) begin
      alloc_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ready && in_valid) begin
      alloc_job_q   <= in_job;
      alloc_ok_q    <= (in_job.err == EW_ST_OK) && in_job.ppage_ok;
      alloc_kaddr_q <= in_job.k_base + page_ofs;
      alloc_vaddr_q <= in_job.v_base + page_ofs;
      alloc_units_q   <= in_units;
      alloc_skip_lo_q <= app_skip_lo(in_app, in_job.app_tok, in_job.dcode, in_fp8);
      alloc_skip_hi_q <= app_skip_hi(in_app, in_job.tok_hi, in_job.dcode, in_fp8);
    end
  end

  // The key block's first burst lies in appended rows
  assign alloc_skip_first = (alloc_skip_lo_q == '0) && (alloc_skip_hi_q != '0);

  // ===========================================================================
  // Command abort state
  // ===========================================================================

  logic [EW_SLOTS-1:0]                open_q;
  logic [EW_SLOTS-1:0]                armed_q;
  logic [EW_SLOTS-1:0]                aborted_q;
  logic [EW_SLOTS-1:0][EW_PASS_W-1:0] aborted_pass_q;
  logic [EW_SLOTS-1:0][          1:0] aborted_resp_q;
  logic [EW_SLOTS-1:0]                event_valid;
  logic [EW_SLOTS-1:0][EW_PASS_W-1:0] event_pass;
  logic [EW_SLOTS-1:0][          1:0] event_resp;
  logic [EW_SLOTS-1:0]                event_take;
  logic [EW_SLOTS-1:0]                merged;
  logic [EW_SLOTS-1:0][EW_PASS_W-1:0] merged_pass;
  logic [EW_SLOTS-1:0][          1:0] merged_resp;
  logic [EW_CMD_W-1:0]                alloc_cmd;
  logic                               alloc_aborted;
  logic [         1:0]                alloc_resp;

  // A page burst error stops every later job, which lies in its pass or a
  // later one. Of two aborts the one from the earlier pass is kept.
  always_comb begin
    for (int s = 0; s < EW_SLOTS; s++) begin
      event_valid[s] = abort_i[s] || drop_i[s];
      event_pass[s]  = abort_i[s] ? '0 : drop_pass_i[s];
      event_resp[s]  = abort_i[s] ? abort_resp_i : drop_resp_i[s];
      event_take[s]  = event_valid[s] && (!aborted_q[s] || (event_pass[s] < aborted_pass_q[s]));
      merged[s]      = aborted_q[s] || event_valid[s];
      merged_pass[s] = event_take[s] ? event_pass[s] : aborted_pass_q[s];
      merged_resp[s] = event_take[s] ? event_resp[s] : aborted_resp_q[s];
    end
  end

  assign alloc_cmd     = alloc_job_q.cmd;
  assign alloc_aborted = merged[alloc_cmd] && (alloc_job_q.pass >= merged_pass[alloc_cmd]);
  assign alloc_resp    = merged_resp[alloc_cmd];

  // An abort that arrives after the command's last job was taken leaves the
  // slot clean, because the next command in that slot must issue normally.
  // A suspended task is the exception, because it emits jobs after its resume.
  // Its stale jobs and the marker leave the state alone for the same reason.
  // While its cut is held its aborts are dropped and its state is cleared,
  // because an abort just before the cut may come from a page after it.
  // Between its acceptance and its first job a command's aborts are kept,
  // because that job can wait long behind other commands' jobs.
  logic [EW_SLOTS-1:0] cut_hold;
  logic                alloc_cut;

  always_comb begin
    for (int s = 0; s < EW_SLOTS; s++) begin
      cut_hold[s] = cut_i.valid && !cut_i.cmd_last && (cut_i.cmd == EW_CMD_W'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= '0;
      armed_q        <= '0;
      aborted_q      <= '0;
      aborted_pass_q <= '0;
      aborted_resp_q <= '0;
    end else begin
      for (int s = 0; s < EW_SLOTS; s++) begin
        if (accept_i[s]) begin
          armed_q[s]   <= 1'b1;
          aborted_q[s] <= 1'b0;
        end else if (alloc_take && !alloc_cut && (alloc_cmd == EW_CMD_W'(s))) begin
          if (alloc_job_q.cmd_first) begin
            armed_q[s] <= 1'b0;
          end
          open_q[s]         <= !alloc_job_q.cmd_last;
          aborted_q[s]      <= merged[s] && !alloc_job_q.cmd_last;
          aborted_pass_q[s] <= merged_pass[s];
          aborted_resp_q[s] <= merged_resp[s];
        end else if (cut_hold[s]) begin
          aborted_q[s] <= 1'b0;
        end else if (event_take[s] && (open_q[s] || armed_q[s])) begin
          aborted_q[s]      <= 1'b1;
          aborted_pass_q[s] <= event_pass[s];
          aborted_resp_q[s] <= event_resp[s];
        end
      end
    end
  end

  // ===========================================================================
  // Staging rings
  // ===========================================================================

  logic [EW_UNIT_W-1:0] khead_q;
  logic [EW_UNIT_W-1:0] vhead_q;
  logic [   FREE_W-1:0] kfree_q;
  logic [   FREE_W-1:0] vfree_q;
  logic                 need;
  logic                 space;
  logic                 rec_ready;
  logic                 k_cand;
  logic                 k_push;

  // Jobs after the cut and the suspend marker issue no read
  assign alloc_cut = job_stale(cut_i, alloc_job_q) || alloc_job_q.susp;
  assign need      = alloc_ok_q && !alloc_aborted && !alloc_cut;
  assign space     = (kfree_q >= FREE_W'(alloc_units_q)) && (vfree_q >= FREE_W'(alloc_units_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      khead_q <= '0;
      vhead_q <= '0;
      kfree_q <= FREE_W'(RING_UNITS);
      vfree_q <= FREE_W'(RING_UNITS);
    end else begin
      if (k_push) begin
        khead_q <= (khead_q + EW_UNIT_W'(alloc_units_q)) & RING_MASK;
        vhead_q <= (vhead_q + EW_UNIT_W'(alloc_units_q)) & RING_MASK;
      end
      kfree_q <= kfree_q - (k_push ? FREE_W'(alloc_units_q) : '0)
                 + (free_valid_i[0] ? FREE_W'(free_units_i[0]) : '0);
      vfree_q <= vfree_q - (k_push ? FREE_W'(alloc_units_q) : '0)
                 + (free_valid_i[1] ? FREE_W'(free_units_i[1]) : '0);
    end
  end

  // ===========================================================================
  // Block order
  // ===========================================================================

  // A page's key block goes out when its job is taken. Its value block waits
  // in vpend until the next page's key block has gone, then moves to vdue and
  // goes next. It also goes when both managers run dry with no key block ready.
  logic          vpend_valid_q;
  ew_fetch_blk_t vpend_q;
  logic          vdue_valid_q;
  ew_fetch_blk_t vdue_q;
  ew_fetch_blk_t kblk;
  ew_fetch_blk_t vblk;
  logic          vdue_push;
  logic          vpend_push;

  always_comb begin
    kblk            = '0;
    kblk.side       = 1'b0;
    kblk.cmd        = alloc_cmd;
    kblk.high       = alloc_job_q.high;
    kblk.pass       = alloc_job_q.pass;
    kblk.lpage      = alloc_job_q.lpage;
    kblk.addr       = alloc_kaddr_q;
    kblk.unit       = khead_q;
    kblk.unit_count = alloc_units_q;
    kblk.skip_lo    = alloc_skip_lo_q;
    kblk.skip_hi    = alloc_skip_hi_q;

    vblk            = kblk;
    vblk.side       = 1'b1;
    vblk.addr       = alloc_vaddr_q;
    vblk.unit       = vhead_q;

    kblk.skip       = first_skip_i;
  end

  assign first_valid_o = alloc_valid_q && alloc_job_q.cmd_first && alloc_job_q.high;
  assign first_cmd_o   = alloc_cmd;
  assign first_kaddr_o = alloc_kaddr_q;
  assign first_unit_o  = khead_q;
  assign first_need_o  = need && !alloc_skip_first;
  assign first_take_o  = alloc_take;

  assign k_cand        = alloc_valid_q && need && space && rec_ready && !vdue_valid_q;
  assign k_push        = k_cand && blk_ready_i;
  assign vdue_push     = vdue_valid_q && blk_ready_i;
  assign vpend_push    = vpend_valid_q && !vdue_valid_q && !k_cand && blk_idle_i && blk_ready_i;
  assign alloc_take    = alloc_valid_q && rec_ready && (!need || k_push);

  always_comb begin
    blk_valid_o = 1'b0;
    blk_o       = kblk;
    if (vdue_valid_q) begin
      blk_valid_o = 1'b1;
      blk_o       = vdue_q;
    end else if (k_cand) begin
      blk_valid_o = 1'b1;
    end else if (vpend_valid_q && blk_idle_i) begin
      blk_valid_o = 1'b1;
      blk_o       = vpend_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vpend_valid_q <= 1'b0;
      vdue_valid_q  <= 1'b0;
    end else begin
      if (k_push) begin
        vpend_valid_q <= 1'b1;
        vdue_valid_q  <= vpend_valid_q;
      end else begin
        if (vdue_push) begin
          vdue_valid_q <= 1'b0;
        end
        if (vpend_push) begin
          vpend_valid_q <= 1'b0;
        end
      end
    end
  end

  // A waiting value block keeps its drop mark after the cut is cleared. An
  // abort marks it only from the failing page on, so the last value block of
  // a pass is still used when the next pass's first key block fails.
  logic vpend_cut;
  logic vdue_cut;
  logic vpend_abort;
  logic vdue_abort;

  assign vpend_cut   = cut_drop(cut_i, vpend_q.high, vpend_q.cmd, vpend_q.pass, vpend_q.lpage);
  assign vdue_cut    = cut_drop(cut_i, vdue_q.high, vdue_q.cmd, vdue_q.pass, vdue_q.lpage);
  assign vpend_abort = abort_hit(abort_i, abort_pos_i, vpend_q.cmd, vpend_q.pass, vpend_q.lpage);
  assign vdue_abort  = abort_hit(abort_i, abort_pos_i, vdue_q.cmd, vdue_q.pass, vdue_q.lpage);

  always_ff @(posedge clk_i) begin
    if (k_push) begin
      vpend_q <= vblk;
      vdue_q  <= vpend_q;
      if (vpend_abort) begin
        vdue_q.stale <= 1'b1;
      end
      if (vpend_cut) begin
        vdue_q.drop <= 1'b1;
      end
    end else begin
      if (vpend_abort) begin
        vpend_q.stale <= 1'b1;
      end
      if (vdue_abort) begin
        vdue_q.stale <= 1'b1;
      end
      if (vpend_cut) begin
        vpend_q.drop <= 1'b1;
      end
      if (vdue_cut) begin
        vdue_q.drop <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Staging page records
  // ===========================================================================

  stage_page_t                           rec;
  logic        [$clog2(REC_DEPTH+1)-1:0] rec_count;

  always_comb begin
    rec            = '0;
    rec.job        = alloc_job_q;
    rec.k_unit     = khead_q;
    rec.v_unit     = vhead_q;
    rec.unit_count = need ? alloc_units_q : '0;
    if ((alloc_job_q.err == EW_ST_OK) && alloc_aborted) begin
      rec.job.err        = EW_ST_RDERR;
      rec.job.err_detail = 32'(alloc_resp);
    end
  end

  ew_fifo #(
      .T    (stage_page_t),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alloc_take),
      .in_ready_o (rec_ready),
      .in_i       (rec),
      .out_valid_o(page_valid_o),
      .out_ready_i(page_ready_i),
      .out_o      (page_o),
      .count_o    (rec_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rec_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rec_count) <= REC_DEPTH);
  a_kfree_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kfree_q <= FREE_W'(RING_UNITS));
  a_vfree_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vfree_q <= FREE_W'(RING_UNITS));
  a_one_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {k_push, vdue_push, vpend_push}
  ));
  a_vdue_has_vpend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vdue_valid_q |-> vpend_valid_q);
  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (job_valid_i && !job_ready_o) |=> job_valid_i && $stable(
      job_i
  ));
  a_first_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_take && alloc_job_q.cmd_first) |-> !open_q[alloc_cmd]);
  a_skip_high_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (k_cand && first_skip_i) |-> first_valid_o && need);
  a_no_cut_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) k_push |-> !alloc_cut);
  a_ring_pow2 :
  assert property (@(posedge clk_i)
    ((RING_UNITS & (RING_UNITS - 1)) == 0) && (RING_UNITS <= (1 << EW_UNIT_W)));
`endif

endmodule
