// =============================================================================
// ew_softmax_read.sv
// Token issue, exp2 pipeline and probability output
// =============================================================================

module ew_softmax_read
  import ew_pkg::*;
  import ew_softmax_pkg::*;
#(
    parameter ew_cfg_t CFG    = EW_CFG_DEFAULT,
    parameter type     prob_t = ew_prob_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Suspend point
    input ew_cut_t cut_i,
    input  logic    cut_rise_i,
    input  logic    rd_stale_i,
    output logic    runout_o,

    // Pages from the write side
    input  logic                          page_in_end_i,
    input  logic                          wsel_i,
    input  logic                          end2_live_i,
    input  logic                          end2_half_i,
    input  logic                          marker_in_i,
    input  ew_job_t                       marker_job_i,
    input  logic                          restore_due_i,
    output logic                          rsel_o,
    output logic           [EW_TOK_W-1:0] rtok_o,
    output logic           [         1:0] full_o,
    output logic           [         1:0] meta_ok_o,
    input  ew_score_row_t                 rd_score_i,
    input  logic           [ EW_ROWS-1:0] rd_vis_i,
    input  ew_page_meta_t                 rd_meta_i,
    input  ew_merge_code_t                rd_code_i,

    // Sum fills and row state room
    input  logic flush_pend_i,
    input  logic fill_req_i,
    input  logic fill_active_i,
    input  logic rs_room_i,
    output logic fill_go_o,
    output logic rs_claim_o,
    output logic issue_marker_o,

    // Tokens to the running sum
    output logic                                stage_idle_o,
    output logic                                out_real_o,
    output logic                                page_out_end_o,
    output logic                                stale_out_end_o,
    output ew_page_meta_t                       out_meta_o,
    output ew_merge_code_t                      out_code_o,
    output logic           [EW_TOK_W-1:0]       out_tok_o,
    output logic           [ EW_ROWS-1:0][31:0] p24_o,

    output logic  prob_valid_o,
    input  logic  prob_ready_i,
    output prob_t prob_o,

    // Partition merge terms, held with the last token of a partition
    output logic [EW_ROWS-1:0]                  part_seen_o,
    output logic [EW_ROWS-1:0]                  bank_seen_o,
    output logic [EW_ROWS-1:0][EW_WACC_EXP_W:0] bank_shift_o,
    output logic [EW_ROWS-1:0][EW_WACC_EXP_W:0] part_shift_o
);

  localparam int ROWS = EW_ROWS;
  localparam int TOKENS = EW_TOKENS;
  localparam int TOK_W = EW_TOK_W;
  localparam int SHIFT_W = EW_SHIFT_W;
  localparam int STAGES = 6;
  localparam int OUT = STAGES - 1;
  localparam int VSTAGES = 3;
  localparam logic [TOK_W-1:0] LAST_TOK = TOK_W'(TOKENS - 1);
  localparam int MERGE_W = EW_MERGE_W;
  localparam int SIDE_W = 2 * ROWS + 2 * ROWS * MERGE_W;

  // ===========================================================================
  // Issue and exp2 pipeline
  // ===========================================================================

  logic                                   rsel_q;
  logic           [ TOK_W-1:0]            rtok_q;
  logic           [       1:0]            full_q;
  logic           [       1:0]            meta_ok_q;
  logic                                   can_issue;
  logic                                   advance;
  logic                                   issue;
  logic                                   issue_any;
  logic                                   issue_marker;
  logic                                   issue_last;
  logic                                   discard;
  logic                                   page_leave;
  logic                                   issue_first;
  logic                                   page_hold;
  logic           [STAGES-1:0]            stage_valid_q;
  logic           [STAGES-1:0]            stage_marker_q;
  logic           [STAGES-1:0][TOK_W-1:0] stage_tok_q;
  logic           [STAGES-1:0]            stage_half_q;
  logic           [STAGES-1:0][ ROWS-1:0] stage_vis_q;
  logic           [STAGES-1:0]            stage_fp8_q;
  ew_page_meta_t                          issued_q       [2];
  ew_merge_code_t                         issued_code_q  [2];
  logic                                   fp8_busy;
  logic                                   out_valid;
  logic                                   marker_pend_q;
  logic           [       1:0]            marker_ahead_q;
  ew_job_t                                marker_job_q;
  logic                                   marker_go;
  logic           [       1:0]            fill_ahead_q;
  logic                                   fill_go;
  logic                                   stale_out_end;
  logic                                   half_busy;

  // The marker and the sum fills go between pages, and a stale page never
  // starts, which covers the cycle in which the cut arrives
  assign marker_go = marker_pend_q && (marker_ahead_q == '0);
  assign fill_go = fill_req_i && (fill_ahead_q == '0);
  assign page_hold = (rtok_q == '0) && (marker_go || flush_pend_i || fill_go || fill_active_i);

  // A page's first token writes its half's page record, which every token of
  // the half reads at stage OUT-1, so it waits while a token of the half's
  // previous page is in the stages before. Pages of one half are normally
  // apart by the other half's tokens, and a discarded page takes those away.
  always_comb begin
    half_busy = 1'b0;
    for (int s = 0; s < OUT; s++) begin
      if (stage_valid_q[s] && !stage_marker_q[s] && (stage_half_q[s] == rsel_q)) begin
        half_busy = 1'b1;
      end
    end
  end

  // A BF16 token waits while FP8 tokens are in the longer output pipeline
  assign can_issue   = full_q[rsel_q] && meta_ok_q[rsel_q] && !page_hold
                       && ((rtok_q != '0) || !job_stale(
      cut_i, rd_meta_i.job
  )) && ((rtok_q != '0) || !rd_meta_i.job.pass_last || rs_room_i) &&
      ((rtok_q != '0) || !half_busy) && (rd_meta_i.job.fp8 || !fp8_busy);
  assign advance = !out_valid || prob_ready_i;
  assign issue = can_issue && advance;
  assign issue_marker = marker_go && (rtok_q == '0) && !fp8_busy && advance;
  assign issue_any = issue || issue_marker;
  assign issue_first = issue && (rtok_q == '0);
  assign issue_last = issue && (rtok_q == LAST_TOK);

  // Stale pages stay in the buffer, because a high page emitted ahead of the
  // cut's marker can follow them, and one that has not started leaves its
  // half without issue. A stale page in the middle of its issue runs out, so
  // the tokens it summed before the cut leave the sum partway through a page.
  assign discard = full_q[rsel_q] && (rtok_q == '0) && rd_stale_i;
  assign runout_o = cut_rise_i && (rtok_q != '0) && job_stale(cut_i, issued_q[rsel_q].job);
  assign page_leave = issue_last || discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsel_q         <= 1'b0;
      rtok_q         <= '0;
      full_q         <= '0;
      meta_ok_q      <= '0;
      stage_valid_q  <= '0;
      stage_marker_q <= '0;
      marker_pend_q  <= 1'b0;
      marker_ahead_q <= '0;
      fill_ahead_q   <= '0;
    end else begin
      if (page_in_end_i) begin
        full_q[wsel_i] <= 1'b1;
      end
      if (end2_live_i) begin
        meta_ok_q[end2_half_i] <= 1'b1;
      end
      if (issue) begin
        rtok_q <= rtok_q + 1'b1;
      end
      if (page_leave) begin
        full_q[rsel_q]    <= 1'b0;
        meta_ok_q[rsel_q] <= 1'b0;
        rsel_q            <= !rsel_q;
      end
      if (advance) begin
        stage_valid_q  <= {stage_valid_q[STAGES-2:0], issue_any};
        stage_marker_q <= {stage_marker_q[STAGES-2:0], issue_marker};
      end
      if (marker_in_i) begin
        marker_pend_q  <= 1'b1;
        marker_ahead_q <= 2'(full_q[0]) + 2'(full_q[1]) - 2'(page_leave);
      end else if (page_leave && (marker_ahead_q != '0)) begin
        marker_ahead_q <= marker_ahead_q - 1'b1;
      end
      if (issue_marker) begin
        marker_pend_q <= 1'b0;
      end
      // The restore pages go in just ahead of the resume page
      if (restore_due_i) begin
        fill_ahead_q <= 2'(full_q[0]) + 2'(full_q[1]) - 2'(page_leave);
      end else if (page_leave && (fill_ahead_q != '0)) begin
        fill_ahead_q <= fill_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      stage_tok_q  <= {stage_tok_q[STAGES-2:0], issue_marker ? LAST_TOK : rtok_q};
      stage_half_q <= {stage_half_q[STAGES-2:0], rsel_q};
      stage_vis_q  <= {stage_vis_q[STAGES-2:0], issue_marker ? '0 : rd_vis_i};
      stage_fp8_q  <= {stage_fp8_q[STAGES-2:0], !issue_marker && CFG.fp8_en && rd_meta_i.job.fp8};
    end
    if (issue_first) begin
      issued_q[rsel_q] <= rd_meta_i;
    end
    // The merge terms come a cycle after the page state and are first used
    // by the last token, so they are taken at its issue
    if (issue_last) begin
      issued_code_q[rsel_q] <= rd_code_i;
    end
    if (marker_in_i) begin
      marker_job_q <= marker_job_i;
    end
  end

  // Eight exponentials per cycle
  logic [ROWS-1:0][EW_X40_W-1:0] p;
  logic [ROWS-1:0][        31:0] p24;

  for (genvar r = 0; r < ROWS; r++) begin : g_exp2
    ew_softmax_exp2 u_exp2 (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .advance_i(advance),
        .valid_i  (issue_any),
        .score_i  (rd_score_i[r]),
        .m_i      (rd_meta_i.m[r]),
        .vis_i    (!issue_marker && rd_vis_i[r]),
        .p_o      (p[r]),
        .p24_o    (p24[r])
    );
  end

  // Output fields loaded with the last exp2 stage. The marker leaves with
  // p = 0, no visible row and no rescale.
  ew_job_t                           out_job_q;
  logic    [  ROWS-1:0][SHIFT_W-1:0] out_shift_q;
  logic    [      31:0]              out_vscale_q;
  logic    [  ROWS-1:0]              out_part_seen_q;
  logic    [  ROWS-1:0]              out_bank_seen_q;
  logic    [  ROWS-1:0][MERGE_W-1:0] out_bank_shift_q;
  logic    [  ROWS-1:0][MERGE_W-1:0] out_part_shift_q;
  prob_t                             bf16_prob;
  logic    [SIDE_W-1:0]              bf16_side;
  logic    [SIDE_W-1:0]              out_side;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      out_job_q        <= issued_q[stage_half_q[OUT-1]].job;
      out_shift_q      <= issued_q[stage_half_q[OUT-1]].shift;
      out_vscale_q     <= issued_q[stage_half_q[OUT-1]].vscale;
      out_part_seen_q  <= issued_code_q[stage_half_q[OUT-1]].part_seen;
      out_bank_seen_q  <= issued_code_q[stage_half_q[OUT-1]].bank_seen;
      out_bank_shift_q <= issued_code_q[stage_half_q[OUT-1]].bank_shift;
      out_part_shift_q <= issued_code_q[stage_half_q[OUT-1]].part_shift;
      if (stage_marker_q[OUT-1]) begin
        out_job_q        <= marker_job_q;
        out_shift_q      <= '0;
        out_part_seen_q  <= '0;
        out_bank_seen_q  <= '0;
        out_bank_shift_q <= '0;
        out_part_shift_q <= '0;
      end
    end
  end

  always_comb begin
    bf16_prob         = '0;
    bf16_prob.job     = out_job_q;
    bf16_prob.tok     = stage_tok_q[OUT];
    bf16_prob.p       = p;
    bf16_prob.vis     = stage_vis_q[OUT];
    bf16_prob.rescale = out_shift_q;
  end

  // The merge terms travel with their token through the V scale stages
  assign bf16_side = {out_part_seen_q, out_bank_seen_q, out_bank_shift_q, out_part_shift_q};

  // ===========================================================================
  // FP8 V scale stages
  // ===========================================================================

  if (CFG.fp8_en) begin : g_vscale
    logic  [VSTAGES-1:0]               v_valid_q;
    prob_t [VSTAGES-1:0]               v_prob_q;
    logic  [   ROWS-1:0][EW_X40_W-1:0] pv;
    prob_t                             fp8_prob;
    logic  [VSTAGES-1:0][  SIDE_W-1:0] v_side_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        v_valid_q <= '0;
      end else if (advance) begin
        v_valid_q <= {v_valid_q[VSTAGES-2:0], stage_valid_q[OUT] && stage_fp8_q[OUT]};
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        v_prob_q <= {v_prob_q[VSTAGES-2:0], bf16_prob};
        v_side_q <= {v_side_q[VSTAGES-2:0], bf16_side};
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      ew_fp8_vscale u_vscale (
          .clk_i    (clk_i),
          .advance_i(advance),
          .p_i      (p[r]),
          .vis_i    (stage_vis_q[OUT][r]),
          .vscale_i (out_vscale_q),
          .pv_o     (pv[r])
      );
    end

    always_comb begin
      fp8_prob   = v_prob_q[VSTAGES-1];
      fp8_prob.p = pv;
    end

    assign out_valid = (stage_valid_q[OUT] && !stage_fp8_q[OUT]) || v_valid_q[VSTAGES-1];
    assign prob_o    = v_valid_q[VSTAGES-1] ? fp8_prob : bf16_prob;
    assign out_side  = v_valid_q[VSTAGES-1] ? v_side_q[VSTAGES-1] : bf16_side;
    assign fp8_busy  = ((stage_valid_q & stage_fp8_q) != '0) || (v_valid_q != '0);

`ifndef SYNTHESIS
    a_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stage_valid_q[OUT] && !stage_fp8_q[OUT] && v_valid_q[VSTAGES-1]));
`endif
  end else begin : g_no_vscale
    logic unused_vscale;
    assign unused_vscale = ^{out_vscale_q, stage_fp8_q};
    assign out_valid     = stage_valid_q[OUT];
    assign prob_o        = bf16_prob;
    assign out_side      = bf16_side;
    assign fp8_busy      = 1'b0;
  end

  assign prob_valid_o = out_valid;
  assign part_seen_o  = out_side[SIDE_W-1-:ROWS];
  assign bank_seen_o  = out_side[SIDE_W-1-ROWS-:ROWS];
  assign bank_shift_o = out_side[2*ROWS*MERGE_W-1-:ROWS*MERGE_W];
  assign part_shift_o = out_side[ROWS*MERGE_W-1:0];

  // ===========================================================================
  // Tokens to the running sum
  // ===========================================================================

  logic out_stale;
  logic out_real;
  logic page_out_end;

  // Each token is summed once, in the cycle after it enters the output stage.
  // Stale tokens and the marker are not summed.
  assign out_stale = job_stale(cut_i, issued_q[stage_half_q[OUT-1]].job);
  assign out_real = advance && stage_valid_q[OUT-1] && !stage_marker_q[OUT-1] && !out_stale;
  assign page_out_end = out_real && (stage_tok_q[OUT-1] == LAST_TOK);
  assign stale_out_end = advance && stage_valid_q[OUT-1] && !stage_marker_q[OUT-1] && out_stale
                         && (stage_tok_q[OUT-1] == LAST_TOK)
                         && issued_q[stage_half_q[OUT-1]].job.pass_last;

  // Read position and sum inputs
  assign rsel_o = rsel_q;
  assign rtok_o = rtok_q;
  assign full_o = full_q;
  assign meta_ok_o = meta_ok_q;
  assign fill_go_o = fill_go;
  assign rs_claim_o = issue_first && rd_meta_i.job.pass_last;
  assign issue_marker_o = issue_marker;
  assign stage_idle_o = (stage_valid_q == '0);
  assign out_real_o = out_real;
  assign page_out_end_o = page_out_end;
  assign stale_out_end_o = stale_out_end;
  assign out_meta_o = issued_q[stage_half_q[OUT-1]];
  assign out_code_o = issued_code_q[stage_half_q[OUT-1]];
  assign out_tok_o = stage_tok_q[OUT];
  assign p24_o = p24;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_prob_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (prob_valid_o && !prob_ready_i) |=> (prob_valid_o && $stable(
      prob_o
  )));
  a_meta_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end2_live_i |-> !meta_ok_q[end2_half_i] && full_q[end2_half_i]);
  a_one_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    marker_in_i |-> !marker_pend_q && cut_i.valid);
  a_no_live_after_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue && cut_i.valid) |-> !job_stale(
      cut_i, rd_meta_i.job
  ) || (rtok_q != '0));
  // The marker's job is read at stage OUT-1 from one register
  a_marker_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    marker_in_i |-> ((stage_valid_q[OUT-1:0] & stage_marker_q[OUT-1:0]) == '0));
  a_marker_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue && issue_marker));
  for (genvar r = 0; r < ROWS; r++) begin : g_row_asserts
    a_masked_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prob_valid_o && !prob_o.vis[r]) |-> (prob_o.p[r] == '0));
    a_sum_input :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_valid_q[OUT] && !stage_vis_q[OUT][r]) |-> (p24[r] == '0));

    // A visible score never lies above the row's running maximum
    a_below_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue && rd_vis_i[r])
      |-> (EW_M_W'($signed(
        rd_score_i[r][EW_SCORE_W-1:EW_SCORE_FRAC]
    )) < $signed(
        rd_meta_i.m[r]
    )) || ((EW_M_W'($signed(
        rd_score_i[r][EW_SCORE_W-1:EW_SCORE_FRAC]
    )) == $signed(
        rd_meta_i.m[r]
    )) && (rd_score_i[r][EW_SCORE_FRAC-1:0] == '0)));
  end
`endif

endmodule
