// =============================================================================
// ew_merge_fin_fv.sv
// Formal wrapper for row state pairing in merge and finalize
// =============================================================================

module ew_merge_fin_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass ends in the order of the page jobs, with free fields
    input logic                new_i,
    input logic [EW_CMD_W-1:0] new_cmd_i,
    input logic                new_pass_i,
    input logic [         1:0] new_lpage_i,
    input logic                new_high_i,
    input logic                new_cmd_last_i,
    input logic                new_rowst_err_i,
    input logic                new_drain_err_i,
    input logic [         1:0] new_dcode_i,
    input logic [         3:0] new_rows_i,

    // Row state stream of the softmax unit
    input logic rowst_valid_i,
    input logic rowst_susp_i,

    // Drain stream of the output array
    input logic       drain_valid_i,
    input logic       drain_susp_i,
    input logic [2:0] drain_row_i,
    input logic [1:0] drain_acc_i,
    input logic       drain_last_i,

    input ew_cut_t cut_i,

    input logic susp_ready_i,
    input logic susp_rowst_ready_i,
    input logic wr_ready_i
);

  // Pass ends held by the reference, two for the induction
`ifdef MERGE_FIN_PASSES
  localparam int PQ_DEPTH = `MERGE_FIN_PASSES;
`else
  localparam int PQ_DEPTH = 2;
`endif
  localparam int PQ_CNT_W = $clog2(PQ_DEPTH + 1);
  localparam int PQ_IDX_W = $clog2(PQ_DEPTH);
  localparam int EQ_DEPTH = 2;
  localparam int EQ_PTR_W = $clog2(EQ_DEPTH);
  localparam int SLOTS = 1 << EW_CMD_W;

  if (PQ_DEPTH > 4) begin : g_tag_check
    $error("ew_merge_fin_fv: the two-bit pass tag numbers four pass ends at most");
  end

  // ===========================================================================
  // Pass records
  // ===========================================================================

  // The tag numbers the passes and rides in job.ppage, which merge and
  // finalize carries without reading
  typedef struct packed {
    logic [1:0]          tag;
    logic [EW_CMD_W-1:0] cmd;
    logic                pass;
    logic [1:0]          lpage;
    logic                high;
    logic                cmd_last;
    logic                rowst_err;
    logic                drain_err;
    logic [1:0]          dcode;
    logic [3:0]          rows;
  } pass_t;

  function automatic ew_job_t job_of(input pass_t item, input logic drain_side);
    ew_job_t job;
    job           = '0;
    job.cmd       = item.cmd;
    job.pass      = EW_PASS_W'(item.pass);
    job.lpage     = EW_LPAGE_W'(item.lpage);
    job.ppage     = 32'(item.tag);
    job.part_last = 1'b1;
    job.pass_last = 1'b1;
    job.cmd_last  = item.cmd_last;
    job.high      = item.high;
    job.dcode     = item.dcode;
    job.rows      = item.rows;
    job.err       = (drain_side ? item.drain_err : item.rowst_err) ? EW_ST_PAGEFAULT : EW_ST_OK;
    return job;
  endfunction

  // A pass end whose last page the cut makes stale, by the rule of the unit
  function automatic logic withdrawn_by(input ew_cut_t cut, input pass_t item);
    return job_stale(cut, job_of(item, 1'b0)) && !cut.none;
  endfunction

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                                   drain_valid;
  logic                                   drain_ready;
  ew_drain_t                              drain;
  logic                                   rowst_valid;
  logic                                   rowst_ready;
  ew_rowstate_t                           rowst;
  logic                                   wr_valid;
  ew_wr_req_t                             wr;
  logic                                   susp_valid;
  ew_drain_t                              susp;
  logic                                   susp_rowst_valid;
  ew_rowstate_t                           susp_rowst;
  logic         [EW_ROWS-1:0][EW_M_W-1:0] susp_bank_m;
  logic         [EW_ROWS-1:0][      31:0] susp_bank_l;
  logic         [EW_ROWS-1:0]             susp_bank_seen;

  ew_merge_fin #(
      .CFG(CFG)
  ) u_fin (
      .cut_i             (cut_i),
`include "ew_merge_fin_ports.svh"
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Pass queue
  // ===========================================================================

  pass_t   [PQ_DEPTH-1:0] pq_q;
  logic    [PQ_DEPTH-1:0] stale_q;
  logic    [PQ_CNT_W-1:0] pq_count_q;
  logic    [PQ_CNT_W-1:0] rs_ptr_q;
  logic    [         1:0] tag_q;
  logic    [PQ_DEPTH-1:0] stale_now;
  logic                   pq_push;
  logic                   pq_pop;
  pass_t                  new_item;
  pass_t                  head;
  pass_t                  rs_item;
  logic    [PQ_IDX_W-1:0] rs_idx;

  ew_cut_t                cut_prev_q;
  logic                   cut_prev2_q;
  logic                   cut_rise;

  assign cut_rise = cut_i.valid && !cut_prev_q.valid;
  assign head     = pq_q[0];
  assign rs_idx   = PQ_IDX_W'(rs_ptr_q);
  assign rs_item  = pq_q[rs_idx];

  always_comb begin
    for (int e = 0; e < PQ_DEPTH; e++) begin
      stale_now[e] = (PQ_CNT_W'(e) < pq_count_q) && withdrawn_by(cut_i, pq_q[e]);
    end
  end

  always_comb begin
    new_item           = '0;
    new_item.tag       = tag_q;
    new_item.cmd       = new_cmd_i;
    new_item.pass      = new_pass_i;
    new_item.lpage     = new_lpage_i;
    new_item.high      = new_high_i;
    new_item.cmd_last  = new_cmd_last_i;
    new_item.rowst_err = new_rowst_err_i;
    new_item.drain_err = new_drain_err_i;
    new_item.dcode     = new_dcode_i;
    new_item.rows      = new_rows_i;
  end

  // ===========================================================================
  // Row state stream
  // ===========================================================================

  // A row state is offered in pass order and held until taken. One whose
  // last page is stale is dropped, and it can be offered only in the cycle
  // the cut arrives, before the softmax unit has marked it.
  logic rs_avail;
  logic rs_offer_ok;
  logic rs_skip;
  logic rs_take;
  logic rs_load;
  logic rs_hold_q;
  logic rs_hold_susp_q;

  assign rs_avail    = rs_ptr_q < pq_count_q;
  assign rs_offer_ok = rs_avail && !stale_q[rs_idx] && (!stale_now[rs_idx] || cut_rise);
  assign rs_skip     = rs_avail && stale_q[rs_idx];
  assign rowst_valid = rowst_valid_i && (rowst_susp_i || rs_offer_ok);
  assign rs_take     = rowst_valid && rowst_ready;
  assign rs_load     = rs_take && !rowst_susp_i;

  always_comb begin
    rowst = '0;
    if (rowst_susp_i) begin
      rowst.job.susp = 1'b1;
      rowst.job.rows = 4'd8;
    end else begin
      rowst.job = job_of(rs_item, 1'b0);
    end
  end

  // ===========================================================================
  // Drain stream
  // ===========================================================================

  // The head pass drains once, unless the cut made its last page stale
  // before its first beat. Saves come between drains.
  logic d_open_q;
  logic d_fired_q;
  logic save_open_q;
  logic d_ok;
  logic seg_susp;
  logic drain_take;
  logic drain_fire;
  logic drain_end;
  logic dr_hold_q;
  logic dr_hold_susp_q;
  logic [2:0] dr_hold_row_q;
  logic [1:0] dr_hold_acc_q;
  logic dr_hold_last_q;

  assign d_ok        = (pq_count_q != '0) && !stale_q[0] && !stale_now[0];
  assign seg_susp    = save_open_q || (!d_open_q && drain_susp_i);
  assign drain_valid = drain_valid_i && (seg_susp || d_ok);
  assign drain_take  = drain_valid && drain_ready;
  assign drain_fire  = drain_take && !seg_susp;
  assign drain_end   = drain_fire && drain_last_i;

  always_comb begin
    drain = '0;
    if (seg_susp) begin
      drain.job.susp = 1'b1;
      drain.job.rows = 4'd8;
    end else begin
      drain.job = job_of(head, 1'b1);
    end
    drain.row  = drain_row_i;
    drain.acc  = drain_acc_i;
    drain.last = drain_last_i;
  end

  // ===========================================================================
  // Queue steps
  // ===========================================================================

  logic [PQ_CNT_W-1:0] rs_ptr_next;
  logic [PQ_CNT_W-1:0] pq_count_next;
  logic [PQ_IDX_W-1:0] pq_free;

  assign pq_free = PQ_IDX_W'(pq_count_q - PQ_CNT_W'(pq_pop));

  assign pq_pop  = drain_end || ((pq_count_q != '0) && stale_q[0] && (rs_ptr_q != '0));
  assign pq_push = new_i && (pq_count_q != PQ_CNT_W'(PQ_DEPTH));

  always_comb begin
    rs_ptr_next   = rs_ptr_q + PQ_CNT_W'(rs_load || rs_skip) - PQ_CNT_W'(pq_pop);
    pq_count_next = pq_count_q + PQ_CNT_W'(pq_push) - PQ_CNT_W'(pq_pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pq_q           <= '0;
      stale_q        <= '0;
      pq_count_q     <= '0;
      rs_ptr_q       <= '0;
      tag_q          <= '0;
      cut_prev_q     <= '0;
      cut_prev2_q    <= 1'b0;
      d_open_q       <= 1'b0;
      d_fired_q      <= 1'b0;
      save_open_q    <= 1'b0;
      rs_hold_q      <= 1'b0;
      rs_hold_susp_q <= 1'b0;
      dr_hold_q      <= 1'b0;
      dr_hold_susp_q <= 1'b0;
      dr_hold_row_q  <= '0;
      dr_hold_acc_q  <= '0;
      dr_hold_last_q <= 1'b0;
    end else begin
      cut_prev_q  <= cut_i;
      cut_prev2_q <= cut_prev_q.valid;

      // Entries move up at a pop, and the new pass takes the free place
      if (pq_pop) begin
        for (int e = 0; e < PQ_DEPTH - 1; e++) begin
          pq_q[e]    <= pq_q[e+1];
          stale_q[e] <= stale_q[e+1] || stale_now[e+1];
        end
        pq_q[PQ_DEPTH-1]    <= '0;
        stale_q[PQ_DEPTH-1] <= 1'b0;
      end else begin
        stale_q <= stale_q | stale_now;
      end
      if (pq_push) begin
        pq_q[pq_free]    <= new_item;
        stale_q[pq_free] <= 1'b0;
        tag_q            <= tag_q + 2'd1;
      end
      pq_count_q <= pq_count_next;
      rs_ptr_q   <= rs_ptr_next;

      // Segments
      if (drain_end) begin
        d_open_q  <= 1'b0;
        d_fired_q <= 1'b0;
      end else if (drain_valid && !seg_susp) begin
        d_open_q <= 1'b1;
        if (drain_fire) begin
          d_fired_q <= 1'b1;
        end
      end
      if (drain_take && seg_susp) begin
        save_open_q <= !drain_last_i;
      end

      // Held offers
      rs_hold_q      <= rowst_valid && !rowst_ready;
      rs_hold_susp_q <= rowst_susp_i;
      dr_hold_q      <= drain_valid && !drain_ready;
      dr_hold_susp_q <= seg_susp;
      dr_hold_row_q  <= drain_row_i;
      dr_hold_acc_q  <= drain_acc_i;
      dr_hold_last_q <= drain_last_i;
    end
  end

  // ===========================================================================
  // Paired row state
  // ===========================================================================

  // The row state merge and finalize holds for the head pass, until the
  // pass's last drain beat or its withdrawal
  logic       paired_q;
  logic [1:0] paired_tag_q;
  logic       paired_gone;
  logic       gone_seen_q;

  always_comb begin
    paired_gone = 1'b0;
    for (int e = 0; e < PQ_DEPTH; e++) begin
      if (paired_q && stale_now[e] && (pq_q[e].tag == paired_tag_q)) begin
        paired_gone = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paired_q     <= 1'b0;
      paired_tag_q <= '0;
      gone_seen_q  <= 1'b0;
    end else begin
      if (paired_gone) begin
        gone_seen_q <= 1'b1;
      end
      if (rs_load) begin
        paired_q     <= 1'b1;
        paired_tag_q <= rs_item.tag;
      end else if (drain_end || paired_gone) begin
        paired_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Expected write records
  // ===========================================================================

  // A pass queues its outputs and LSE beat when neither it nor an earlier
  // pass of its command failed, and the last pass of a command queues one
  // END with the command's first error. Records are checked where they enter
  // the write queue, which is an ew_fifo, and again where the queue head
  // becomes a write request.
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_LSE = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;

  typedef struct packed {
    logic [EW_CMD_W-1:0] cmd;
    logic                lse;
    logic                fin;
    logic                err;
  } rec_t;

  rec_t [EQ_DEPTH-1:0] eq_q;
  logic [EQ_PTR_W-1:0] eq_head_q;
  logic [  EQ_PTR_W:0] eq_count_q;
  logic                lse_seen_q;
  logic [   SLOTS-1:0] failed_q;
  logic                cur_failed_q;
  logic                pass_failed;
  logic                eq_push;
  logic                eq_pop;
  rec_t                eq_item;
  rec_t                eq_head;
  logic                q_push;
  logic [         1:0] q_kind;
  logic [EW_CMD_W-1:0] q_cmd;
  logic                q_err;
  logic                q_end;
  logic                q_lse;
  logic                q_data;

  assign pass_failed = head.rowst_err || head.drain_err || failed_q[head.cmd];
  assign eq_push     = drain_fire && !d_fired_q && (!pass_failed || head.cmd_last);
  assign eq_head     = eq_q[eq_head_q];

  always_comb begin
    eq_item     = '0;
    eq_item.cmd = head.cmd;
    eq_item.lse = !pass_failed;
    eq_item.fin = head.cmd_last;
    eq_item.err = pass_failed;
  end

  assign q_push = u_fin.wq_push;
  assign q_kind = u_fin.entry_in.kind;
  assign q_cmd  = u_fin.entry_in.cmd;
  assign q_err  = u_fin.entry_in.status != EW_ST_OK;
  assign q_end  = q_push && (q_kind == KIND_END);
  assign q_lse  = q_push && (q_kind == KIND_LSE);
  assign q_data = q_push && (q_kind == KIND_DATA);
  assign eq_pop = q_end || (q_lse && !eq_head.fin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_q         <= '0;
      eq_head_q    <= '0;
      eq_count_q   <= '0;
      lse_seen_q   <= 1'b0;
      failed_q     <= '0;
      cur_failed_q <= 1'b0;
    end else begin
      if (eq_push) begin
        eq_q[eq_head_q+EQ_PTR_W'(eq_count_q)] <= eq_item;
      end
      if (eq_pop) begin
        eq_head_q <= eq_head_q + 1'b1;
      end
      eq_count_q <= eq_count_q + (EQ_PTR_W + 1)'(eq_push) - (EQ_PTR_W + 1)'(eq_pop);
      if (eq_pop) begin
        lse_seen_q <= 1'b0;
      end else if (q_lse) begin
        lse_seen_q <= 1'b1;
      end
      if (drain_fire && !d_fired_q) begin
        failed_q[head.cmd] <= !head.cmd_last && pass_failed;
        cur_failed_q       <= pass_failed;
      end
    end
  end

  // Queue head to write request
  logic                load_q;
  logic [         1:0] load_kind_q;
  logic [EW_CMD_W-1:0] load_cmd_q;
  logic                load_err_q;
  logic                wr_fire;

  assign wr_fire = wr_valid && wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q      <= 1'b0;
      load_kind_q <= '0;
      load_cmd_q  <= '0;
      load_err_q  <= 1'b0;
    end else begin
      load_q      <= u_fin.load;
      load_kind_q <= u_fin.entry_head.kind;
      load_cmd_q  <= u_fin.entry_head.cmd;
      load_err_q  <= u_fin.entry_head.status != EW_ST_OK;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic reset_legal;
  logic new_legal;
  logic cut_legal;
  logic hold_legal;

  assign reset_legal = rst_ni || (!rowst_valid_i && !drain_valid_i && !cut_i.valid);
  assign new_legal = !new_i || ((new_rows_i != 4'd0) && (new_rows_i <= 4'd8)
                                && (new_dcode_i != 2'd3) && (32'(new_cmd_i) < CFG.cmd_slots));

  // The cut is held from its arrival for two cycles at least, names pages of
  // the small ranges used here, and never makes stale the last page of a
  // pass whose drain has begun. Fields the unit does not read are tied low.
  assign cut_legal = (!cut_prev_q.valid || !cut_i.valid || (cut_i == cut_prev_q))
                     && (!cut_prev_q.valid || cut_prev2_q || cut_i.valid)
                     && (cut_i.pass[EW_PASS_W-1:1] == '0)
                     && (cut_i.lpage[EW_LPAGE_W-1:2] == '0)
                     && (32'(cut_i.cmd) < CFG.cmd_slots)
                     && (cut_i.part == '0) && !cut_i.kept && !cut_i.part_last
                     && !cut_i.pass_last && !cut_i.cmd_last
                     && !(d_open_q && stale_now[0]);

  assign hold_legal = (!rs_hold_q || (rs_hold_susp_q ? (rowst_valid_i && rowst_susp_i)
                                                     : (!rs_offer_ok || (rowst_valid_i
                                                                         && !rowst_susp_i))))
                      && (!dr_hold_q || (drain_valid_i && (seg_susp == dr_hold_susp_q)
                                         && (drain_row_i == dr_hold_row_q)
                                         && (drain_acc_i == dr_hold_acc_q)
                                         && (drain_last_i == dr_hold_last_q)));

`ifdef FORMAL
  always_comb begin
    m_reset_legal : assume (reset_legal);
    m_new_legal : assume (new_legal);
    m_cut_legal : assume (cut_legal);
    m_hold_legal : assume (hold_legal);
  end
`else
  m_reset_legal :
  assume property (@(posedge clk_i) reset_legal);
  m_new_legal :
  assume property (@(posedge clk_i) new_legal);
  m_cut_legal :
  assume property (@(posedge clk_i) cut_legal);
  m_hold_legal :
  assume property (@(posedge clk_i) hold_legal);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic       reset_quiet;
  logic       drain_pairs;
  logic       load_free;
  logic       withdraw_right;
  logic       end_right;
  logic       lse_right;
  logic       data_right;
  logic       kind_right;
  logic       room_right;
  logic       hold_right;
  logic       wr_hold_q;
  ew_wr_req_t wr_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_hold_q <= 1'b0;
      wr_held_q <= '0;
    end else begin
      wr_hold_q <= wr_valid && !wr_ready_i;
      wr_held_q <= wr;
    end
  end

  assign reset_quiet = !wr_valid && !drain_ready && !rowst_ready && !susp_valid
                       && !susp_rowst_valid;

  // A drain beat is taken only while its own pass's row state is held, in
  // the reference and in the unit
  assign drain_pairs = !drain_fire || (paired_q && (paired_tag_q == head.tag)
                                       && (u_fin.rs_q.job.ppage[1:0] == head.tag)
                                       && (u_fin.rs_q.job.cmd == head.cmd)
                                       && (u_fin.rs_q.job.pass == EW_PASS_W'(head.pass)));

  // A row state is taken only after the one before has drained or been
  // withdrawn
  assign load_free = !rs_load || !paired_q;

  // The unit withdraws exactly the row state whose pass the cut made stale
  assign withdraw_right = u_fin.rs_withdraw == paired_gone;

  assign end_right = !q_end || ((eq_count_q != '0) && eq_head.fin && (eq_head.cmd == q_cmd)
                                 && (lse_seen_q == eq_head.lse) && (q_err == eq_head.err));
  assign lse_right = !q_lse || ((eq_count_q != '0) && eq_head.lse && !lse_seen_q
                                && (eq_head.cmd == q_cmd));
  assign data_right = !q_data || ((eq_count_q != '0) && eq_head.lse && !lse_seen_q
                                  && (eq_head.cmd == q_cmd));
  assign room_right = !(eq_push && (eq_count_q == (EQ_PTR_W + 1)'(EQ_DEPTH)));

  // An entry taken from the queue head is presented in the next cycle as a
  // request of its kind, command and status, and a request is held until
  // taken
  assign kind_right = (!load_q || ((wr.cmd == load_cmd_q)
                                   && ((load_kind_q == KIND_END)
                                       ? ((wr.kind == EW_WR_END) && ((wr.status != EW_ST_OK)
                                                                     == load_err_q))
                                       : (wr.kind == EW_WR_DATA))))
                      && (!wr_valid || (wr.kind == EW_WR_DATA) || (wr.kind == EW_WR_END));
  assign hold_right = !wr_hold_q || (wr_valid && (wr.kind == wr_held_q.kind)
                                     && (wr.cmd == wr_held_q.cmd) && (wr.status == wr_held_q.status)
                                     && (wr.first == wr_held_q.first) && (wr.last == wr_held_q.last)
                                     && (wr.len == wr_held_q.len));

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_drain_pairs : assert (drain_pairs);
      f_load_free : assert (load_free);
      f_withdraw_right : assert (withdraw_right);
`ifdef MERGE_FIN_RECORDS
      f_end_right : assert (end_right);
      f_lse_right : assert (lse_right);
      f_data_right : assert (data_right);
      f_kind_right : assert (kind_right);
      f_room_right : assert (room_right);
      f_hold_right : assert (hold_right);
`endif
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_drain_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_pairs);
  a_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_free);
  a_withdraw_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw_right);
  a_end_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_right);
  a_lse_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lse_right);
  a_data_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_right);
  a_kind_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kind_right);
  a_room_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_right);
  a_hold_right :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_right);
`endif

`ifdef MERGE_FIN_RECORDS
  // ===========================================================================
  // Induction strengthening
  // ===========================================================================

  localparam logic [1:0] TAIL_IDLE = 2'd0;
  localparam logic [1:0] TAIL_END = 2'd3;

  if (PQ_DEPTH != 2) begin : g_depth_check
    $error("ew_merge_fin_fv: the invariants are written for two pass ends");
  end

  logic                        model_ok;
  logic                        pair_held;
  logic                        pair_at;
  logic                        pair_state;
  logic                        pair_taken;
  logic                        rec_ok;
  logic                        slot_ok;
  logic                        pipe_ok;
  logic                        cur;
  logic         [PQ_CNT_W-1:0] paired_at;
  pass_t                       paired_item;
  ew_rowstate_t                paired_rowst;
  logic         [         1:0] tail;
  logic         [EW_CMD_W-1:0] cur_cmd;

  assign tail        = u_fin.tail_q;
  assign cur_cmd     = u_fin.rs_q.job.cmd;
  assign cur         = (paired_q && d_fired_q) || (tail != TAIL_IDLE);
  assign paired_at   = PQ_CNT_W'(paired_tag_q - pq_q[0].tag);
  assign paired_item = pq_q[paired_at[0]];

  always_comb begin
    paired_rowst     = '0;
    paired_rowst.job = job_of(paired_item, 1'b0);
  end

  logic entries_ok;

  always_comb begin
    entries_ok = 1'b1;
    for (int e = 0; e < PQ_DEPTH; e++) begin
      if ((PQ_CNT_W'(e) < pq_count_q)
          && ((32'(pq_q[e].cmd) >= CFG.cmd_slots) || (pq_q[e].rows == 4'd0)
              || (pq_q[e].rows > 4'd8) || (pq_q[e].dcode == 2'd3))) begin
        entries_ok = 1'b0;
      end
    end
  end

  // Pass queue in tag order, stale marks only on held entries
  assign model_ok = (pq_count_q <= PQ_CNT_W'(PQ_DEPTH)) && (rs_ptr_q <= pq_count_q)
                    && ((pq_count_q == '0) || (tag_q == pq_q[0].tag + 2'(pq_count_q)))
                    && ((pq_count_q != PQ_CNT_W'(2)) || (pq_q[1].tag == pq_q[0].tag + 2'd1))
                    && (!stale_q[0] || (pq_count_q != '0)) && (!stale_q[1] || (pq_count_q == 2'd2))
                    && !(save_open_q && d_open_q) && (!d_fired_q || d_open_q)
                    && (!d_open_q || ((pq_count_q != '0) && !stale_q[0]))
                    && (eq_count_q <= (EQ_PTR_W + 1)'(1)) && entries_ok;

  // The held row state is the last one taken, of the head pass unless the
  // head is stale and leaves in this cycle, and the row states after it
  // have been dropped. A row state taken in the cycle its cut arrives is
  // withdrawn in the next. Every other row state taken has been dropped.
  assign pair_held = (paired_q == (u_fin.rs_valid_q && (tail == TAIL_IDLE)))
                     && (!u_fin.rs_valid_q || (!u_fin.rs_q.job.susp
                                               && (32'(u_fin.rs_q.job.cmd) < CFG.cmd_slots)));
  assign pair_at = !paired_q || ((paired_at < rs_ptr_q)
                                 && (!stale_q[paired_at[0]] || stale_now[paired_at[0]])
                                 && ((paired_at == '0) || stale_q[0])
                                 && ((rs_ptr_q == paired_at + PQ_CNT_W'(1)) || stale_q[1]));
  assign pair_state = !paired_q || ((u_fin.rs_q == paired_rowst)
                                    && (u_fin.rs_taken_q == d_fired_q));
  assign pair_taken = (!d_fired_q || (paired_q && (paired_at == '0)))
                      && ((rs_ptr_q == '0) || stale_q[0] || (paired_q && (paired_at == '0)))
                      && ((rs_ptr_q != PQ_CNT_W'(2)) || stale_q[1]
                          || (paired_q && (paired_at == PQ_CNT_W'(1))));

  // Records of the pass being finalized
  logic cur_last;
  logic recs_due;
  logic head_ok;
  logic tail_ok;

  assign cur_last = u_fin.rs_q.job.cmd_last;
  assign recs_due = !cur_failed_q || cur_last;
  assign head_ok  = (eq_count_q == '0) || ((eq_head.cmd == cur_cmd) && (eq_head.fin == cur_last)
                                          && (eq_head.lse == !cur_failed_q)
                                          && (eq_head.err == cur_failed_q));
  assign tail_ok  = (tail == TAIL_IDLE)
                    || (u_fin.rs_valid_q && (u_fin.tail_err_q == cur_failed_q)
                        && (!u_fin.tail_err_q || (u_fin.slot_status_q[cur_cmd] != EW_ST_OK)
                            || (u_fin.tail_status_q != EW_ST_OK))
                        && ((tail != TAIL_END) || cur_last));
  assign rec_ok   = (cur || ((eq_count_q == '0) && !lse_seen_q))
                    && (!cur || ((eq_count_q == (EQ_PTR_W + 1)'(recs_due)) && head_ok
                                 && (lse_seen_q == ((tail == TAIL_END) && !cur_failed_q))))
                    && tail_ok;

  // Sticky command errors agree with the reference, which takes a pass's
  // error at its first drain beat and the unit at its tail
  always_comb begin
    slot_ok = !cur || !(paired_q && d_fired_q)
              || (cur_failed_q == (head.rowst_err || head.drain_err
                                   || (u_fin.slot_status_q[cur_cmd] != EW_ST_OK)));
    for (int c = 0; c < SLOTS; c++) begin
      if (cur && (EW_CMD_W'(c) == cur_cmd)) begin
        if ((failed_q[c] != (!u_fin.rs_q.job.cmd_last && cur_failed_q))
            || ((u_fin.slot_status_q[c] != EW_ST_OK) && !cur_failed_q)) begin
          slot_ok = 1'b0;
        end
      end else if (failed_q[c] != (u_fin.slot_status_q[c] != EW_ST_OK)) begin
        slot_ok = 1'b0;
      end
      if ((32'(c) >= CFG.cmd_slots) && ((u_fin.slot_status_q[c] != EW_ST_OK) || failed_q[c])) begin
        slot_ok = 1'b0;
      end
    end
  end

  // Write queue entries of the three kinds only
  logic queue_ok;

  always_comb begin
    queue_ok = (u_fin.u_write_queue.count_q <= 3'd4)
               && (u_fin.u_write_queue.wr_ptr_q
                   == 2'(u_fin.u_write_queue.rd_ptr_q + 2'(u_fin.u_write_queue.count_q)));
    for (int e = 0; e < 4; e++) begin
      if ((3'(e) < u_fin.u_write_queue.count_q)
          && (u_fin.u_write_queue.mem_q[2'(u_fin.u_write_queue.rd_ptr_q+2'(e))].kind == 2'd3)) begin
        queue_ok = 1'b0;
      end
    end
  end

  // Beats in the lane pipeline belong to the pass being finalized
  always_comb begin
    pipe_ok = ((tail == TAIL_IDLE) || (tail == 2'd1) || (u_fin.stage_valid_q == '0));
    for (int st = 0; st < 5; st++) begin
      if (u_fin.stage_valid_q[st]
          && (!cur || (tail > 2'd1) || (u_fin.stage_meta_q[st].produce && cur_failed_q))) begin
        pipe_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_model_ok : assert (model_ok);
      f_pair_held : assert (pair_held);
      f_pair_at : assert (pair_at);
      f_pair_state : assert (pair_state);
      f_pair_taken : assert (pair_taken);
      f_rec_ok : assert (rec_ok);
      f_slot_ok : assert (slot_ok);
      f_pipe_ok : assert (pipe_ok);
      f_queue_ok : assert (queue_ok);
    end
  end
`else
  a_model_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_ok);
  a_pair_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_held);
  a_pair_at :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_at);
  a_pair_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_state);
  a_pair_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_taken);
  a_rec_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_ok);
  a_slot_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok);
  a_pipe_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_ok);
  a_queue_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);
`endif
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_withdraw : cover (paired_gone);
      c_drain_after_withdraw : cover (drain_end && gone_seen_q);
      c_error_end : cover (q_end && q_err);
      c_lse_end : cover (q_end && lse_seen_q);
      c_end_out : cover (wr_fire && (wr.kind == EW_WR_END));
      c_save_between : cover (drain_take && seg_susp && drain_last_i && paired_q);
    end
  end
`endif

endmodule
