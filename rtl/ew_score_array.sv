// =============================================================================
// ew_score_array.sv
// Eight-row query-key dot products to 16.32 scores
// =============================================================================

module ew_score_array
  import ew_pkg::*;
#(
  parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
  parameter type     qinfo_t  = ew_qinfo_t,
  parameter type     kchunk_t = ew_kchunk_t,
  parameter type     score_t  = ew_score_t
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,

  // Suspend point, only its stale test is used
  /* verilator lint_off UNUSEDSIGNAL */
  input  ew_cut_t                                      cut_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Key chunks
  input  logic                                         key_valid_i,
  output logic                                         key_ready_o,
  input  kchunk_t                                      key_i,
  input  logic [31:0]                                  key_kscale_i,
  input  logic [31:0]                                  key_vscale_i,

  // Query store
  input  logic                                         q_valid_i,
  input  qinfo_t                                       q_info_i,
  output logic [1:0]                                   q_chunk_sel_o,
  input  logic [EW_ROWS-1:0][EW_LANES-1:0][EW_X40_W-1:0] q_chunk_i,
  input  logic [EW_ROWS-1:0][7:0]                      q_exp_i,
  input  logic [EW_ROWS-1:0]                           q_nonfinite_i,
  output logic [EW_LPAGE_W-1:0]                        mask_lpage_o,
  input  logic [EW_ROWS-1:0][EW_TOKENS-1:0]            mask_i,
  output logic                                         q_release_o,

  // Scores
  output logic                                         score_valid_o,
  input  logic                                         score_ready_i,
  output score_t                                       score_o,
  output logic [31:0]                                  score_vscale_o
);

  // Output queue entries, one per token in flight. Eight cover the seven
  // cycles from stage 0 to the queue head, so an always-ready consumer sees one
  // score per cycle. The FP8 K scale adds four cycles.
  localparam int KSTAGES  = CFG.fp8_en ? 4 : 0;
  localparam int CREDITS  = 8 + KSTAGES;
  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int LAST_TOK = EW_TOKENS - 1;

  if ((CFG.rows != EW_ROWS) || (CFG.lanes != EW_LANES) || (CFG.page_tokens != EW_TOKENS))
  begin : g_shape_check
    $error("ew_score_array: rows, lanes and page tokens are fixed by the stream types");
  end

  // Conversion shift of one row, planned from the row bound E. One LSB of the
  // sum weighs 2^(E - 298) and one LSB of the score 2^-32.
  localparam int SHIFT_W    = $clog2(EW_SUM_W);
  localparam int SUM_OFFSET = 266;
  localparam int TOP        = EW_SCORE_W - 1;
  localparam int SUM_TOP    = EW_SUM_W - 1;

  typedef struct packed {
    logic               left;
    logic               beyond;
    logic [SHIFT_W-1:0] amount;
    logic [SHIFT_W-1:0] spill;
  } plan_t;

  function automatic plan_t shift_plan(input logic [7:0] q_exp, input logic [7:0] k_exp);
    plan_t              plan;
    logic signed [10:0] shift;
    logic signed [10:0] spill;
    shift       = signed'(11'(q_exp) + 11'(k_exp)) - 11'(SUM_OFFSET);
    plan.left   = (shift >= 0);
    plan.beyond = plan.left && (shift > 11'(TOP));
    if (plan.left) begin
      plan.amount = plan.beyond ? SHIFT_W'(TOP) : SHIFT_W'(shift);
      plan.spill  = SHIFT_W'(TOP) - plan.amount;
    end else begin
      spill       = 11'(TOP) - shift;
      plan.amount = (-shift > 11'(SUM_TOP)) ? SHIFT_W'(SUM_TOP) : SHIFT_W'(-shift);
      plan.spill  = (spill > 11'(SUM_TOP)) ? SHIFT_W'(SUM_TOP) : SHIFT_W'(spill);
    end
    return plan;
  endfunction

  // ===========================================================================
  // Reset release
  // ===========================================================================

  // Holds key_ready_o low until the first cycle after reset, because the
  // input slice reports ready while its own reset is asserted.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Stage 0: input slice and query store reads
  // ===========================================================================

  typedef struct packed {
    kchunk_t     key;
    logic [31:0] kscale;
    logic [31:0] vscale;
  } key_entry_t;

  logic       slice_ready;
  logic       s0_valid;
  key_entry_t key_entry;
  key_entry_t s0_entry;
  kchunk_t    s0;
  logic       advance;

  assign key_entry = '{key: key_i, kscale: key_kscale_i, vscale: key_vscale_i};
  assign s0        = s0_entry.key;

  ew_skid #(
    .T (key_entry_t)
  ) u_key_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (key_valid_i && run_q),
    .in_ready_o  (slice_ready),
    .in_i        (key_entry),
    .out_valid_o (s0_valid),
    .out_ready_i (advance),
    .out_o       (s0_entry)
  );

  assign key_ready_o = slice_ready && run_q;

  assign q_chunk_sel_o = s0.chunk;
  assign mask_lpage_o  = s0.job.lpage;

  logic [CREDIT_W-1:0] credits_q;
  logic                q_match;
  logic                credit_ok;
  logic                s0_fp8;
  logic                fp8_busy;

  // A BF16 chunk waits while FP8 tokens are still in the longer pipeline, so
  // scores leave in order
  // A stale chunk runs without its query, which may already be released,
  // except the chunk that releases it. Its score is dropped by the softmax.
  // The closing token of a stale page can follow part of a token, so it
  // starts a fresh sum, and every stale chunk takes the largest exponent
  // bound because the query in the rows is not its own.
  logic s0_stale;
  logic s0_release;
  logic q_present;

  assign s0_stale   = job_stale(cut_i, s0.job);
  assign s0_release = s0.tok_end && (s0.tok == 4'(LAST_TOK)) && s0.job.pass_last;
  assign s0_fp8    = CFG.fp8_en && s0.job.fp8;
  assign q_present = q_valid_i && (q_info_i.cmd == s0.job.cmd) && (q_info_i.pass == s0.job.pass);
  assign q_match   = q_present || (s0_stale && !s0_release);
  assign credit_ok = !s0.tok_end || (credits_q != CREDIT_W'(CREDITS));
  assign advance   = s0_valid && q_match && credit_ok && (s0_fp8 || !fp8_busy);

  assign q_release_o = advance && s0_release;

  // ===========================================================================
  // Stage 1: key decode and query capture
  // ===========================================================================

  logic                            s1_valid_q;
  logic [31:0]                     s1_kscale_q;
  logic [31:0]                     s1_vscale_q;
  logic                            s1_first_q;
  logic                            s1_end_q;
  score_t                          s1_side_q;
  logic [7:0]                      s1_kexp_q;
  logic [EW_ROWS-1:0][7:0]         s1_qexp_q;
  logic [EW_ROWS-1:0]              s1_live_q;
  ew_chunk_t                       s1_key_q;

  score_t                          side0;
  logic [EW_ROWS-1:0]              vis0;
  logic [EW_ROWS-1:0]              rows0;

  // Token sideband, with the query's error folded into an error-free job
  always_comb begin
    for (int row = 0; row < EW_ROWS; row++) begin
      rows0[row] = (4'(row) < q_info_i.rows);
      vis0[row]  = mask_i[row][s0.tok] && !s0.nodata && rows0[row];
    end
    side0           = '0;
    side0.job       = s0.job;
    side0.tok       = s0.tok;
    side0.vis       = vis0;
    side0.nonfinite = q_nonfinite_i & rows0;
    if ((s0.job.err == EW_ST_OK) && (q_info_i.err != EW_ST_OK)) begin
      side0.job.err        = q_info_i.err;
      side0.job.err_detail = q_info_i.err_detail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= advance;
    end
  end

  // A stale token's last chunk starts a new sum, because the closing token of
  // a stale page may follow part of a token or arrive alone
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_kscale_q <= s0_entry.kscale;
      s1_vscale_q <= s0_entry.vscale;
      s1_first_q <= (s0.chunk == 2'd0) || (s0_stale && s0.tok_end);
      s1_end_q   <= s0.tok_end;
      s1_side_q  <= side0;
      s1_kexp_q  <= s0.kexp;
      s1_qexp_q  <= s0_stale ? '1 : q_exp_i;
      s1_live_q  <= rows0;
      s1_key_q   <= s0.data;
    end
  end

  logic [EW_LANES-1:0][7:0] key_sig1;
  logic [EW_LANES-1:0][7:0] key_shift1;
  logic [EW_LANES-1:0]      key_sign1;
  logic                     key_nonfinite1;
  plan_t [EW_ROWS-1:0]      plan1;

  always_comb begin
    key_nonfinite1 = 1'b0;
    for (int lane = 0; lane < EW_LANES; lane++) begin
      logic [7:0] k_exp;
      k_exp            = s1_key_q[lane][14:7];
      key_sig1[lane]   = (k_exp != 8'd0) ? {1'b1, s1_key_q[lane][6:0]} : 8'd0;
      key_shift1[lane] = s1_kexp_q - k_exp;
      key_sign1[lane]  = s1_key_q[lane][15];
      key_nonfinite1   = key_nonfinite1 | bf16_nonfinite(s1_key_q[lane]);
    end
    for (int row = 0; row < EW_ROWS; row++) begin
      plan1[row] = shift_plan(s1_qexp_q[row], s1_kexp_q);
    end
  end

  // ===========================================================================
  // Stages 2 to 4: token sideband
  // ===========================================================================

  logic                           s2_valid_q;
  logic                           s3_valid_q;
  logic                           s4_valid_q;
  logic                           s2_first_q;
  logic                           s3_first_q;
  logic                           s4_first_q;
  logic                           s2_end_q;
  logic                           s3_end_q;
  logic                           s4_end_q;
  logic                           s2_knf_q;
  logic                           s3_knf_q;
  logic                           s4_knf_q;
  score_t                         s2_side_q;
  score_t                         s3_side_q;
  score_t                         s4_side_q;
  logic [1:0][31:0]               s2_scale_q;
  logic [1:0][31:0]               s3_scale_q;
  logic [1:0][31:0]               s4_scale_q;
  plan_t [EW_ROWS-1:0]             s2_plan_q;
  plan_t [EW_ROWS-1:0]             s3_plan_q;
  plan_t [EW_ROWS-1:0]             s4_plan_q;
  logic [EW_ROWS-1:0]             s2_live_q;
  logic [EW_ROWS-1:0]             s3_live_q;
  logic [EW_ROWS-1:0]             s4_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_first_q <= s1_first_q;
      s2_end_q   <= s1_end_q;
      s2_knf_q   <= key_nonfinite1;
      s2_side_q  <= s1_side_q;
      s2_scale_q <= {s1_vscale_q, s1_kscale_q};
      s2_plan_q <= plan1;
      s2_live_q  <= s1_live_q;
    end
    if (s2_valid_q) begin
      s3_first_q <= s2_first_q;
      s3_end_q   <= s2_end_q;
      s3_knf_q   <= s2_knf_q;
      s3_side_q  <= s2_side_q;
      s3_scale_q <= s2_scale_q;
      s3_plan_q <= s2_plan_q;
      s3_live_q  <= s2_live_q;
    end
    if (s3_valid_q) begin
      s4_first_q <= s3_first_q;
      s4_end_q   <= s3_end_q;
      s4_knf_q   <= s3_knf_q;
      s4_side_q  <= s3_side_q;
      s4_scale_q <= s3_scale_q;
      s4_plan_q <= s3_plan_q;
      s4_live_q  <= s3_live_q;
    end
  end

  // ===========================================================================
  // Stage 5: token accumulation
  // ===========================================================================

  logic                    s5_valid_q;
  logic                    s5_end_q;
  logic                    s5_knf_q;
  score_t                  s5_side_q;
  logic [1:0][31:0]        s5_scale_q;
  plan_t [EW_ROWS-1:0]      s5_plan_q;
  logic [EW_ROWS-1:0]      s5_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_end_q   <= s4_end_q;
      s5_knf_q   <= s4_first_q ? s4_knf_q : (s5_knf_q | s4_knf_q);
      s5_side_q  <= s4_side_q;
      s5_scale_q <= s4_scale_q;
      s5_plan_q <= s4_plan_q;
      s5_live_q  <= s4_live_q;
    end
  end

  // ===========================================================================
  // Row datapaths
  // ===========================================================================

  logic                                 s5_emit;
  logic [EW_ROWS-1:0][EW_SUM_W-1:0]     sum6;

  assign s5_emit = s5_valid_q && s5_end_q;

  for (genvar row = 0; row < EW_ROWS; row++) begin : g_row
    ew_score_row u_row (
      .clk_i       (clk_i),
      .load_i      (advance),
      .q_chunk_i   (q_chunk_i[row]),
      .q_exp_i     (s1_qexp_q[row]),
      .key_sig_i   (key_sig1),
      .key_shift_i (key_shift1),
      .key_sign_i  (key_sign1),
      .s1_valid_i  (s1_valid_q),
      .s2_valid_i  (s2_valid_q),
      .s3_valid_i  (s3_valid_q),
      .s4_valid_i  (s4_valid_q),
      .s4_first_i  (s4_first_q),
      .s5_end_i    (s5_emit),
      .sum_o       (sum6[row])
    );
  end

  // ===========================================================================
  // Stage 6: conversion to the score format
  // ===========================================================================

  logic                    s6_valid_q;
  logic                    s6_knf_q;
  score_t                  s6_side_q;
  logic [1:0][31:0]        s6_scale_q;
  plan_t [EW_ROWS-1:0]      s6_plan_q;
  logic [EW_ROWS-1:0]      s6_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_emit) begin
      s6_knf_q   <= s5_knf_q;
      s6_side_q  <= s5_side_q;
      s6_scale_q <= s5_scale_q;
      s6_plan_q <= s5_plan_q;
      s6_live_q  <= s5_live_q;
    end
  end

  score_t                             score6;
  logic [EW_ROWS-1:0][EW_SCORE_W-1:0] converted6;

  always_comb begin
    score6       = s6_side_q;
    score6.score = converted6;
    score6.nonfinite = s6_side_q.nonfinite | ({EW_ROWS{s6_knf_q}} & s6_live_q);
  end

  for (genvar row = 0; row < EW_ROWS; row++) begin : g_convert
    ew_score_convert u_convert (
      .valid_i  (s6_valid_q),
      .left_i   (s6_plan_q[row].left),
      .beyond_i (s6_plan_q[row].beyond),
      .amount_i (s6_plan_q[row].amount),
      .spill_i  (s6_plan_q[row].spill),
      .sum_i    (sum6[row]),
      .score_o  (converted6[row])
    );
  end

  // ===========================================================================
  // FP8 K scale stages
  // ===========================================================================

  typedef struct packed {
    score_t      score;
    logic [31:0] vscale;
  } out_entry_t;

  logic        s6_fp8;
  logic        out_valid;
  out_entry_t  out_entry;

  assign s6_fp8 = CFG.fp8_en && s6_side_q.job.fp8;

  if (CFG.fp8_en) begin : g_kscale
    logic   [KSTAGES-1:0]                   k_valid_q;
    score_t [KSTAGES-1:0]                   k_side_q;
    logic   [KSTAGES-1:0][31:0]             k_vscale_q;
    logic   [EW_ROWS-1:0][EW_SCORE_W-1:0]   k1_score_q;
    logic signed [24:0]                     k1_mult_q;
    logic signed [8:0]                      k1_exp_q;
    logic                                   k1_zero_q;
    logic   [EW_ROWS-1:0][EW_SCORE_W-1:0]   scaled;
    score_t                                 k_out;
    logic                                   k_bad;

    // A nonfinite K scale makes every live row nonfinite, and the softmax
    // keeps it only for rows that see a token. The scale is decoded into k1.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        k_valid_q <= '0;
      end else begin
        k_valid_q <= {k_valid_q[KSTAGES-2:0], s6_valid_q && s6_fp8};
      end
    end

    assign k_bad = fp32_nonfinite(s6_scale_q[0]);

    always_ff @(posedge clk_i) begin
      if (s6_valid_q && s6_fp8) begin
        k1_score_q           <= converted6;
        k1_mult_q            <= s6_scale_q[0][31] ? -signed'({2'b01, s6_scale_q[0][22:0]})
                                                  : signed'({2'b01, s6_scale_q[0][22:0]});
        k1_exp_q             <= signed'({1'b0, s6_scale_q[0][30:23]}) - 9'sd150;
        k1_zero_q            <= (s6_scale_q[0][30:23] == 8'd0) || k_bad;
        k_side_q[0]          <= score6;
        k_side_q[0].nonfinite <= score6.nonfinite | ({EW_ROWS{k_bad}} & s6_live_q);
        k_vscale_q[0]        <= s6_scale_q[1];
      end
      for (int k = 1; k < KSTAGES; k++) begin
        if (k_valid_q[k-1]) begin
          k_side_q[k]   <= k_side_q[k-1];
          k_vscale_q[k] <= k_vscale_q[k-1];
        end
      end
    end

    for (genvar row = 0; row < EW_ROWS; row++) begin : g_row_scale
      ew_fp8_kscale u_kscale (
        .clk_i    (clk_i),
        .valid_i  (k_valid_q[2:0]),
        .score_i  (k1_score_q[row]),
        .mult_i   (k1_mult_q),
        .exp_i    (k1_exp_q),
        .zero_i   (k1_zero_q),
        .score_o  (scaled[row])
      );
    end

    always_comb begin
      k_out       = k_side_q[KSTAGES-1];
      k_out.score = scaled;
    end

    assign out_valid = (s6_valid_q && !s6_fp8) || k_valid_q[KSTAGES-1];
    assign out_entry = k_valid_q[KSTAGES-1] ? '{score: k_out, vscale: k_vscale_q[KSTAGES-1]}
                                            : '{score: score6, vscale: s6_scale_q[1]};
    assign fp8_busy  = (s1_valid_q && s1_side_q.job.fp8) || (s2_valid_q && s2_side_q.job.fp8)
                       || (s3_valid_q && s3_side_q.job.fp8) || (s4_valid_q && s4_side_q.job.fp8)
                       || (s5_valid_q && s5_side_q.job.fp8) || (s6_valid_q && s6_fp8)
                       || (k_valid_q != '0);

`ifndef SYNTHESIS
    a_one_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s6_valid_q && !s6_fp8 && k_valid_q[KSTAGES-1]));
`endif
  end else begin : g_no_kscale
    logic unused_kscale;
    assign unused_kscale = ^{s6_scale_q[0], s6_fp8};
    assign out_valid     = s6_valid_q;
    assign out_entry     = '{score: score6, vscale: s6_scale_q[1]};
    assign fp8_busy      = 1'b0;
  end

  // ===========================================================================
  // Output queue and credits
  // ===========================================================================

  logic                score_pop;
  out_entry_t          queue_head;

  // Read only by the assertions, so unused when they are compiled out
  /* verilator lint_off UNUSEDSIGNAL */
  logic                fifo_ready;
  logic [CREDIT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ew_fifo #(
    .T     (out_entry_t),
    .DEPTH (CREDITS)
  ) u_score_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (out_valid),
    .in_ready_o  (fifo_ready),
    .in_i        (out_entry),
    .out_valid_o (score_valid_o),
    .out_ready_i (score_ready_i),
    .out_o       (queue_head),
    .count_o     (fifo_count)
  );

  assign score_o        = queue_head.score;
  assign score_vscale_o = queue_head.vscale;

  assign score_pop = score_valid_o && score_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + CREDIT_W'(advance && s0.tok_end) - CREDIT_W'(score_pop);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [1:0]          next_chunk_q;
  logic                released_q;
  logic [EW_CMD_W-1:0]  released_cmd_q;
  logic [EW_PASS_W-1:0] released_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_chunk_q <= '0;
      released_q   <= 1'b0;
    end else begin
      if (advance) begin
        next_chunk_q <= s0.tok_end ? 2'd0 : s0.chunk + 2'd1;
      end
      released_q <= q_release_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_release_o) begin
      released_cmd_q  <= q_info_i.cmd;
      released_pass_q <= q_info_i.pass;
    end
  end

  a_reset_quiet : assert property (@(posedge clk_i)
    !run_q |-> (!key_ready_o && !score_valid_o && !q_release_o));

  a_key_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (key_valid_i && !key_ready_o) |=> (key_valid_i && $stable(key_i)));

  a_score_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (score_valid_o && !score_ready_i) |=> (score_valid_o && $stable(score_o)));

  a_rows_agree : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (advance && q_present) |-> (q_info_i.rows == s0.job.rows));

  // Every pass request is matched by one release, stale or not
  a_release_query : assert property (@(posedge clk_i) disable iff (!rst_ni)
    q_release_o |-> q_present);

  a_live_query : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (advance && !s0_stale) |-> q_present);

  // The closing token of a stale page may follow part of a token
  a_chunk_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (advance && !s0_stale) |-> (s0.chunk == next_chunk_q));

  a_chunk_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance |-> (s0.tok_end == (3'(s0.chunk) == chunks_of(s0.job.dcode) - 3'd1)));

  a_credit_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credits_q <= CREDIT_W'(CREDITS));

  a_fifo_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid |-> fifo_ready);

  a_credit_cover : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_count <= credits_q);

  // The buffer just released is never presented again as current
  a_no_older_query : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (released_q && q_valid_i) |->
      !((q_info_i.cmd == released_cmd_q) && (q_info_i.pass == released_pass_q)));

  // The token's key exponent covers every element of the chunk
  logic [7:0] key_exp_max;

  always_comb begin
    key_exp_max = '0;
    for (int lane = 0; lane < EW_LANES; lane++) begin
      if (s1_key_q[lane][14:7] > key_exp_max) key_exp_max = s1_key_q[lane][14:7];
    end
  end

  a_key_exp_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q |-> (key_exp_max <= s1_kexp_q));
`endif

endmodule
