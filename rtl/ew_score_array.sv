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
  input  logic [EW_ROWS-1:0][EW_LANES-1:0][15:0]     q_chunk_i,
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
  // score per cycle.
  localparam int CREDITS  = 8;
  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int LAST_TOK = EW_TOKENS - 1;

  if ((CFG.rows != EW_ROWS) || (CFG.lanes != EW_LANES) || (CFG.page_tokens != EW_TOKENS))
  begin : g_shape_check
    $error("ew_score_array: rows, lanes and page tokens are fixed by the stream types");
  end

  // Conversion shift of one row, planned from E = Eq + Ek and the scale
  // exponent. One LSB of cs x S weighs 2^(ecs + E - 290) and one LSB of the
  // score 2^-32.
  localparam int SHIFT_W    = $clog2(EW_PROD_W);
  localparam int SHIFT_FULL = 12;
  localparam int SUM_OFFSET = 258;
  localparam int TOP        = EW_SCORE_W - 1;
  localparam int PROD_TOP   = EW_PROD_W - 1;

  typedef struct packed {
    logic               left;
    logic               beyond;
    logic [SHIFT_W-1:0] amount;
    logic [SHIFT_W-1:0] spill;
  } plan_t;

  function automatic plan_t shift_plan(input logic [8:0] bound,
                                       input logic signed [EW_CS_EXP_W-1:0] cs_exp);
    plan_t                         plan;
    logic signed [SHIFT_FULL-1:0] shift;
    logic signed [SHIFT_FULL-1:0] spill;
    shift       = SHIFT_FULL'(cs_exp) + signed'(SHIFT_FULL'(bound)) - SHIFT_FULL'(SUM_OFFSET);
    plan.left   = (shift >= 0);
    plan.beyond = plan.left && (shift > SHIFT_FULL'(TOP));
    if (plan.left) begin
      plan.amount = plan.beyond ? SHIFT_W'(TOP) : SHIFT_W'(shift);
      plan.spill  = SHIFT_W'(TOP) - plan.amount;
    end else begin
      spill       = SHIFT_FULL'(TOP) - shift;
      plan.amount = (-shift > SHIFT_FULL'(PROD_TOP)) ? SHIFT_W'(PROD_TOP) : SHIFT_W'(-shift);
      plan.spill  = (spill > SHIFT_FULL'(PROD_TOP)) ? SHIFT_W'(PROD_TOP) : SHIFT_W'(spill);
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
  assign q_present  = q_valid_i && (q_info_i.cmd == s0.job.cmd) && (q_info_i.pass == s0.job.pass);
  assign q_match    = q_present || (s0_stale && !s0_release);
  assign credit_ok  = !s0.tok_end || (credits_q != CREDIT_W'(CREDITS));
  assign advance    = s0_valid && q_match && credit_ok;

  assign q_release_o = advance && s0_release;

  // ===========================================================================
  // Stage 1: key decode and query capture
  // ===========================================================================

  logic                    s1_valid_q;
  logic [31:0]             s1_kscale_q;
  logic [31:0]             s1_vscale_q;
  logic [31:0]             s1_c_q;
  logic                    s1_fp8_q;
  logic                    s1_first_q;
  logic                    s1_end_q;
  score_t                  s1_side_q;
  logic [7:0]              s1_kexp_q;
  logic [EW_ROWS-1:0][7:0] s1_qexp_q;
  logic [EW_ROWS-1:0]      s1_live_q;
  ew_chunk_t               s1_key_q;

  score_t                  side0;
  logic [EW_ROWS-1:0]      vis0;
  logic [EW_ROWS-1:0]      rows0;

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
      s1_c_q      <= q_info_i.scale_c;
      s1_fp8_q    <= CFG.fp8_en && s0.job.fp8;
      s1_first_q  <= (s0.chunk == 2'd0) || (s0_stale && s0.tok_end);
      s1_end_q    <= s0.tok_end;
      s1_side_q   <= side0;
      s1_kexp_q   <= s0.kexp;
      s1_qexp_q   <= s0_stale ? '1 : q_exp_i;
      s1_live_q   <= rows0;
      s1_key_q    <= s0.data;
    end
  end

  logic [EW_LANES-1:0][7:0] key_sig1;
  logic [EW_LANES-1:0][7:0] key_shift1;
  logic [EW_LANES-1:0]      key_sign1;
  logic                     key_nonfinite1;
  logic [EW_ROWS-1:0][8:0]  bound1;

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
      bound1[row] = 9'(s1_qexp_q[row]) + 9'(s1_kexp_q);
    end
  end

  // ===========================================================================
  // Stages 2 and 3: token sideband and accumulation
  // ===========================================================================

  logic                    s2_valid_q;
  logic                    s3_valid_q;
  logic                    s2_first_q;
  logic                    s2_end_q;
  logic                    s3_end_q;
  logic                    s2_knf_q;
  logic                    s3_knf_q;
  score_t                  s2_side_q;
  score_t                  s3_side_q;
  logic [31:0]             s2_vscale_q;
  logic [31:0]             s3_vscale_q;
  logic [EW_ROWS-1:0][8:0] s2_bound_q;
  logic [EW_ROWS-1:0][8:0] s3_bound_q;
  logic [EW_ROWS-1:0]      s2_live_q;
  logic [EW_ROWS-1:0]      s3_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_first_q  <= s1_first_q;
      s2_end_q    <= s1_end_q;
      s2_knf_q    <= key_nonfinite1;
      s2_side_q   <= s1_side_q;
      s2_vscale_q <= s1_vscale_q;
      s2_bound_q  <= bound1;
      s2_live_q   <= s1_live_q;
    end
    if (s2_valid_q) begin
      s3_end_q    <= s2_end_q;
      s3_knf_q    <= s2_first_q ? s2_knf_q : (s3_knf_q | s2_knf_q);
      s3_side_q   <= s2_side_q;
      s3_vscale_q <= s2_vscale_q;
      s3_bound_q  <= s2_bound_q;
      s3_live_q   <= s2_live_q;
    end
  end

  // ===========================================================================
  // Combined scale
  // ===========================================================================

  logic       s3_emit;
  ew_cscale_t s4_cs;

  assign s3_emit = s3_valid_q && s3_end_q;

  ew_score_cs u_cs (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i ({s2_valid_q, s1_valid_q}),
    .load_i  (s3_emit),
    .c_i     (s1_c_q),
    .ks_i    (s1_kscale_q),
    .fp8_i   (s1_fp8_q),
    .cs_o    (s4_cs)
  );

  // ===========================================================================
  // Row datapaths
  // ===========================================================================

  logic                                   s4_valid_q;
  logic                                   s5_valid_q;
  logic [EW_ROWS-1:0][EW_SUM_W-1:0]       sum4;
  logic [EW_ROWS-1:0][EW_PROD_W-1:0]      product6;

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
      .s2_first_i  (s2_first_q),
      .s3_end_i    (s3_emit),
      .sum_o       (sum4[row])
    );

    ew_score_scale u_scale (
      .clk_i     (clk_i),
      .load_i    (s4_valid_q),
      .next_i    (s5_valid_q),
      .mult_i    (s4_cs.mult),
      .sum_i     (sum4[row]),
      .product_o (product6[row])
    );
  end

  // ===========================================================================
  // Stages 4 to 6: shift plans and the token's sideband
  // ===========================================================================

  logic                    s6_valid_q;
  logic                    s4_knf_q;
  score_t                  s4_side_q;
  score_t                  s5_side_q;
  score_t                  s6_side_q;
  logic [31:0]             s4_vscale_q;
  logic [31:0]             s5_vscale_q;
  logic [31:0]             s6_vscale_q;
  logic [EW_ROWS-1:0][8:0] s4_bound_q;
  logic [EW_ROWS-1:0]      s4_live_q;
  plan_t [EW_ROWS-1:0]     s5_plan_q;
  plan_t [EW_ROWS-1:0]     s6_plan_q;
  plan_t [EW_ROWS-1:0]     plan4;
  score_t                  side4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_emit;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  // A nonfinite key, c or K scale marks every live row, and the softmax keeps
  // the mark only for rows that see the token
  always_comb begin
    for (int row = 0; row < EW_ROWS; row++) begin
      plan4[row] = shift_plan(s4_bound_q[row], s4_cs.exp);
    end
    side4           = s4_side_q;
    side4.nonfinite = s4_side_q.nonfinite | ({EW_ROWS{s4_knf_q || s4_cs.nonfinite}} & s4_live_q);
  end

  always_ff @(posedge clk_i) begin
    if (s3_emit) begin
      s4_knf_q    <= s3_knf_q;
      s4_side_q   <= s3_side_q;
      s4_vscale_q <= s3_vscale_q;
      s4_bound_q  <= s3_bound_q;
      s4_live_q   <= s3_live_q;
    end
    if (s4_valid_q) begin
      s5_side_q   <= side4;
      s5_vscale_q <= s4_vscale_q;
      s5_plan_q   <= plan4;
    end
    if (s5_valid_q) begin
      s6_side_q   <= s5_side_q;
      s6_vscale_q <= s5_vscale_q;
      s6_plan_q   <= s5_plan_q;
    end
  end

  // ===========================================================================
  // Stage 6: conversion to the score format
  // ===========================================================================

  typedef struct packed {
    score_t      score;
    logic [31:0] vscale;
  } out_entry_t;

  score_t                             score6;
  logic [EW_ROWS-1:0][EW_SCORE_W-1:0] converted6;
  logic                               out_valid;
  out_entry_t                         out_entry;

  for (genvar row = 0; row < EW_ROWS; row++) begin : g_convert
    ew_score_convert u_convert (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (s6_valid_q),
      .left_i    (s6_plan_q[row].left),
      .beyond_i  (s6_plan_q[row].beyond),
      .amount_i  (s6_plan_q[row].amount),
      .spill_i   (s6_plan_q[row].spill),
      .product_i (product6[row]),
      .score_o   (converted6[row])
    );
  end

  always_comb begin
    score6       = s6_side_q;
    score6.score = converted6;
  end

  assign out_valid = s6_valid_q;
  assign out_entry = '{score: score6, vscale: s6_vscale_q};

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
