// =============================================================================
// ew_merge_fin.sv
// Merge and finalize of outputs, LSE and write requests
// =============================================================================

module ew_merge_fin
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG        = EW_CFG_DEFAULT,
    parameter type     drain_t    = ew_drain_t,
    parameter type     rowstate_t = ew_rowstate_t,
    parameter type     wr_req_t   = ew_wr_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Suspend point, which can withdraw the row state held here
    input ew_cut_t cut_i,

    input  logic   drain_valid_i,
    output logic   drain_ready_o,
    input  drain_t drain_i,

    input  logic      rowst_valid_i,
    output logic      rowst_ready_o,
    input  rowstate_t rowst_i,

    // Split-K bank terms, held with a row state marked susp
    input logic [EW_ROWS-1:0][EW_M_W-1:0] rowst_bank_m_i,
    input logic [EW_ROWS-1:0][      31:0] rowst_bank_l_i,
    input logic [EW_ROWS-1:0]             rowst_bank_seen_i,

    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wr_req_t wr_o,

    // Suspend images and row state toward the suspend store
    output logic                                susp_valid_o,
    input  logic                                susp_ready_i,
    output drain_t                              susp_o,
    output logic                                susp_rowst_valid_o,
    input  logic                                susp_rowst_ready_i,
    output rowstate_t                           susp_rowst_o,
    output logic      [EW_ROWS-1:0][EW_M_W-1:0] susp_bank_m_o,
    output logic      [EW_ROWS-1:0][      31:0] susp_bank_l_o,
    output logic      [EW_ROWS-1:0]             susp_bank_seen_o
);

  localparam int ROWS = EW_ROWS;
  localparam int LANES = EW_LANES;
  localparam int SLOTS = 1 << EW_CMD_W;
  localparam int STAGES = 5;
  localparam int WQ_DEPTH = 4;
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int BEAT_B = EW_DATA_W / 8;

  if ((CFG.rows != ROWS) || (CFG.lanes != LANES)) begin : g_size_check
    $error("ew_merge_fin: rows and lanes must match the stream types");
  end

  typedef enum logic [1:0] {
    ENTRY_DATA = 2'd0,
    ENTRY_LSE  = 2'd1,
    ENTRY_END  = 2'd2
  } entry_kind_e;

  // One queued write: a 64-element chunk (two beats), the LSE beat or the end
  typedef struct packed {
    entry_kind_e            kind;
    logic [EW_CMD_W-1:0]    cmd;
    logic [EW_ADDR_W-1:0]   addr;
    logic [2:0]             row_beat;   // beat of the chunk's first half within its row
    logic [3:0]             row_beats;
    logic [2*EW_DATA_W-1:0] data;
    logic [EW_STRB_W-1:0]   strb;
    ew_status_e             status;
    logic [31:0]            detail;
    logic [7:0]             flags;
  } entry_t;

  // Drain beat terms carried beside the lanes
  typedef struct packed {
    logic                 produce;
    logic [1:0]           dcode;
    logic [EW_ADDR_W-1:0] addr;
    logic [2:0]           row_beat;
    logic [24:0]          rc;
    logic [7:0]           l_exp;
    logic                 row_nan;
    logic                 row_empty;
  } beat_meta_t;

  typedef enum logic [1:0] {
    TAIL_IDLE = 2'd0,
    TAIL_WAIT = 2'd1,
    TAIL_LSE  = 2'd2,
    TAIL_END  = 2'd3
  } tail_state_e;

  // ===========================================================================
  // Row state of the current pass and per-row preparation
  // ===========================================================================

  logic                         rs_valid_q;
  // The row state is held whole although only its sums, maxima, flags and a
  // few job fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  rowstate_t                    rs_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         rs_load;
  logic                         drain_fire;
  logic        [ROWS-1:0]       rc_ok_q;
  logic        [ROWS-1:0][24:0] rc_q;
  logic        [ROWS-1:0][31:0] lse_q;
  logic        [ROWS-1:0]       lse_ok_q;
  logic                         prep_rc_valid;
  logic        [     2:0]       prep_rc_row;
  logic        [    24:0]       prep_rc;
  logic                         prep_lse_valid;
  logic        [     2:0]       prep_lse_row;
  logic        [    31:0]       prep_lse;
  tail_state_e                  tail_q;
  logic                         tail_done;

  // Inputs are refused through reset and accepted from the first cycle after it
  logic                         live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // A row state marked susp goes to the suspend store and nowhere else
  logic rowst_susp;
  logic rs_free;
  logic rs_stale;
  logic rs_taken_q;
  logic rs_withdraw;
  logic prep_busy_q;

  assign rowst_susp         = rowst_i.job.susp;
  assign rs_load            = rowst_valid_i && rowst_ready_o && !rowst_susp;
  assign susp_rowst_valid_o = live_q && rowst_valid_i && rowst_susp;
  assign susp_rowst_o       = rowst_i;
  assign susp_bank_m_o      = rowst_bank_m_i;
  assign susp_bank_l_o      = rowst_bank_l_i;
  assign susp_bank_seen_o   = rowst_bank_seen_i;

  assign rs_free            = !rs_valid_q && !prep_busy_q;
  assign rowst_ready_o      = rowst_susp ? (live_q && susp_rowst_ready_i) : (live_q && rs_free);

  // The row state arrives when the softmax unit has summed the pass's last
  // page, which can be before the output array has taken that page's last
  // token. A cut that makes the page stale drops it there, so no drain of
  // the pass follows and the row state is withdrawn before the next pass's
  // drain can meet it. The row sequence of a withdrawn row state runs on, so
  // the next load waits for it to end.
  assign rs_stale           = rowst_stale(cut_i, rs_q.job);
  assign rs_withdraw        = rs_valid_q && !rs_taken_q && (tail_q == TAIL_IDLE) && rs_stale;

  // The row sequence starts in the cycle after the load, when rs_q holds the
  // new row state
  ew_merge_prep u_prep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (rs_load),
      .l_i        (rs_q.l),
      .m_i        (rs_q.m),
      .rc_valid_o (prep_rc_valid),
      .rc_row_o   (prep_rc_row),
      .rc_o       (prep_rc),
      .lse_valid_o(prep_lse_valid),
      .lse_row_o  (prep_lse_row),
      .lse_o      (prep_lse)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q  <= 1'b0;
      rs_taken_q  <= 1'b0;
      prep_busy_q <= 1'b0;
      rc_ok_q     <= '0;
      lse_ok_q    <= '0;
    end else begin
      if (rs_load) begin
        rs_valid_q <= 1'b1;
        rc_ok_q    <= '0;
        lse_ok_q   <= '0;
      end else if (tail_done || rs_withdraw) begin
        rs_valid_q <= 1'b0;
      end
      if (rs_load) begin
        rs_taken_q <= 1'b0;
      end else if (drain_fire) begin
        rs_taken_q <= 1'b1;
      end
      if (rs_load) begin
        prep_busy_q <= 1'b1;
      end else if (prep_lse_valid && (prep_lse_row == 3'(ROWS - 1))) begin
        prep_busy_q <= 1'b0;
      end
      if (prep_rc_valid) begin
        rc_ok_q[prep_rc_row] <= 1'b1;
      end
      if (prep_lse_valid) begin
        lse_ok_q[prep_lse_row] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_load) begin
      rs_q <= rowst_i;
    end
    if (prep_rc_valid) begin
      rc_q[prep_rc_row] <= prep_rc;
    end
    if (prep_lse_valid) begin
      lse_q[prep_lse_row] <= prep_lse;
    end
  end

  // ===========================================================================
  // Drain acceptance
  // ===========================================================================

  logic       [WQ_CNT_W-1:0] wq_count;
  logic       [WQ_CNT_W-1:0] reserved_q;
  logic       [  WQ_CNT_W:0] need;
  logic                      pass_err;
  ew_status_e                slot_status_q[SLOTS];
  ew_status_e                pass_status;
  logic       [        31:0] pass_detail;
  logic                      produce;
  logic                      wq_push;
  beat_meta_t                meta_in;
  logic       [         2:0] chunk;

  // First error of the pass. The drain sees the key and value streams page by
  // page, so its error comes first. The row state only sees the key stream and
  // would report a later page's error ahead of a value-block error.
  always_comb begin
    pass_status = drain_i.job.err;
    pass_detail = drain_i.job.err_detail;
    if (pass_status == EW_ST_OK) begin
      pass_status = rs_q.job.err;
      pass_detail = rs_q.job.err_detail;
    end
  end

  // A pass after a failed pass of its command writes nothing either
  assign pass_err = (pass_status != EW_ST_OK) || (slot_status_q[drain_i.job.cmd] != EW_ST_OK);

  // A chunk of outputs is complete at acc 3 (D = 64), acc 2 and 3 (D = 128)
  // or every acc (D = 256)
  always_comb begin
    case (drain_i.job.dcode)
      2'd0:    produce = (drain_i.acc == 2'd3);
      2'd1:    produce = drain_i.acc[1];
      default: produce = 1'b1;
    endcase
    produce = produce && !pass_err;
    case (drain_i.job.dcode)
      2'd0:    chunk = 3'd0;
      2'd1:    chunk = {2'b00, drain_i.acc[0]};
      default: chunk = {1'b0, drain_i.acc};
    endcase
    need = (WQ_CNT_W + 1)'(produce) + (drain_i.last ? (WQ_CNT_W + 1)'(2) : '0);
  end

  // Suspend images bypass finalize and write nothing to memory
  logic drain_susp;

  assign drain_susp = drain_i.job.susp;
  assign drain_ready_o = drain_susp ? (live_q && susp_ready_i)
                       : rs_valid_q && (tail_q == TAIL_IDLE) && rc_ok_q[drain_i.row]
                         && ((WQ_CNT_W + 1)'(wq_count) + (WQ_CNT_W + 1)'(reserved_q) + need
                             <= (WQ_CNT_W + 1)'(WQ_DEPTH));
  assign drain_fire = drain_valid_i && drain_ready_o && !drain_susp;
  assign susp_valid_o = live_q && drain_valid_i && drain_susp;
  assign susp_o = drain_i;

  always_comb begin
    meta_in = '0;
    meta_in.produce = produce;
    meta_in.dcode = drain_i.job.dcode;
    meta_in.addr      = rs_q.job.o_addr
                        + (EW_ADDR_W'(drain_i.row) << (7 + drain_i.job.dcode))
                        + (EW_ADDR_W'(chunk) << 7);
    meta_in.row_beat = 3'(chunk << 1);
    meta_in.rc = rc_q[drain_i.row];
    meta_in.l_exp = rs_q.l[drain_i.row][30:23];
    meta_in.row_nan = rs_q.nan[drain_i.row];
    meta_in.row_empty = !rs_q.m_valid[drain_i.row];
  end

  // ===========================================================================
  // Lane pipeline
  // ===========================================================================

  logic       [STAGES-1:0]       stage_valid_q;
  beat_meta_t [STAGES-1:0]       stage_meta_q;
  ew_wacc_t   [ LANES-1:0]       in_data_q;
  logic       [       1:0]       in_acc_q;
  logic       [ LANES-1:0][15:0] lane_out;
  logic       [ LANES-1:0]       lane_nan;

  logic       [       1:0]       stage_dcode_q;
  logic                          second_sum;

  // Only D = 64 has a second level of partial sums. Other head dimensions skip
  // its stage, which is safe because a pass leaves the pipeline before the
  // next pass's first drain beat is taken. The select takes the code of the
  // last beat taken, from a register of its own with a reset, so an idle drain
  // input cannot steer a beat in the second stage, and the valid flags leave
  // reset known in a netlist simulation.
  assign second_sum = (stage_dcode_q == 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_dcode_q <= '0;
    end else begin
      if (drain_fire) begin
        stage_dcode_q <= meta_in.dcode;
      end
      stage_valid_q <= {
        stage_valid_q[STAGES-2:2],
        second_sum ? stage_valid_q[1] : stage_valid_q[0],
        stage_valid_q[0] && second_sum,
        drain_fire
      };
    end
  end

  always_ff @(posedge clk_i) begin
    stage_meta_q <= {
      stage_meta_q[STAGES-2:2],
      second_sum ? stage_meta_q[1] : stage_meta_q[0],
      stage_meta_q[0],
      meta_in
    };
    if (drain_fire) begin
      in_data_q <= drain_i.data;
      in_acc_q  <= drain_i.acc;
    end
  end

  for (genvar n = 0; n < LANES; n++) begin : g_lane
    ew_merge_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .beat_i     (stage_valid_q[0]),
        .dcode_i    (stage_meta_q[0].dcode),
        .acc_i      (in_acc_q),
        .value_i    (in_data_q[n]),
        .rc_i       (stage_meta_q[2].rc),
        .l_exp_i    (stage_meta_q[2].l_exp),
        .row_nan_i  (stage_meta_q[2].row_nan),
        .row_empty_i(stage_meta_q[2].row_empty),
        .out_valid_i(stage_valid_q[STAGES-1]),
        .out_o      (lane_out[n]),
        .nan_o      (lane_nan[n])
    );
  end

  // ===========================================================================
  // Tail of a pass: LSE beat, end of command, sticky slot state
  // ===========================================================================

  logic                   pass_nonfinite_q;
  logic       [SLOTS-1:0] slot_nonfinite_q;
  logic       [     31:0] slot_detail_q    [SLOTS];
  ew_status_e             tail_status_q;
  logic       [     31:0] tail_detail_q;
  logic                   tail_err_q;
  logic                   pipe_empty;
  logic                   lse_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  ew_job_t                job;
  /* verilator lint_on UNUSEDSIGNAL */
  ew_status_e             end_status;
  logic       [     31:0] end_detail;
  logic                   end_nonfinite;
  logic                   chunk_push;
  logic                   tail_push;

  assign job        = rs_q.job;
  assign pipe_empty = (stage_valid_q == '0);
  assign lse_ready  = (lse_ok_q == '1);
  assign chunk_push = stage_valid_q[STAGES-1] && stage_meta_q[STAGES-1].produce;
  assign tail_push  = ((tail_q == TAIL_LSE) && !tail_err_q) || (tail_q == TAIL_END);
  assign wq_push    = chunk_push || tail_push;

  always_comb begin
    end_status    = slot_status_q[job.cmd];
    end_detail    = slot_detail_q[job.cmd];
    end_nonfinite = slot_nonfinite_q[job.cmd] || (!tail_err_q && pass_nonfinite_q);
    if ((end_status == EW_ST_OK) && tail_err_q) begin
      end_status = tail_status_q;
      end_detail = tail_detail_q;
    end
  end

  assign tail_done = ((tail_q == TAIL_LSE) && !job.cmd_last) || (tail_q == TAIL_END);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q           <= TAIL_IDLE;
      pass_nonfinite_q <= 1'b0;
      slot_nonfinite_q <= '0;
      tail_err_q       <= 1'b0;
      tail_status_q    <= EW_ST_OK;
      tail_detail_q    <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_status_q[s] <= EW_ST_OK;
        slot_detail_q[s] <= '0;
      end
    end else begin
      if (chunk_push && (lane_nan != '0)) begin
        pass_nonfinite_q <= 1'b1;
      end
      case (tail_q)
        TAIL_IDLE: begin
          if (drain_fire && drain_i.last) begin
            tail_q        <= TAIL_WAIT;
            tail_err_q    <= pass_err;
            tail_status_q <= pass_status;
            tail_detail_q <= pass_detail;
          end
        end
        TAIL_WAIT: begin
          if (pipe_empty && lse_ready) begin
            tail_q <= TAIL_LSE;
            if ((rs_q.nan & row_mask(job.rows)) != '0) begin
              pass_nonfinite_q <= 1'b1;
            end
          end
        end
        TAIL_LSE: begin
          tail_q <= job.cmd_last ? TAIL_END : TAIL_IDLE;
        end
        default: begin
          tail_q <= TAIL_IDLE;
        end
      endcase
      if (tail_done) begin
        pass_nonfinite_q <= 1'b0;
        if (job.cmd_last) begin
          slot_status_q[job.cmd]    <= EW_ST_OK;
          slot_detail_q[job.cmd]    <= '0;
          slot_nonfinite_q[job.cmd] <= 1'b0;
        end else begin
          slot_status_q[job.cmd]    <= end_status;
          slot_detail_q[job.cmd]    <= end_detail;
          slot_nonfinite_q[job.cmd] <= end_nonfinite;
        end
      end
    end
  end

  // A pass's row state whose last page a cut has made stale. A cut with no
  // page of its command in the output array can follow the command's last
  // page by a cycle or two, and it leaves that pass's row state alone.
  function automatic logic rowst_stale(input ew_cut_t cut, input ew_job_t pass_job);
    return job_stale(cut, pass_job) && !cut.none && !pass_job.susp;
  endfunction

  function automatic logic [ROWS-1:0] row_mask(input logic [3:0] rows);
    logic [ROWS-1:0] mask;
    for (int r = 0; r < ROWS; r++) begin
      mask[r] = (rows == 4'd0) || (4'(r) < rows);
    end
    return mask;
  endfunction

  // ===========================================================================
  // Write queue
  // ===========================================================================

  entry_t       entry_in;
  logic   [3:0] word;
  entry_t       entry_head;
  logic         wq_in_ready;
  logic         wq_valid;
  logic         wq_pop;

  always_comb begin
    entry_in     = '0;
    entry_in.cmd = job.cmd;
    word         = '0;
    if (chunk_push) begin
      entry_in.kind      = ENTRY_DATA;
      entry_in.addr      = stage_meta_q[STAGES-1].addr;
      entry_in.row_beat  = stage_meta_q[STAGES-1].row_beat;
      entry_in.row_beats = 4'd2 << stage_meta_q[STAGES-1].dcode;
      entry_in.data      = lane_out;
    end else if (tail_q == TAIL_LSE) begin
      entry_in.kind = ENTRY_LSE;
      entry_in.addr = {job.lse_addr[EW_ADDR_W-1:6], 6'd0};
      for (int r = 0; r < ROWS; r++) begin
        if (row_mask(job.rows) [r]) begin
          word = job.lse_addr[5:2] + 4'(r);
          entry_in.data[32*word+:32] = rs_q.nan[r]      ? 32'h7FC0_0000
                                     : !rs_q.m_valid[r] ? 32'hFF80_0000
                                     : lse_q[r];
          entry_in.strb[4*word+:4] = 4'hF;
        end
      end
    end else begin
      entry_in.kind   = ENTRY_END;
      entry_in.status = end_status;
      entry_in.detail = end_detail;
      entry_in.flags  = {7'd0, end_nonfinite};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= WQ_CNT_W'((WQ_CNT_W + 1)'(reserved_q)
                              + (drain_fire ? need : '0)
                              - (WQ_CNT_W + 1)'(wq_push)
                              - ((tail_q == TAIL_LSE) && tail_err_q ? (WQ_CNT_W + 1)'(1) : '0)
                              - ((tail_q == TAIL_LSE) && !job.cmd_last ? (WQ_CNT_W + 1)'(1) : '0));
    end
  end

  ew_fifo #(
      .T    (entry_t),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wq_push),
      .in_ready_o (wq_in_ready),
      .in_i       (entry_in),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_o      (entry_head),
      .count_o    (wq_count)
  );

  // ===========================================================================
  // Write requests
  // ===========================================================================

  logic                    beat_q;
  logic    [          1:0] burst_len_q;
  logic                    out_valid_q;
  wr_req_t                 out_q;
  logic                    load;
  wr_req_t                 request;
  logic    [EW_ADDR_W-1:0] beat_addr;
  logic    [          3:0] row_pos;
  logic    [          3:0] to_boundary;
  logic    [          3:0] to_row_end;
  logic    [          1:0] first_len;

  assign load      = wq_valid && (!out_valid_q || wr_ready_i);
  assign wq_pop    = load && ((entry_head.kind != ENTRY_DATA) || beat_q);
  assign beat_addr = entry_head.addr + (beat_q ? EW_ADDR_W'(BEAT_B) : '0);
  assign row_pos   = {1'b0, entry_head.row_beat} + 4'(beat_q);

  // Bursts break at 256-byte boundaries and at the end of each row
  always_comb begin
    to_boundary  = 4'd4 - {2'b00, beat_addr[7:6]};
    to_row_end   = entry_head.row_beats - row_pos;
    first_len    = 2'((to_boundary < to_row_end) ? to_boundary - 4'd1 : to_row_end - 4'd1);

    request      = '0;
    request.cmd  = entry_head.cmd;
    request.addr = beat_addr;
    case (entry_head.kind)
      ENTRY_DATA: begin
        request.kind = EW_WR_DATA;
        request.first = (row_pos == 4'd0) || (beat_addr[7:6] == 2'd0);
        request.last = (to_row_end == 4'd1) || (beat_addr[7:6] == 2'd3);
        request.len = request.first ? first_len : burst_len_q;
        request.strb = '1;
        request.data  = beat_q ? entry_head.data[EW_DATA_W+:EW_DATA_W]
                               : entry_head.data[EW_DATA_W-1:0];
      end
      ENTRY_LSE: begin
        request.kind  = EW_WR_DATA;
        request.first = 1'b1;
        request.last  = 1'b1;
        request.len   = 2'd0;
        request.strb  = entry_head.strb;
        request.data  = entry_head.data[EW_DATA_W-1:0];
      end
      default: begin
        request.kind   = EW_WR_END;
        request.addr   = '0;
        request.status = entry_head.status;
        request.detail = entry_head.detail;
        request.flags  = entry_head.flags;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        beat_q      <= (entry_head.kind == ENTRY_DATA) && !beat_q;
      end else if (wr_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= request;
      if (request.first) begin
        burst_len_q <= request.len;
      end
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_o       = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_valid_q[0] && stage_valid_q[1]) |-> (stage_meta_q[0].dcode == stage_meta_q[1].dcode));
  a_dcode_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q[0] |-> (stage_dcode_q == stage_meta_q[0].dcode));
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_push |-> wq_in_ready);
  a_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (WQ_CNT_W + 1)'(wq_count) + (WQ_CNT_W + 1)'(reserved_q) <= (WQ_CNT_W + 1)'(WQ_DEPTH));
  a_push_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(chunk_push && (tail_q == TAIL_LSE || tail_q == TAIL_END)));
  a_drain_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_fire |-> (drain_i.job.cmd == rs_q.job.cmd) && (drain_i.job.pass == rs_q.job.pass));
  a_drain_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain_valid_i && !drain_ready_o) |=> drain_valid_i);
  // A row state waiting in merge and finalize belongs to the pass whose drain
  // comes next
  a_rowst_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain_valid_i && !drain_susp && rs_valid_q && (tail_q == TAIL_IDLE))
    |-> (drain_i.job.cmd == rs_q.job.cmd) && (drain_i.job.pass == rs_q.job.pass));
  a_rowst_withdrawn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_withdraw |=> !rs_valid_q && !drain_fire);
  a_rowst_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rowst_valid_i && !rowst_ready_o && !rowst_stale(
      cut_i, rowst_i.job
  )) |=> rowst_valid_i);
  a_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_valid_o && !wr_ready_i) |=> (wr_valid_o && $stable(
      wr_o
  )));
  a_no_susp_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rs_valid_q || wq_push) |-> !job.susp);
  a_susp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (susp_valid_o && !susp_ready_i) |=> susp_valid_o);
  a_lse_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tail_q == TAIL_LSE) |-> (5'(job.lse_addr[5:2]) + 5'(job.rows) <= 5'd16));
`endif

endmodule
