// =============================================================================
// ew_softmax_read_fv.sv
// Formal wrapper and page record properties for the softmax read side
// =============================================================================

module ew_softmax_read_fv
  import ew_pkg::*;
  import ew_softmax_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Suspend point
    input ew_cut_t cut_i,
    input logic    cut_rise_i,
    input logic    rd_stale_i,

    // Write side, free
    input logic                 page_in_end_i,
    input logic                 wsel_i,
    input logic                 end2_live_i,
    input logic                 end2_half_i,
    input logic                 marker_in_i,
    input ew_job_t              marker_job_i,
    input logic                 restore_due_i,
    input ew_score_row_t        rd_score_i,
    input logic [EW_ROWS-1:0]   rd_vis_i,
    input ew_page_meta_t        rd_meta_i,
    input ew_merge_code_t       rd_code_i,

    // Row sum and output array, free
    input logic flush_pend_i,
    input logic fill_req_i,
    input logic fill_active_i,
    input logic rs_room_i,
    input logic prob_ready_i
);

  // Stage count and record read stage of ew_softmax_read
  localparam int STAGES = 6;
  localparam int OUT = STAGES - 1;

  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) init_q <= 1'b0;

`ifdef FORMAL
  always_comb if (init_q) assume (!rst_ni);
`endif

  /* verilator lint_off PINCONNECTEMPTY */
  ew_softmax_read u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cut_i          (cut_i),
      .cut_rise_i     (cut_rise_i),
      .rd_stale_i     (rd_stale_i),
      .runout_o       (),
      .page_in_end_i  (page_in_end_i),
      .wsel_i         (wsel_i),
      .end2_live_i    (end2_live_i),
      .end2_half_i    (end2_half_i),
      .marker_in_i    (marker_in_i),
      .marker_job_i   (marker_job_i),
      .restore_due_i  (restore_due_i),
      .rsel_o         (),
      .rtok_o         (),
      .full_o         (),
      .meta_ok_o      (),
      .rd_score_i     (rd_score_i),
      .rd_vis_i       (rd_vis_i),
      .rd_meta_i      (rd_meta_i),
      .rd_code_i      (rd_code_i),
      .flush_pend_i   (flush_pend_i),
      .fill_req_i     (fill_req_i),
      .fill_active_i  (fill_active_i),
      .rs_room_i      (rs_room_i),
      .fill_go_o      (),
      .rs_claim_o     (),
      .issue_marker_o (),
      .stage_idle_o   (),
      .out_real_o     (),
      .page_out_end_o (),
      .stale_out_end_o(),
      .out_meta_o     (),
      .out_code_o     (),
      .out_tok_o      (),
      .p24_o          (),
      .prob_valid_o   (),
      .prob_ready_i   (prob_ready_i),
      .prob_o         (),
      .part_seen_o    (),
      .bank_seen_o    (),
      .bank_shift_o   (),
      .part_shift_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Page numbers, one per page start, kept per half beside the records and
  // carried through the stages with each token
  logic                   issue_first;
  logic                   issue_last;
  logic                   advance;
  logic                   rsel;
  logic [7:0]             next_page_q;
  logic [7:0]             record_page_q [2];
  logic [7:0]             code_page_q   [2];
  logic [STAGES-1:0][7:0] stage_page_q;
  logic [7:0]             issue_page;

  assign issue_first = u_dut.issue_first;
  assign issue_last  = u_dut.issue_last;
  assign advance     = u_dut.advance;
  assign rsel        = u_dut.rsel_q;
  assign issue_page  = issue_first ? next_page_q : record_page_q[rsel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_page_q <= '0;
    end else if (issue_first) begin
      next_page_q <= next_page_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_first) begin
      record_page_q[rsel] <= next_page_q;
    end
    if (issue_last) begin
      code_page_q[rsel] <= issue_page;
    end
    if (advance) begin
      stage_page_q <= {stage_page_q[STAGES-2:0], issue_page};
    end
  end

  // Token at the record read
  logic token_read;
  logic last_read;
  logic page_match;
  logic code_match;
  logic discard_close;
  logic start_after_wait;

  assign token_read = rst_ni && !init_q && u_dut.stage_valid_q[OUT-1] && !u_dut.stage_marker_q[OUT-1];
  assign last_read  = token_read && (u_dut.stage_tok_q[OUT-1] == '1);
  assign page_match = record_page_q[u_dut.stage_half_q[OUT-1]] == stage_page_q[OUT-1];
  assign code_match = code_page_q[u_dut.stage_half_q[OUT-1]] == stage_page_q[OUT-1];

  // A discard while a token of the same half's previous page is in stage 1
  assign discard_close = rst_ni && !init_q && u_dut.discard && u_dut.stage_valid_q[1]
                         && !u_dut.stage_marker_q[1] && (u_dut.stage_half_q[1] != u_dut.rsel_q);

  // A page start in a half whose previous page has a token in the output
  // stage, which only a discard allows
  assign start_after_wait = rst_ni && !init_q && issue_first && u_dut.stage_valid_q[OUT]
                            && !u_dut.stage_marker_q[OUT] && (u_dut.stage_half_q[OUT] == rsel);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (token_read) a_page_record : assert (page_match);
    if (last_read) a_code_record : assert (code_match);
  end

`ifdef COVER
  always_comb begin
    c_discard_close : cover (discard_close);
    c_start_after_wait : cover (start_after_wait);
    c_last_read : cover (last_read && advance);
  end
`endif
`else
  a_page_record :
  assert property (@(posedge clk_i) token_read |-> page_match);
  a_code_record :
  assert property (@(posedge clk_i) last_read |-> code_match);
  c_discard_close :
  cover property (@(posedge clk_i) discard_close);
  c_start_after_wait :
  cover property (@(posedge clk_i) start_after_wait);
`endif

endmodule
