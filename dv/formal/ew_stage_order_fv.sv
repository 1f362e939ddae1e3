// =============================================================================
// ew_stage_order_fv.sv
// Formal wrapper for staging delivery and free order
// =============================================================================

module ew_stage_order_fv
  import ew_pkg::*;
  import ew_kv_fetch_pkg::app_skip_lo;
  import ew_kv_fetch_pkg::app_skip_hi;
#(
    // Small sizes with the FP8 path and the append store
    parameter ew_cfg_t CFG = '{
        rows: 8,
        lanes: 64,
        page_tokens: 16,
        cmd_slots: 2,
        desc_queue: 2,
        trk_entries: 8,
        trk_normal: 6,
        stage_bytes: 8192,
        bt_lines: 2,
        susp_slots: 3,
        job_depth: 2,
        cpl_queue: 2,
        fp8_en: 1'b1,
        append_en: 1'b1,
        tree_en: 1'b0
    },
    parameter bit SIDE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Record written at the write pointer
    input logic                 push_i,
    input logic                 push_read_i,
    input logic [          1:0] push_dcode_i,
    input logic                 push_fp8_i,
    input logic                 push_err_ok_i,
    input logic                 push_high_i,
    input logic [          3:0] push_tok_hi_i,
    input logic                 push_app_here_i,
    input logic [          3:0] push_app_tok_i,
    input logic [          2:0] push_app_row_i,
    input logic [          3:0] stale_i,

    // Record state that may change while it waits
    input logic       hold_i,
    input logic       bad_i,
    input logic [1:0] resp_i,
    input logic       app_ready_i,
    input logic       app_fail_i,

    input logic           [1:0] wr_valid_i,
    input ew_stage_wr_t   [1:0] wr_i,
    input logic           [1:0] done_valid_i,
    input ew_stage_done_t [1:0] done_i,
    input logic                 app_wr_valid_i,
    input ew_app_wr_t           app_wr_i,
    input logic                 app_claim_valid_i,
    input logic                 app_claim_high_i,

    input logic out_ready_i
);

  localparam int unsigned UNITS = CFG.stage_bytes / 256;
  localparam int unsigned UNIT_W = $clog2(UNITS);
  localparam int unsigned DEPTH = 4;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned HELD_W = UNIT_W + 2;

  typedef struct packed {
    logic [UNIT_W-1:0] unit;
    logic [5:0]        units;
    logic [1:0]        dcode;
    logic              fp8;
    logic              err_ok;
    logic              high;
    logic [3:0]        tok_hi;
    logic              app_here;
    logic [3:0]        app_tok;
    logic [2:0]        app_row;
  } rec_t;

  // ===========================================================================
  // Records
  // ===========================================================================

  logic [PTR_W-1:0]              wr_ptr_q;
  logic [PTR_W-1:0]              issue_ptr;
  logic [PTR_W-1:0]              retire_ptr;
  logic [PTR_W-1:0]              retire_next;
  rec_t [DEPTH-1:0]              rec_q;
  logic [DEPTH-1:0]              stale_q;
  logic [UNIT_W-1:0]             head_q;
  logic [HELD_W-1:0]             held_q;
  logic                          free_valid;
  logic [5:0]                    free_units;
  logic [PTR_W-1:0]              count;
  rec_t                          push_rec;
  logic                          push;
  rec_t                          issue_rec;
  logic [INDEX_W-1:0]            issue_index;

  assign count       = wr_ptr_q - retire_ptr;
  assign push        = push_i && (count < PTR_W'(DEPTH));
  assign issue_index = issue_ptr[INDEX_W-1:0];
  assign issue_rec   = rec_q[issue_index];

  always_comb begin
    push_rec          = '0;
    push_rec.unit     = head_q;
    push_rec.dcode    = push_dcode_i;
    push_rec.fp8      = push_fp8_i;
    push_rec.units    = !push_read_i ? 6'd0
                      : (CFG.fp8_en && push_fp8_i) ? (6'd4 << push_dcode_i) : (6'd8 << push_dcode_i);
    push_rec.err_ok   = push_err_ok_i;
    push_rec.high     = push_high_i;
    push_rec.tok_hi   = push_tok_hi_i;
    push_rec.app_here = push_app_here_i;
    push_rec.app_tok  = push_app_tok_i;
    push_rec.app_row  = push_app_row_i;
  end

  // Blocks are allocated in ring order, as the fetch plan does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      stale_q  <= '0;
      head_q   <= '0;
      held_q   <= '0;
    end else begin
      stale_q <= stale_q | stale_i;
      if (push) begin
        wr_ptr_q                        <= wr_ptr_q + 1'b1;
        stale_q[wr_ptr_q[INDEX_W-1:0]]  <= stale_i[wr_ptr_q[INDEX_W-1:0]];
        head_q                          <= head_q + UNIT_W'(push_rec.units);
      end
      held_q <= held_q + (push ? HELD_W'(push_rec.units) : '0)
                - (free_valid ? HELD_W'(free_units) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      rec_q[wr_ptr_q[INDEX_W-1:0]] <= push_rec;
    end
  end

  // ===========================================================================
  // Side under test
  // ===========================================================================

  logic            out_valid;
  logic      [3:0] out_tok;
  logic      [1:0] out_chunk;
  logic            out_tok_end;
  logic            out_nodata;
  logic            out_err;
  logic      [1:0] out_err_detail;
  logic      [7:0] out_kexp;
  ew_chunk_t       out_data;

  ew_kv_stage_side #(
      .CFG  (CFG),
      .SIDE (SIDE),
      .PTR_W(PTR_W)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid_i),
      .wr_i             (wr_i),
      .done_valid_i     (done_valid_i),
      .done_i           (done_i),
      .app_wr_valid_i   (app_wr_valid_i),
      .app_wr_i         (app_wr_i),
      .app_claim_valid_i(app_claim_valid_i),
      .app_claim_high_i (app_claim_high_i),
      .wr_ptr_i         (wr_ptr_q),
      .issue_ptr_o      (issue_ptr),
      .retire_ptr_o     (retire_ptr),
      .retire_next_o    (retire_next),
      .rec_unit_i       (EW_UNIT_W'(issue_rec.unit)),
      .rec_units_i      (issue_rec.units),
      .rec_dcode_i      (issue_rec.dcode),
      .rec_fp8_i        (issue_rec.fp8),
      .rec_err_ok_i     (issue_rec.err_ok),
      .rec_stale_i      (stale_q[issue_index]),
      .rec_hold_i       (hold_i),
      .rec_bad_i        (bad_i),
      .rec_resp_i       (resp_i),
      .rec_high_i       (issue_rec.high),
      .rec_tok_hi_i     (issue_rec.tok_hi),
      .rec_app_here_i   (issue_rec.app_here),
      .rec_app_tok_i    (issue_rec.app_tok),
      .rec_app_row_i    (issue_rec.app_row),
      .rec_app_ready_i  (app_ready_i),
      .rec_app_fail_i   (app_fail_i),
      .out_valid_o      (out_valid),
      .out_ready_i      (out_ready_i),
      .out_tok_o        (out_tok),
      .out_chunk_o      (out_chunk),
      .out_tok_end_o    (out_tok_end),
      .out_nodata_o     (out_nodata),
      .out_err_o        (out_err),
      .out_err_detail_o (out_err_detail),
      .out_kexp_o       (out_kexp),
      .out_data_o       (out_data),
      .free_valid_o     (free_valid),
      .free_units_o     (free_units)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Landed units
  // ===========================================================================

  // A unit is done once its burst has finished since its block was written
  logic [UNITS-1:0]      done_ref_q;
  logic [UNITS-1:0]      push_units;
  logic [1:0]            done_here;
  logic [1:0][UNIT_W-1:0] done_unit;
  logic [1:0]            done_legal;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      logic [UNIT_W-1:0] distance;
      distance      = UNIT_W'(u) - head_q;
      push_units[u] = push && (7'(distance) < 7'(push_rec.units));
    end
    for (int p = 0; p < 2; p++) begin
      done_here[p] = done_valid_i[p] && (done_i[p].side == SIDE);
      done_unit[p] = done_i[p].unit[UNIT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ref_q <= '0;
    end else begin
      done_ref_q <= done_ref_q & ~push_units;
      for (int p = 0; p < 2; p++) begin
        if (done_here[p]) begin
          done_ref_q[done_unit[p]] <= 1'b1;
        end
      end
    end
  end

  // A burst finishes only for a unit of a record not yet released, outside
  // its appended rows, and only once
  function automatic logic unit_owed(input rec_t rec, input logic [UNIT_W-1:0] unit);
    logic [UNIT_W-1:0] rel;
    logic [       5:0] lo;
    logic [       5:0] hi;
    rel = unit - rec.unit;
    lo  = app_skip_lo(CFG.append_en && rec.app_here, rec.app_tok, rec.dcode,
                      CFG.fp8_en && rec.fp8);
    hi  = app_skip_hi(CFG.append_en && rec.app_here, rec.tok_hi, rec.dcode,
                      CFG.fp8_en && rec.fp8);
    return (6'(rel) < rec.units) && !((6'(rel) >= lo) && (6'(rel) < hi));
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic owed;
      owed = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        logic [PTR_W-1:0] ptr;
        ptr = issue_ptr + PTR_W'(i);
        if ((PTR_W'(i) < PTR_W'(wr_ptr_q - issue_ptr)) && unit_owed(rec_q[ptr[INDEX_W-1:0]], done_unit[p])) begin
          owed = 1'b1;
        end
      end
      done_legal[p] = !done_here[p]
                   || (owed && !done_ref_q[done_unit[p]] && ((done_i[p].unit >> UNIT_W) == '0));
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic push_legal;
  logic done_apart;

  // Only the units freed are allocated again, and appended rows fit the rows
  assign push_legal = !push_i
                   || ((count < PTR_W'(DEPTH)) && (push_dcode_i != 2'd3)
                       && ((held_q + HELD_W'(push_rec.units)) <= HELD_W'(UNITS))
                       && (!push_app_here_i
                           || ((push_app_tok_i <= push_tok_hi_i)
                               && ((4'(push_app_row_i) + (push_tok_hi_i - push_app_tok_i)) < 4'd8))));
  assign done_apart = !(&done_here) || (done_unit[0] != done_unit[1]);

`ifdef FORMAL
  always_comb begin
    m_push_legal : assume (push_legal);
    m_done_legal : assume (&done_legal);
    m_done_apart : assume (done_apart);
  end
`else
  m_push_legal : assume property (@(posedge clk_i) push_legal);
  m_done_legal : assume property (@(posedge clk_i) &done_legal);
  m_done_apart : assume property (@(posedge clk_i) done_apart);
`endif

  // ===========================================================================
  // Delivery reference
  // ===========================================================================

  logic              out_fire;
  logic              page_end;
  rec_t              out_rec;
  logic              out_stale;
  logic [PTR_W-1:0]  retire_q;
  logic [3:0]        next_tok_q;
  logic [1:0]        next_chunk_q;
  logic [1:0]        last_chunk;
  logic              free_due_q;
  logic [5:0]        free_due_units_q;

  assign out_fire   = out_valid && out_ready_i;
  assign page_end   = out_fire && out_tok_end && (out_tok == 4'd15);
  assign out_rec    = rec_q[retire_q[INDEX_W-1:0]];
  assign out_stale  = stale_q[retire_q[INDEX_W-1:0]];
  assign last_chunk = 2'((3'd1 << out_rec.dcode) - 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q         <= '0;
      next_tok_q       <= '0;
      next_chunk_q     <= '0;
      free_due_q       <= 1'b0;
      free_due_units_q <= '0;
    end else begin
      free_due_q <= page_end && (out_rec.units != '0);
      if (page_end) begin
        retire_q         <= retire_q + 1'b1;
        next_tok_q       <= '0;
        next_chunk_q     <= '0;
        free_due_units_q <= out_rec.units;
      end else if (out_fire) begin
        next_tok_q   <= out_tok_end ? out_tok + 4'd1 : out_tok;
        next_chunk_q <= out_tok_end ? 2'd0 : out_chunk + 2'd1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic              reset_quiet;
  logic              in_order;
  logic              cut_shape;
  logic              delivered;
  logic              ready_data;
  logic              empty_nodata;
  logic              retire_match;
  logic              free_order;
  logic [9:0]        tok_rel_first;
  logic [9:0]        tok_rel_last;
  logic [UNIT_W-1:0] tok_unit_first;
  logic [UNIT_W-1:0] tok_unit_last;
  logic [3:0]        tok_shift;
  logic              tok_app;

  // Token t of a block holds bytes t << shift to ((t + 1) << shift) - 1
  assign tok_shift      = 4'd7 + 4'(out_rec.dcode) - 4'(CFG.fp8_en && out_rec.fp8);
  assign tok_rel_first = 10'((14'(out_tok) << tok_shift) >> 8);
  assign tok_rel_last  = 10'((((14'(out_tok) + 14'd1) << tok_shift) - 14'd1) >> 8);
  assign tok_unit_first = out_rec.unit + UNIT_W'(tok_rel_first);
  assign tok_unit_last  = out_rec.unit + UNIT_W'(tok_rel_last);
  assign tok_app        = CFG.append_en && out_rec.app_here && (out_tok >= out_rec.app_tok)
                       && (out_tok <= out_rec.tok_hi);

  assign reset_quiet = !out_valid && !free_valid;
  assign in_order = (out_tok == next_tok_q) && (out_chunk == next_chunk_q)
                 && (out_tok_end == (out_chunk == last_chunk));

  // A stale record ends with one nodata token 15 at a token boundary
  assign cut_shape = out_stale && (next_chunk_q == '0) && (out_tok == 4'd15)
                  && (out_chunk == last_chunk) && out_tok_end && out_nodata;
  assign delivered = !out_fire || ((retire_q != wr_ptr_q) && (in_order || cut_shape));

  // A chunk with data comes from landed units or the append store
  assign ready_data = !out_fire || out_nodata || !in_order || tok_app
                   || (done_ref_q[tok_unit_first] && done_ref_q[tok_unit_last]);
  assign empty_nodata = !out_fire || (out_rec.units != '0) || out_nodata;

  assign retire_match = (retire_ptr == retire_q)
                     && (retire_next == (retire_q + PTR_W'(page_end)));

  // Each record that read frees its block once, in consumption order
  assign free_order = (free_valid == free_due_q)
                   && (!free_valid || (free_units == free_due_units_q));

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_delivered    : assert (delivered);
      f_ready_data   : assert (ready_data);
      f_empty_nodata : assert (empty_nodata);
      f_retire_match : assert (retire_match);
      f_free_order   : assert (free_order);
      f_retire_bound : assert (PTR_W'(issue_ptr - retire_ptr) <= PTR_W'(wr_ptr_q - retire_ptr));
      f_held_bound   : assert (held_q <= HELD_W'(UNITS));
    end
  end
`else
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_delivered : assert property (@(posedge clk_i) disable iff (!rst_ni) delivered);
  a_ready_data : assert property (@(posedge clk_i) disable iff (!rst_ni) ready_data);
  a_empty_nodata : assert property (@(posedge clk_i) disable iff (!rst_ni) empty_nodata);
  a_retire_match : assert property (@(posedge clk_i) disable iff (!rst_ni) retire_match);
  a_free_order : assert property (@(posedge clk_i) disable iff (!rst_ni) free_order);
  a_retire_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    PTR_W'(issue_ptr - retire_ptr) <= PTR_W'(wr_ptr_q - retire_ptr));
  a_held_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= HELD_W'(UNITS));
`endif

  // ===========================================================================
  // Strengthening for the induction
  // ===========================================================================

  typedef struct packed {
    logic [PTR_W-1:0] ptr;
    logic [3:0]       tok;
    logic [1:0]       chunk;
  } place_t;

  typedef struct packed {
    logic       valid;
    logic       cut;
    logic [3:0] tok;
    logic [1:0] chunk;
    logic       tok_end;
    logic       page_end;
    logic       nodata;
    logic [5:0] units;
  } item_t;

  function automatic logic [1:0] rec_last_chunk(input rec_t rec);
    return 2'((3'd1 << rec.dcode) - 3'd1);
  endfunction

  function automatic logic unit_in(input rec_t rec, input logic [UNIT_W-1:0] unit);
    logic [UNIT_W-1:0] rel;
    rel = unit - rec.unit;
    return 7'(rel) < 7'(rec.units);
  endfunction

  // Units of a token, and whether the append store supplies it
  function automatic logic tok_landed(input rec_t rec, input logic [3:0] tok,
                                      input logic [UNITS-1:0] landed);
    logic [ 3:0] shift;
    logic [ 9:0] rel_first;
    logic [ 9:0] rel_last;
    logic        app;
    shift     = 4'd7 + 4'(rec.dcode) - 4'(CFG.fp8_en && rec.fp8);
    rel_first = 10'((14'(tok) << shift) >> 8);
    rel_last  = 10'((((14'(tok) + 14'd1) << shift) - 14'd1) >> 8);
    app       = CFG.append_en && rec.app_here && (tok >= rec.app_tok) && (tok <= rec.tok_hi);
    return app || (landed[rec.unit + UNIT_W'(rel_first)] && landed[rec.unit + UNIT_W'(rel_last)]);
  endfunction

  // An item in the read or output stage is the chunk that follows the place
  // before it
  function automatic logic item_next(input item_t item, input place_t place, input rec_t rec,
                                     input logic stale, input logic [UNITS-1:0] landed);
    logic shape;
    if (item.cut) begin
      shape = stale && (place.chunk == '0) && (item.tok == 4'd15)
           && (item.chunk == rec_last_chunk(rec)) && item.tok_end && item.page_end && item.nodata;
    end else begin
      shape = (item.tok == place.tok) && (item.chunk == place.chunk)
           && (item.tok_end == (item.chunk == rec_last_chunk(rec)))
           && (item.page_end == (item.tok_end && (item.tok == 4'd15)))
           && (item.nodata || tok_landed(rec, item.tok, landed))
           && ((rec.units != '0) || item.nodata);
    end
    return shape && (item.units == rec.units);
  endfunction

  function automatic place_t place_after(input item_t item, input place_t place);
    place_t next;
    next = place;
    if (item.page_end) begin
      next.ptr   = place.ptr + 1'b1;
      next.tok   = '0;
      next.chunk = '0;
    end else if (item.tok_end) begin
      next.tok   = item.tok + 4'd1;
      next.chunk = '0;
    end else begin
      next.chunk = item.chunk + 2'd1;
    end
    return next;
  endfunction

  item_t  s1_item;
  item_t  s2_item;
  place_t place_out;
  place_t place_s1;
  place_t place_issue;
  logic   pipe_ok;
  logic   done_ok;
  logic   ring_ok;

  always_comb begin
    s1_item          = '0;
    s1_item.valid    = u_dut.s1_valid_q;
    s1_item.cut      = u_dut.s1_cut_q;
    s1_item.tok      = u_dut.s1_tok_q;
    s1_item.chunk    = u_dut.s1_chunk_q;
    s1_item.tok_end  = u_dut.s1_tok_end_q;
    s1_item.page_end = u_dut.s1_page_end_q;
    s1_item.nodata   = u_dut.s1_nodata_q;
    s1_item.units    = u_dut.s1_units_q;
    s2_item          = '0;
    s2_item.valid    = u_dut.s2_valid_q;
    s2_item.cut      = u_dut.s2_cut_q;
    s2_item.tok      = u_dut.s2_tok_q;
    s2_item.chunk    = u_dut.s2_chunk_q;
    s2_item.tok_end  = u_dut.s2_tok_end_q;
    s2_item.page_end = u_dut.s2_page_end_q;
    s2_item.nodata   = u_dut.s2_nodata_q;
    s2_item.units    = u_dut.s2_units_q;

    place_out.ptr   = retire_q;
    place_out.tok   = next_tok_q;
    place_out.chunk = next_chunk_q;
    place_s1        = s2_item.valid ? place_after(s2_item, place_out) : place_out;
    place_issue     = s1_item.valid ? place_after(s1_item, place_s1) : place_s1;

    pipe_ok = (place_issue.ptr == u_dut.issue_ptr_q) && (place_issue.tok == u_dut.tok_q)
           && (place_issue.chunk == u_dut.chunk_q)
           && (free_units == free_due_units_q)
           && (PTR_W'(wr_ptr_q - retire_q) <= PTR_W'(DEPTH))
           && (PTR_W'(u_dut.issue_ptr_q - retire_q) <= PTR_W'(wr_ptr_q - retire_q));
    if (s2_item.valid
        && ((retire_q == wr_ptr_q)
            || !item_next(s2_item, place_out, rec_q[place_out.ptr[INDEX_W-1:0]],
                          stale_q[place_out.ptr[INDEX_W-1:0]], done_ref_q))) begin
      pipe_ok = 1'b0;
    end
    if (s1_item.valid
        && ((place_s1.ptr == wr_ptr_q)
            || !item_next(s1_item, place_s1, rec_q[place_s1.ptr[INDEX_W-1:0]],
                          stale_q[place_s1.ptr[INDEX_W-1:0]], done_ref_q))) begin
      pipe_ok = 1'b0;
    end
    if ((place_issue.ptr == wr_ptr_q)
        ? ((place_issue.tok != '0) || (place_issue.chunk != '0))
        : (place_issue.chunk > rec_last_chunk(rec_q[place_issue.ptr[INDEX_W-1:0]]))) begin
      pipe_ok = 1'b0;
    end
  end

  // Records in flight lie end to end in the ring up to the head, and the
  // held units count them and the block being freed
  always_comb begin
    logic [UNIT_W-1:0] unit_next;
    logic [HELD_W+1:0] units_sum;
    unit_next = rec_q[retire_q[INDEX_W-1:0]].unit;
    units_sum = free_due_q ? (HELD_W + 2)'(free_due_units_q) : '0;
    ring_ok   = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      logic [PTR_W-1:0] ptr;
      ptr = retire_q + PTR_W'(i);
      if (PTR_W'(i) < PTR_W'(wr_ptr_q - retire_q)) begin
        if ((rec_q[ptr[INDEX_W-1:0]].unit != unit_next)
            || (rec_q[ptr[INDEX_W-1:0]].dcode == 2'd3)
            || ((rec_q[ptr[INDEX_W-1:0]].units != '0)
                && (rec_q[ptr[INDEX_W-1:0]].units
                    != ((CFG.fp8_en && rec_q[ptr[INDEX_W-1:0]].fp8)
                        ? (6'd4 << rec_q[ptr[INDEX_W-1:0]].dcode)
                        : (6'd8 << rec_q[ptr[INDEX_W-1:0]].dcode))))) begin
          ring_ok = 1'b0;
        end
        unit_next = unit_next + UNIT_W'(rec_q[ptr[INDEX_W-1:0]].units);
        units_sum = units_sum + (HELD_W + 2)'(rec_q[ptr[INDEX_W-1:0]].units);
      end
    end
    if ((wr_ptr_q != retire_q) && (unit_next != head_q)) begin
      ring_ok = 1'b0;
    end
    if ((units_sum != (HELD_W + 2)'(held_q)) || (free_due_q && (free_due_units_q == '0))) begin
      ring_ok = 1'b0;
    end
  end

  // The side's landed units are the reference's, for records not yet
  // released, and no other unit is marked. A done held with its beat for one
  // cycle counts as landed.
  always_comb begin
    done_ok = 1'b1;
    for (int u = 0; u < UNITS; u++) begin
      logic owned;
      logic held;
      owned = 1'b0;
      held  = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (u_dut.hold_done_q[p] && (u_dut.hold_done_rec_q[p].unit[UNIT_W-1:0] == UNIT_W'(u))) begin
          held = 1'b1;
        end
      end
      for (int i = 0; i < DEPTH; i++) begin
        logic [PTR_W-1:0] ptr;
        ptr = u_dut.issue_ptr_q + PTR_W'(i);
        if ((PTR_W'(i) < PTR_W'(wr_ptr_q - u_dut.issue_ptr_q))
            && unit_in(rec_q[ptr[INDEX_W-1:0]], UNIT_W'(u))) begin
          owned = 1'b1;
        end
      end
      if (owned ? ((u_dut.done_q[u] || held) != done_ref_q[u]) : (u_dut.done_q[u] || held)) begin
        done_ok = 1'b0;
      end
      if (u_dut.done_q[u] && held) begin
        done_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_pipe_ok : assert (pipe_ok);
      f_ring_ok : assert (ring_ok);
      f_done_ok : assert (done_ok);
    end
  end
`else
  a_pipe_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_ok);
  a_ring_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) ring_ok);
  a_done_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) done_ok);
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic cover_page;
  logic cover_cut;
  logic cover_append;
  logic cover_second;

  assign cover_page   = page_end && !out_nodata && (out_rec.dcode == 2'd0);
  assign cover_cut    = out_fire && cut_shape && (next_tok_q != '0);
  assign cover_append = out_fire && !out_nodata && tok_app;
  assign cover_second = free_valid && (PTR_W'(wr_ptr_q - retire_q) == PTR_W'(2));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_page   : cover (cover_page);
      c_cut    : cover (cover_cut);
      c_append : cover (cover_append);
      c_second : cover (cover_second);
    end
  end
`else
  c_page : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_page);
  c_cut : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_cut);
  c_append : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_append);
  c_second : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_second);
`endif

endmodule
