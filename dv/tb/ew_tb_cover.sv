// =============================================================================
// ew_tb_cover.sv
// Test plan cover points, bound into the engine top
// =============================================================================

module ew_tb_cover
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
    parameter int      RS_DEPTH,
    parameter int      RS_PTR_W = (RS_DEPTH > 1) ? $clog2(RS_DEPTH) : 1
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,

    // Ports
    input logic s_axil_awvalid_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_arvalid_i,
    input logic m_axi_rd0_arvalid_o,
    input logic m_axi_rd0_arready_i,
    input logic m_axi_rd0_rvalid_i,
    input logic m_axi_rd0_rlast_i,
    input logic m_axi_rd1_arvalid_o,
    input logic m_axi_rd1_arready_i,
    input logic m_axi_rd1_rvalid_i,
    input logic m_axi_rd1_rlast_i,
    input logic m_axi_wr_awvalid_o,
    input logic m_axi_wr_awready_i,
    input logic m_axi_wr_bvalid_i,
    input logic m_axi_wr_bready_o,

    // Unit interconnect
    input logic            cmd_valid,
    input logic            cmd_ready,
    input ew_cmd_t         cmd,
    input logic            rec_valid,
    input logic            rec_ready,
    input ew_rec_t         rec,
    input logic            rec_done,
    input logic [     1:0] rec_resp,
    input logic            done_valid,
    input logic            done_ready,
    input ew_done_t        done,
    input logic            stat_busy,
    input logic            sched_job_valid,
    input logic            sched_job_ready,
    input ew_job_t         sched_job,
    input logic            susp_req,
    input logic [EW_CMD_W-1:0] susp_cmd,
    input ew_cut_t         cut,
    input logic            stat_resume,
    input logic            hoist_valid,
    input logic            hoist_ready,
    input logic            restore_req_valid,
    input logic            restore_req_ready,
    input ew_job_t         restore_req,
    input logic            restore_valid,
    input logic            restore_ready,
    input logic            restore_last,
    input logic            key_valid,
    input logic            key_ready,
    input ew_kchunk_t      key,
    input logic            val_valid,
    input logic            val_ready,
    input ew_vchunk_t      val,
    input logic            score_valid,
    input logic            score_ready,
    input ew_score_t       score,
    input logic            rowst_valid,
    input logic            rowst_ready,
    input ew_rowstate_t    rowst,
    input logic            stage_page_ready,
    input logic            stage_page_valid,
    input ew_stage_page_t  stage_page,
    input logic [1:0]      stage_done_valid,
    input ew_stage_done_t [1:0] stage_done,
    input logic [1:0]      stage_free_valid,
    input logic [1:0][5:0] stage_free_units,
    input logic            app_ready_valid,
    input ew_app_ready_t   app_ready,
    input logic            scale_req_valid,
    input logic            scale_req_ready,
    input ew_rd_req_t      scale_req,
    input logic [1:0]      scale_rsp_valid,
    input ew_rd_rsp_t [1:0] scale_rsp,

    // Unit state
    input logic [1:0]                                ring_halt,
    input logic [1:0][$clog2(CFG.cmd_slots+1)-1:0]   cmd_credit,
    input logic [$clog2(CFG.cpl_queue+1)-1:0]        cpl_held,
    input logic                                      cring_room,
    input logic [1:0]                                desc_queue_ready,
    input logic [1:0]                                app_queue_ready,
    input logic [5:0]                                app_land_held,
    input logic                                      walker_skid_full,
    input logic                                      fetch_skid_ready,
    input logic                                      fetch_rec_ready,
    input logic [1:0]                                blk_ready,
    input logic [1:0]                                trk_normal_ok,
    input logic [1:0]                                trk_free_ok,
    input logic [1:0][$clog2(CFG.stage_bytes/256+1)-1:0] stage_free,
    input logic                                      hoist_landed,
    input logic                                      hoist_waits,
    input logic                                      scale_queue_ready,
    input logic                                      key_slice_ready,
    input logic                                      score_queue_ready,
    input logic [1:0]                                score_halves,
    input logic                                      rowst_queue_ready,
    input logic                                      write_queue_ready,
    input logic                                      app_skid_ready,
    input logic                                      aw_queue_ready,
    input logic                                      w_queue_ready,
    input logic                                      b_queue_ready,
    input logic [2:0]                                susp_used,
    input logic                                      rs_push,
    input logic                                      rs_save_push,
    input logic                                      rs_push_drop,
    input logic                                      rs_head_drop,
    input logic [RS_DEPTH-1:0]                       rs_drop,
    input logic [RS_PTR_W-1:0]                       rs_wr_ptr,
    input logic                                      row_sum_event,
    input logic                                      row_fill,
    input ew_job_t                                   row_sum_job,
    input logic                                      row_sum_empty
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int SLOTS = 1 << EW_CMD_W;
  localparam int CREDIT_W = $clog2(CFG.cmd_slots + 1);
  localparam int CPL_W = $clog2(CFG.cpl_queue + 1);
  localparam logic [5:0] APP_LAND_DEPTH = 6'd16;

  // ===========================================================================
  // Reset tracking
  // ===========================================================================

  // The first flags are set from an initial block so that the reset at time 0,
  // which finds random state, is not taken for a reset in mid-traffic
  logic       armed;
  logic       busy_before;
  logic       reads_before;
  logic       writes_before;
  logic       susp_before;
  logic       rst_ni_q;
  logic [1:0] up_q;

  initial begin
    armed         = 1'b0;
    busy_before   = 1'b0;
    reads_before  = 1'b0;
    writes_before = 1'b0;
    susp_before   = 1'b0;
    rst_ni_q      = 1'b0;
  end

  always @(posedge clk_i) begin
    rst_ni_q <= rst_ni;
    if (rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= '0;
    end else begin
      up_q <= {up_q[0], 1'b1};
    end
  end

  // Bursts in flight
  logic [7:0] reads_out_q;
  logic [7:0] writes_out_q;
  logic [1:0] ar_fire;
  logic [1:0] r_end;
  logic       aw_fire;
  logic       b_fire;

  assign ar_fire = {m_axi_rd1_arvalid_o && m_axi_rd1_arready_i, m_axi_rd0_arvalid_o && m_axi_rd0_arready_i};
  assign r_end   = {m_axi_rd1_rvalid_i && m_axi_rd1_rlast_i, m_axi_rd0_rvalid_i && m_axi_rd0_rlast_i};
  assign aw_fire = m_axi_wr_awvalid_o && m_axi_wr_awready_i;
  assign b_fire  = m_axi_wr_bvalid_i && m_axi_wr_bready_o;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      reads_out_q  <= '0;
      writes_out_q <= '0;
    end else begin
      reads_out_q  <= reads_out_q + 8'(ar_fire[0]) + 8'(ar_fire[1]) - 8'(r_end[0]) - 8'(r_end[1]);
      writes_out_q <= writes_out_q + 8'(aw_fire) - 8'(b_fire);
    end
  end

  // ===========================================================================
  // Command and task tracking
  // ===========================================================================

  logic              accept;
  logic              job_fire;
  logic              score_fire;
  logic              done_fire;
  logic              rec_fire;
  logic [SLOTS-1:0]  fp8_slot_q;
  logic [SLOTS-1:0]  emitting_q;
  logic              seeking_q;
  logic              susp_open_q;
  logic              high_wait_q;
  logic [EW_CMD_W-1:0] high_slot_q;
  logic              cut_valid_q;
  logic              restoring_q;

  assign accept     = cmd_valid && cmd_ready;
  assign job_fire   = sched_job_valid && sched_job_ready && !sched_job.susp;
  assign score_fire = score_valid && score_ready && !score.job.susp && !job_stale(cut, score.job);
  assign done_fire  = done_valid && done_ready;
  assign rec_fire   = rec_valid && rec_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fp8_slot_q  <= '0;
      emitting_q  <= '0;
      seeking_q   <= 1'b0;
      susp_open_q <= 1'b0;
      high_wait_q <= 1'b0;
      high_slot_q <= '0;
      cut_valid_q <= 1'b0;
      restoring_q <= 1'b0;
    end else begin
      cut_valid_q <= cut.valid;

      // A restore with an image to move runs from the store's request
      // handshake to the image's last beat, and a new cut abandons it
      if (restore_req_valid && restore_req_ready
          && (!restore_req.part_first || restore_req.susp_bank)) begin
        restoring_q <= 1'b1;
      end else if ((restore_valid && restore_ready && restore_last) || susp_req) begin
        restoring_q <= 1'b0;
      end
      if (accept) begin
        fp8_slot_q[cmd.slot] <= cmd.desc.fp8;
        emitting_q[cmd.slot] <= 1'b1;
      end
      if (job_fire && sched_job.cmd_last) begin
        emitting_q[sched_job.cmd] <= 1'b0;
      end

      // The scheduler seeks the resume point from the resume pulse to the
      // first job of the resumed task
      if (stat_resume) begin
        seeking_q <= 1'b1;
      end else if (susp_req || (job_fire && sched_job.resume)) begin
        seeking_q <= 1'b0;
      end

      if (susp_req) begin
        susp_open_q <= 1'b1;
      end else if (stat_resume || (done_fire && (done.cmd == susp_cmd))) begin
        susp_open_q <= 1'b0;
      end

      // A high command accepted and not yet started
      if (accept && cmd.high) begin
        high_wait_q <= 1'b1;
        high_slot_q <= cmd.slot;
      end else if (job_fire && sched_job.high && (sched_job.cmd == high_slot_q)) begin
        high_wait_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      busy_before   <= armed && stat_busy;
      reads_before  <= armed && (reads_out_q != '0);
      writes_before <= armed && (writes_out_q != '0);
      susp_before   <= armed && susp_open_q;
    end
  end

  // ===========================================================================
  // Partition tracking
  // ===========================================================================

  // Rows that see a token of the running partition, per command slot
  logic [SLOTS-1:0][EW_ROWS-1:0] part_seen_q;
  logic [EW_ROWS-1:0]            part_seen;
  logic [EW_ROWS-1:0]            rows_on;
  logic                          part_end;

  assign rows_on   = EW_ROWS'((9'd1 << score.job.rows) - 9'd1);
  assign part_seen = (((score.tok == '0) && score.job.part_first) ? '0 : part_seen_q[score.job.cmd])
                   | (score.vis & rows_on);
  assign part_end  = score_fire && (score.tok == 4'(EW_TOKENS - 1)) && score.job.part_last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      part_seen_q <= '0;
    end else if (score_fire) begin
      part_seen_q[score.job.cmd] <= part_seen;
    end
  end

  // ===========================================================================
  // Chunk contents
  // ===========================================================================

  function automatic logic chunk_nan(input ew_chunk_t data);
    for (int i = 0; i < EW_LANES; i++) begin
      if ((data[i][14:7] == 8'hFF) && (data[i][6:0] != '0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic key_fire;
  logic val_fire;

  assign key_fire = key_valid && key_ready && !key.nodata && key.job.fp8;
  assign val_fire = val_valid && val_ready && !val.nodata && val.job.fp8;

  // ===========================================================================
  // Record fields
  // ===========================================================================

  logic [ 7:0] rec_status;
  logic [ 7:0] rec_flags;
  logic [31:0] rec_detail;
  logic [31:0] rec_sat;

  assign rec_status = rec.record[23:16];
  assign rec_flags  = rec.record[31:24];
  assign rec_detail = rec.record[63:32];
  assign rec_sat    = rec.record[95:64];

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================

  logic [17:0] ctx_len;
  logic [13:0] app_first_page;
  logic [13:0] app_last_page;
  logic signed [33:0] window_start;

  assign ctx_len        = cmd.desc.len[17:0];
  assign app_first_page = 14'((ctx_len - 18'(cmd.desc.tokens)) >> 4);
  assign app_last_page  = 14'((ctx_len - 18'd1) >> 4);
  assign window_start   = 34'(ctx_len) - 34'(cmd.desc.tokens) - 34'(cmd.desc.window) + 34'sd1;

  // ===========================================================================
  // Staging units
  // ===========================================================================

  // Each side's units form a ring, allocated in fetch order and freed in
  // consumption order, so the oldest unit is tracked from the free pulses
  localparam int UNITS = 1 << EW_UNIT_W;

  logic [1:0][EW_UNIT_W-1:0]             free_ptr_q;
  logic [1:0][UNITS-1:0]                 unit_open_q;
  logic [1:0][UNITS-1:0][EW_CMD_W-1:0]   unit_cmd_q;
  logic [1:0][UNITS-1:0][EW_PASS_W-1:0]  unit_pass_q;
  logic [1:0][UNITS-1:0][EW_LPAGE_W-1:0] unit_lpage_q;
  logic [1:0][UNITS-1:0]                 unit_high_q;
  logic [UNITS-1:0]                      unit_lead_q;
  logic [UNITS-1:0]                      unit_tail_q;
  logic [SLOTS-1:0]                      staged_q;
  logic                                  page_fire;

  assign page_fire = stage_page_valid && stage_page_ready && (stage_page.unit_count != '0);

  function automatic logic in_ring(input logic [EW_UNIT_W-1:0] unit,
                                   input logic [EW_UNIT_W-1:0] first, input logic [5:0] count);
    logic [EW_UNIT_W-1:0] offset;
    offset = unit - first;
    return offset < EW_UNIT_W'(count);
  endfunction

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      free_ptr_q  <= '0;
      unit_open_q <= '0;
      staged_q    <= '0;
    end else begin
      for (int side = 0; side < 2; side++) begin
        if (stage_free_valid[side]) begin
          for (int u = 0; u < UNITS; u++) begin
            if (in_ring(EW_UNIT_W'(u), free_ptr_q[side], stage_free_units[side])) begin
              unit_open_q[side][u] <= 1'b0;
            end
          end
          free_ptr_q[side] <= free_ptr_q[side] + EW_UNIT_W'(stage_free_units[side]);
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (stage_done_valid[port]) unit_open_q[stage_done[port].side][stage_done[port].unit] <= 1'b0;
      end
      if (page_fire) begin
        for (int i = 0; i < 32; i++) begin
          if (6'(i) < stage_page.unit_count) begin
            unit_open_q[0][stage_page.k_unit+EW_UNIT_W'(i)] <= 1'b1;
            unit_open_q[1][stage_page.v_unit+EW_UNIT_W'(i)] <= 1'b1;
          end
        end
      end
      if (stage_page_valid && stage_page_ready && !stage_page.job.susp) begin
        staged_q[stage_page.job.cmd] <= 1'b1;
      end
      if (accept) staged_q[cmd.slot] <= 1'b0;
    end
  end

  // Owner of each unit, kept until the unit is given to another page
  always_ff @(posedge clk_i) begin
    if (page_fire) begin
      for (int i = 0; i < 32; i++) begin
        if (6'(i) < stage_page.unit_count) begin
          for (int side = 0; side < 2; side++) begin
            logic [EW_UNIT_W-1:0] u;
            u = (side == 0) ? stage_page.k_unit + EW_UNIT_W'(i) : stage_page.v_unit + EW_UNIT_W'(i);
            unit_cmd_q[side][u]   <= stage_page.job.cmd;
            unit_pass_q[side][u]  <= stage_page.job.pass;
            unit_lpage_q[side][u] <= stage_page.job.lpage;
            unit_high_q[side][u]  <= stage_page.job.high;
          end
          unit_lead_q[stage_page.k_unit+EW_UNIT_W'(i)] <= stage_page.job.part_first
                                                        && (stage_page.job.part == '0);
          unit_tail_q[stage_page.v_unit+EW_UNIT_W'(i)] <= stage_page.job.pass_last;
        end
      end
    end
  end

  function automatic logic unit_stale(input logic side, input logic [EW_UNIT_W-1:0] u);
    logic later;
    later = (unit_pass_q[side][u] > cut.pass)
          || ((unit_pass_q[side][u] == cut.pass) && (unit_lpage_q[side][u] > cut.lpage));
    return cut.valid && !unit_high_q[side][u] && (unit_cmd_q[side][u] == cut.cmd)
        && (cut.none || later);
  endfunction

  function automatic logic same_page(input logic side, input logic [EW_UNIT_W-1:0] a,
                                     input logic [EW_UNIT_W-1:0] b);
    return (unit_cmd_q[side][a] == unit_cmd_q[side][b])
        && (unit_pass_q[side][a] == unit_pass_q[side][b])
        && (unit_lpage_q[side][a] == unit_lpage_q[side][b]);
  endfunction

  // An error on the key block of a pass's first page while a value block of
  // the previous pass's last page has not landed
  logic [1:0] lead_err;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic [EW_UNIT_W-1:0] u;
      logic                 behind;
      u      = stage_done[port].unit;
      behind = 1'b0;
      for (int v = 0; v < UNITS; v++) begin
        behind |= unit_open_q[1][v] && unit_tail_q[v] && (unit_cmd_q[1][v] == unit_cmd_q[0][u])
                && (unit_pass_q[1][v] + EW_PASS_W'(1) == unit_pass_q[0][u]);
      end
      lead_err[port] = stage_done_valid[port] && !stage_done[port].side && !stage_done[port].stale
                     && (stage_done[port].resp != EW_RESP_OKAY) && unit_lead_q[u]
                     && (unit_pass_q[0][u] != '0) && behind;
    end
  end

  // A done record of a stale page's unit in the first cycle of the cut, with
  // that page the oldest one held on its side. The staging buffer releases
  // such a page in that cycle, and the fetch engine drops every later done
  // record of it.
  logic [1:0] done_released;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic                 side;
      logic [EW_UNIT_W-1:0] u;
      side = stage_done[port].side;
      u    = stage_done[port].unit;
      done_released[port] = stage_done_valid[port] && !stage_done[port].stale && cut.valid
                          && !cut_valid_q && unit_open_q[side][u] && unit_stale(side, u)
                          && same_page(side, u, free_ptr_q[side]);
    end
  end

  // ===========================================================================
  // Scale reads
  // ===========================================================================

  localparam int TAGS = 1 << EW_TAG_W;

  logic [TAGS-1:0]                 scale_open_q;
  logic [TAGS-1:0][EW_ADDR_W-7:0]  scale_line_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      scale_open_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (scale_rsp_valid[port] && scale_rsp[port].last) scale_open_q[scale_rsp[port].tag] <= 1'b0;
      end
      if (scale_req_valid && scale_req_ready) scale_open_q[scale_req.tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_req_valid && scale_req_ready) begin
      scale_line_q[scale_req.tag] <= scale_req.addr[EW_ADDR_W-1:6];
    end
  end

  // Only the job's scale fields and the line bits of the entry are used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic scale_waiting(input ew_job_t job);
    logic [EW_ADDR_W-1:0] entry;
    logic                 found;
    entry = job.scale_base + (EW_ADDR_W'(job.ppage) << job.scale_shift);
    found = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      found |= scale_open_q[t] && (scale_line_q[t] == entry[EW_ADDR_W-1:6]);
    end
    return found;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The single token that retires a stale page on each side
  logic key_stale_end;
  logic val_stale_end;

  assign key_stale_end = key_valid && key_ready && key.nodata && key.tok_end
                       && (key.tok == 4'(EW_TOKENS - 1)) && !key.job.susp && job_stale(cut, key.job);
  assign val_stale_end = val_valid && val_ready && val.nodata && val.tok_end
                       && (val.tok == 4'(EW_TOKENS - 1)) && !val.job.susp && job_stale(cut, val.job);

  // ===========================================================================
  // Restores and resumed commands
  // ===========================================================================

  logic [EW_CMD_W-1:0] restore_cmd_q;
  logic [SLOTS-1:0]    resumed_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      restore_cmd_q <= '0;
      resumed_q     <= '0;
    end else begin
      if (restore_req_valid && restore_req_ready) restore_cmd_q <= restore_req.cmd;
      if (job_fire && sched_job.resume) resumed_q[sched_job.cmd] <= 1'b1;
      if (accept) resumed_q[cmd.slot] <= 1'b0;
    end
  end

  // ===========================================================================
  // Row state FIFO of the softmax unit
  // ===========================================================================

  // Entries held, from the pushes and from the head leaving or being
  // dropped. The save's row state takes a slot of the same FIFO, so its push
  // and its handshake are counted too, or the read pointer would fall one
  // slot behind after every save. A cut marks entries that have already left
  // as well, so a mark counts only on a held entry.
  localparam int RS_COUNT_W = $clog2(RS_DEPTH + 1);

  logic [RS_COUNT_W-1:0] rs_count_q;
  logic [  RS_PTR_W-1:0] rs_rd_ptr_q;
  logic [  RS_DEPTH-1:0] rs_held;
  logic [  RS_DEPTH-1:0] rs_held_q;
  logic [  RS_DEPTH-1:0] rs_written_q;
  logic [  RS_DEPTH-1:0] rs_drop_q;
  logic                  rs_in;
  logic                  rs_pop;

  assign rs_in  = rs_push || rs_save_push;
  assign rs_pop = (rowst_valid && rowst_ready) || rs_head_drop;

  always_comb begin
    for (int s = 0; s < RS_DEPTH; s++) begin
      int offset;
      offset     = (s >= int'(rs_rd_ptr_q)) ? s - int'(rs_rd_ptr_q) : s + RS_DEPTH - int'(rs_rd_ptr_q);
      rs_held[s] = offset < int'(rs_count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rs_count_q   <= '0;
      rs_rd_ptr_q  <= '0;
      rs_held_q    <= '0;
      rs_written_q <= '0;
      rs_drop_q    <= '0;
    end else begin
      rs_count_q <= rs_count_q + RS_COUNT_W'(rs_in) - RS_COUNT_W'(rs_pop);
      if (rs_pop) rs_rd_ptr_q <= (rs_rd_ptr_q == RS_PTR_W'(RS_DEPTH - 1)) ? '0 : rs_rd_ptr_q + 1'b1;
      rs_held_q    <= rs_held;
      rs_written_q <= rs_in ? RS_DEPTH'(1) << rs_wr_ptr : '0;
      rs_drop_q    <= rs_drop;
    end
  end

  // ===========================================================================
  // Live sum at a first page
  // ===========================================================================

  // The row sum's token index trails its page record by one event, so a
  // page's first event is taken from a change of the page record, with the
  // sum's state before that event
  typedef struct packed {
    logic [EW_CMD_W-1:0]   cmd;
    logic                  high;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
  } sum_page_t;

  sum_page_t   sum_page;
  sum_page_t   sum_page_q;
  logic        sum_page_valid_q;
  logic        sum_page_start;
  logic        first_open_sum;
  int unsigned first_open_hits;

  assign sum_page       = '{cmd: row_sum_job.cmd, high: row_sum_job.high, pass: row_sum_job.pass,
                            lpage: row_sum_job.lpage};
  assign sum_page_start = row_sum_event && !row_fill && (!sum_page_valid_q || (sum_page != sum_page_q));
  assign first_open_sum = sum_page_start && row_sum_job.part_first && !row_sum_job.susp
                        && !row_sum_empty;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sum_page_q       <= '0;
      sum_page_valid_q <= 1'b0;
      first_open_hits  <= 0;
    end else begin
      if (row_sum_event) begin
        sum_page_q       <= sum_page;
        sum_page_valid_q <= !row_fill;
      end
      if (first_open_sum) first_open_hits <= first_open_hits + 1;
    end
  end

  // ===========================================================================
  // Mask modes and shapes
  // ===========================================================================

  // verilog_format: off
  cp_mask_none : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.mask_mode == EW_MASK_NONE) && !cmd.desc.window_en);
  cp_mask_causal : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.mask_mode == EW_MASK_CAUSAL) && !cmd.desc.window_en);
  cp_mask_tree : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.mask_mode == EW_MASK_TREE) && !cmd.desc.window_en);
  cp_mask_window : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.mask_mode == EW_MASK_NONE) && cmd.desc.window_en);
  cp_mask_window_causal : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.mask_mode == EW_MASK_CAUSAL) && cmd.desc.window_en);
  cp_mask_window_tree : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.mask_mode == EW_MASK_TREE) && cmd.desc.window_en);
  cp_mask_window_mid : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && cmd.desc.window_en && (window_start > 0) && (window_start[3:0] != '0));
  cp_mask_window_wide : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && cmd.desc.window_en && (window_start <= 0));
  cp_mask_row_unseen : cover property (@(posedge clk_i) disable iff (!rst_n)
    rowst_valid && rowst_ready && !rowst.job.susp
    && ((~rowst.m_valid & EW_ROWS'((9'd1 << rowst.job.rows) - 9'd1)) != '0));

  cp_ctx_one : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (ctx_len == 18'd1));
  cp_ctx_tail_one : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (ctx_len > 18'd16) && (ctx_len[3:0] == 4'd1));

  cp_dim_64_bf16 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.dcode == 2'd0) && !cmd.desc.fp8);
  cp_dim_128_bf16 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.dcode == 2'd1) && !cmd.desc.fp8);
  cp_dim_256_bf16 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.dcode == 2'd2) && !cmd.desc.fp8);
  cp_dim_64_fp8 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.dcode == 2'd0) && cmd.desc.fp8);
  cp_dim_128_fp8 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.dcode == 2'd1) && cmd.desc.fp8);
  cp_dim_256_fp8 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && (cmd.desc.dcode == 2'd2) && cmd.desc.fp8);

`define EW_CP_SHAPE(g, t) \
  cp_shape_g``g``_t``t : cover property (@(posedge clk_i) disable iff (!rst_n) \
    accept && (cmd.desc.groups == 4'(g)) && (cmd.desc.tokens == 4'(t)));

  `EW_CP_SHAPE(1, 1) `EW_CP_SHAPE(1, 2) `EW_CP_SHAPE(1, 3) `EW_CP_SHAPE(1, 4)
  `EW_CP_SHAPE(1, 5) `EW_CP_SHAPE(1, 6) `EW_CP_SHAPE(1, 7) `EW_CP_SHAPE(1, 8)
  `EW_CP_SHAPE(2, 1) `EW_CP_SHAPE(2, 2) `EW_CP_SHAPE(2, 3) `EW_CP_SHAPE(2, 4)
  `EW_CP_SHAPE(2, 5) `EW_CP_SHAPE(2, 6) `EW_CP_SHAPE(2, 7) `EW_CP_SHAPE(2, 8)
  `EW_CP_SHAPE(3, 1) `EW_CP_SHAPE(3, 2) `EW_CP_SHAPE(3, 3) `EW_CP_SHAPE(3, 4)
  `EW_CP_SHAPE(3, 5) `EW_CP_SHAPE(3, 6) `EW_CP_SHAPE(3, 7) `EW_CP_SHAPE(3, 8)
  `EW_CP_SHAPE(4, 1) `EW_CP_SHAPE(4, 2) `EW_CP_SHAPE(4, 3) `EW_CP_SHAPE(4, 4)
  `EW_CP_SHAPE(4, 5) `EW_CP_SHAPE(4, 6) `EW_CP_SHAPE(4, 7) `EW_CP_SHAPE(4, 8)
  `EW_CP_SHAPE(5, 1) `EW_CP_SHAPE(5, 2) `EW_CP_SHAPE(5, 3) `EW_CP_SHAPE(5, 4)
  `EW_CP_SHAPE(5, 5) `EW_CP_SHAPE(5, 6) `EW_CP_SHAPE(5, 7) `EW_CP_SHAPE(5, 8)
  `EW_CP_SHAPE(6, 1) `EW_CP_SHAPE(6, 2) `EW_CP_SHAPE(6, 3) `EW_CP_SHAPE(6, 4)
  `EW_CP_SHAPE(6, 5) `EW_CP_SHAPE(6, 6) `EW_CP_SHAPE(6, 7) `EW_CP_SHAPE(6, 8)
  `EW_CP_SHAPE(7, 1) `EW_CP_SHAPE(7, 2) `EW_CP_SHAPE(7, 3) `EW_CP_SHAPE(7, 4)
  `EW_CP_SHAPE(7, 5) `EW_CP_SHAPE(7, 6) `EW_CP_SHAPE(7, 7) `EW_CP_SHAPE(7, 8)
  `EW_CP_SHAPE(8, 1) `EW_CP_SHAPE(8, 2) `EW_CP_SHAPE(8, 3) `EW_CP_SHAPE(8, 4)
  `EW_CP_SHAPE(8, 5) `EW_CP_SHAPE(8, 6) `EW_CP_SHAPE(8, 7) `EW_CP_SHAPE(8, 8)

`undef EW_CP_SHAPE

  // ===========================================================================
  // FP8 NaN and append saturation
  // ===========================================================================

  cp_fp8_nan_key : cover property (@(posedge clk_i) disable iff (!rst_n)
    key_fire && chunk_nan(key.data));
  cp_fp8_nan_value : cover property (@(posedge clk_i) disable iff (!rst_n)
    val_fire && chunk_nan(val.data));
  cp_fp8_nonfinite_flag : cover property (@(posedge clk_i) disable iff (!rst_n)
    done_fire && fp8_slot_q[done.cmd] && done.flags[EW_CF_NONFINITE]);
  cp_append_saturated : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && rec_flags[EW_CF_SATURATED] && (rec_sat != '0));

  // ===========================================================================
  // Appends
  // ===========================================================================

  cp_append_bf16 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && cmd.desc.append && !cmd.desc.fp8);
  cp_append_fp8 : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && cmd.desc.append && cmd.desc.fp8);
  cp_append_two_pages : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && cmd.desc.append && (app_first_page != app_last_page));
  cp_append_two_lines : cover property (@(posedge clk_i) disable iff (!rst_n)
    accept && cmd.desc.append && (app_first_page[13:4] != app_last_page[13:4]));

  // ===========================================================================
  // Partitions
  // ===========================================================================

  cp_part_boundary : cover property (@(posedge clk_i) disable iff (!rst_n)
    part_end && !score.job.pass_last);
  cp_part_one_page : cover property (@(posedge clk_i) disable iff (!rst_n)
    job_fire && sched_job.part_first && sched_job.part_last && !sched_job.pass_last);
  cp_part_masked_row : cover property (@(posedge clk_i) disable iff (!rst_n)
    part_end && !(score.job.part_first && score.job.pass_last) && (part_seen != rows_on));
  cp_part_masked_all : cover property (@(posedge clk_i) disable iff (!rst_n)
    part_end && !(score.job.part_first && score.job.pass_last) && (part_seen == '0));
  cp_pass_second : cover property (@(posedge clk_i) disable iff (!rst_n)
    job_fire && (sched_job.pass != '0));

  // ===========================================================================
  // Preemption
  // ===========================================================================

  cp_preempt_streaming : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_req && emitting_q[susp_cmd] && !seeking_q);
  cp_preempt_drained : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_req && !emitting_q[susp_cmd]);
  cp_preempt_seek : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_req && seeking_q);
  cp_preempt_restore : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_req && (restore_req_valid || restoring_q));
  cp_preempt_reads_out : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_req && (reads_out_q != '0));
  cp_preempt_fp8 : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_req && fp8_slot_q[susp_cmd]);

  cp_cut_none : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && cut.none);
  cp_cut_kept : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && !cut.none && cut.kept);
  cp_cut_mid_part : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && !cut.none && !cut.part_last);
  cp_cut_part_end : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && !cut.none && cut.part_last && !cut.pass_last);
  cp_cut_pass_end : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && !cut.none && cut.pass_last && !cut.cmd_last);
  cp_cut_cmd_end : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && !cut.none && cut.cmd_last);
  cp_cut_later_part : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && !cut.none && (cut.part != '0));
  cp_cut_later_pass : cover property (@(posedge clk_i) disable iff (!rst_n)
    cut.valid && !cut_valid_q && !cut.none && (cut.pass != '0));

  cp_resume : cover property (@(posedge clk_i) disable iff (!rst_n)
    job_fire && sched_job.resume);
  cp_resume_bank : cover property (@(posedge clk_i) disable iff (!rst_n)
    job_fire && sched_job.resume && sched_job.susp_bank);
  cp_resume_starved : cover property (@(posedge clk_i) disable iff (!rst_n)
    stat_resume && high_wait_q);

  // First-key buffer busy when the next high command asks for it, and loaded
  // while its page still waits for staging units
  cp_hoist_wait : cover property (@(posedge clk_i) disable iff (!rst_n)
    hoist_valid && !hoist_ready && up_q[1]);
  cp_hoist_held : cover property (@(posedge clk_i) disable iff (!rst_n)
    hoist_landed && hoist_waits);

  // The next command cut while the resumed one restores, and the resumed
  // one's last page finishing under that cut
  cp_cut_next_restore : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_req && restoring_q && (susp_cmd != restore_cmd_q));
  cp_cut_next_last_page : cover property (@(posedge clk_i) disable iff (!rst_n)
    val_valid && val_ready && val.tok_end && (val.tok == 4'(EW_TOKENS - 1)) && !val.job.susp
    && val.job.cmd_last && resumed_q[val.job.cmd] && cut.valid && (cut.cmd != val.job.cmd));

  // A row state withdrawn while still in the sum (marked as it is pushed), one
  // marked while the FIFO holds it, and a withdrawn entry leaving the FIFO
  cp_rowst_drop_sum : cover property (@(posedge clk_i) disable iff (!rst_n)
    rs_push && rs_push_drop);
  cp_rowst_drop_fifo : cover property (@(posedge clk_i) disable iff (!rst_n)
    (rs_drop & ~rs_drop_q & rs_held_q & ~rs_written_q) != '0);
  cp_rowst_drop_head : cover property (@(posedge clk_i) disable iff (!rst_n)
    rs_head_drop);
  // A partition's first page entering the row sum while the sum still holds
  // a running value
  cp_first_page_open_sum : cover property (@(posedge clk_i) disable iff (!rst_n)
    first_open_sum);

  // A done record arriving as its stale page is released, and a stale FP8
  // page retired before its scale entry has landed
  cp_stale_done_release : cover property (@(posedge clk_i) disable iff (!rst_n)
    done_released != '0);
  cp_stale_scale_open : cover property (@(posedge clk_i) disable iff (!rst_n)
    (key_stale_end && key.job.fp8 && scale_waiting(key.job))
    || (val_stale_end && val.job.fp8 && scale_waiting(val.job)));

  // ===========================================================================
  // Completion status and detail
  // ===========================================================================

  cp_status_ok : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && (rec_status == 8'(EW_ST_OK)));
  cp_status_pagefault_first_line : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && (rec_status == 8'(EW_ST_PAGEFAULT)) && (rec_detail < 32'd16));
  cp_status_pagefault_later_line : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && (rec_status == 8'(EW_ST_PAGEFAULT)) && (rec_detail >= 32'd16));
  cp_status_read_slverr : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && (rec_status == 8'(EW_ST_RDERR)) && (rec_detail == 32'(EW_RESP_SLVERR)));
  cp_status_read_decerr : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && (rec_status == 8'(EW_ST_RDERR)) && (rec_detail == 32'(EW_RESP_DECERR)));
  cp_status_write_slverr : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && (rec_status == 8'(EW_ST_WRERR)) && (rec_detail == 32'(EW_RESP_SLVERR)));
  cp_status_write_decerr : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_fire && (rec_status == 8'(EW_ST_WRERR)) && (rec_detail == 32'(EW_RESP_DECERR)));

`define EW_CP_RULE(n) \
  cp_status_invalid_rule``n : cover property (@(posedge clk_i) disable iff (!rst_n) \
    rec_fire && (rec_status == 8'(EW_ST_INVALID)) && rec_detail[n]);

  `EW_CP_RULE(0) `EW_CP_RULE(1) `EW_CP_RULE(2) `EW_CP_RULE(3)
  `EW_CP_RULE(4) `EW_CP_RULE(5) `EW_CP_RULE(6) `EW_CP_RULE(7)
  `EW_CP_RULE(8) `EW_CP_RULE(9) `EW_CP_RULE(10)

`undef EW_CP_RULE

  cp_err_desc_normal : cover property (@(posedge clk_i) disable iff (!rst_n) ring_halt[0]);
  cp_err_desc_high : cover property (@(posedge clk_i) disable iff (!rst_n) ring_halt[1]);
  cp_err_record_write : cover property (@(posedge clk_i) disable iff (!rst_n)
    rec_done && (rec_resp != EW_RESP_OKAY));

  // A failing key burst of a later pass's first page while the previous
  // pass's last values are still in flight, and an append failing before its
  // command has a staging page
  cp_err_lead_behind : cover property (@(posedge clk_i) disable iff (!rst_n)
    lead_err != '0);
  cp_err_app_unstaged_normal : cover property (@(posedge clk_i) disable iff (!rst_n)
    app_ready_valid && app_ready.fail && !app_ready.high && !staged_q[app_ready.cmd]);
  cp_err_app_unstaged_high : cover property (@(posedge clk_i) disable iff (!rst_n)
    app_ready_valid && app_ready.fail && app_ready.high && !staged_q[app_ready.cmd]);

  // ===========================================================================
  // FIFOs and credit counters at full
  // ===========================================================================

  cp_full_desc_queue_normal : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !desc_queue_ready[0]);
  cp_full_desc_queue_high : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !desc_queue_ready[1]);
  cp_full_cmd_credits : cover property (@(posedge clk_i) disable iff (!rst_n)
    (cmd_credit[0] + cmd_credit[1]) == CREDIT_W'(CFG.cmd_slots));
  cp_full_cmd_credits_normal : cover property (@(posedge clk_i) disable iff (!rst_n)
    cmd_credit[0] == CREDIT_W'(CFG.cmd_slots - 1));
  cp_full_cpl_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    cpl_held == CPL_W'(CFG.cpl_queue));
  cp_full_cpl_ring : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !cring_room);
  cp_full_app_queue_normal : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !app_queue_ready[0]);
  cp_full_app_queue_high : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !app_queue_ready[1]);
  cp_full_app_land : cover property (@(posedge clk_i) disable iff (!rst_n)
    app_land_held == APP_LAND_DEPTH);
  cp_full_walker_skid : cover property (@(posedge clk_i) disable iff (!rst_n)
    walker_skid_full);
  cp_full_fetch_skid : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !fetch_skid_ready);
  cp_full_fetch_records : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !fetch_rec_ready);
  cp_full_blk_queue_port0 : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !blk_ready[0]);
  cp_full_blk_queue_port1 : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !blk_ready[1]);
  cp_full_tracker_normal_port0 : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !trk_normal_ok[0]);
  cp_full_tracker_normal_port1 : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !trk_normal_ok[1]);
  cp_full_tracker_port0 : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !trk_free_ok[0]);
  cp_full_tracker_port1 : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !trk_free_ok[1]);
  cp_full_stage_keys : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && (stage_free[0] == '0));
  cp_full_stage_values : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && (stage_free[1] == '0));
  cp_full_stage_pages : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !stage_page_ready);
  cp_full_scale_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !scale_queue_ready);
  cp_full_key_slice : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !key_slice_ready);
  cp_full_score_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !score_queue_ready);
  cp_full_page_scores : cover property (@(posedge clk_i) disable iff (!rst_n)
    score_halves == 2'b11);
  cp_full_rowstate_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !rowst_queue_ready);
  cp_full_write_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !write_queue_ready);
  cp_full_append_skid : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !app_skid_ready);
  cp_full_aw_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !aw_queue_ready);
  cp_full_w_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !w_queue_ready);
  cp_full_b_queue : cover property (@(posedge clk_i) disable iff (!rst_n)
    up_q[1] && !b_queue_ready);
  cp_full_susp_two : cover property (@(posedge clk_i) disable iff (!rst_n)
    $countones(susp_used) == 2);
  cp_full_susp_store : cover property (@(posedge clk_i) disable iff (!rst_n)
    susp_used == 3'b111);

  // ===========================================================================
  // Reset
  // ===========================================================================

  cp_reset_busy : cover property (@(posedge clk_i) !rst_ni && busy_before);
  cp_reset_reads_out : cover property (@(posedge clk_i) !rst_ni && reads_before);
  cp_reset_writes_out : cover property (@(posedge clk_i) !rst_ni && writes_before);
  cp_reset_suspended : cover property (@(posedge clk_i) !rst_ni && susp_before);
  cp_csr_read_first_cycle : cover property (@(posedge clk_i)
    armed && rst_ni && !rst_ni_q && s_axil_arvalid_i);
  cp_csr_write_first_cycle : cover property (@(posedge clk_i)
    armed && rst_ni && !rst_ni_q && (s_axil_awvalid_i || s_axil_wvalid_i));
  cp_csr_read_first_live : cover property (@(posedge clk_i)
    armed && rst_n && !up_q[0] && s_axil_arvalid_i);
  // verilog_format: on

endmodule

bind ew_top ew_tb_cover #(
    .CFG     (CFG),
    .RS_DEPTH($bits(u_softmax.u_row.rs_drop_q))
) u_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .rst_n              (rst_n),
    .s_axil_awvalid_i   (s_axil_awvalid_i),
    .s_axil_wvalid_i    (s_axil_wvalid_i),
    .s_axil_arvalid_i   (s_axil_arvalid_i),
    .m_axi_rd0_arvalid_o(m_axi_rd0_arvalid_o),
    .m_axi_rd0_arready_i(m_axi_rd0_arready_i),
    .m_axi_rd0_rvalid_i (m_axi_rd0_rvalid_i),
    .m_axi_rd0_rlast_i  (m_axi_rd0_rlast_i),
    .m_axi_rd1_arvalid_o(m_axi_rd1_arvalid_o),
    .m_axi_rd1_arready_i(m_axi_rd1_arready_i),
    .m_axi_rd1_rvalid_i (m_axi_rd1_rvalid_i),
    .m_axi_rd1_rlast_i  (m_axi_rd1_rlast_i),
    .m_axi_wr_awvalid_o (m_axi_wr_awvalid_o),
    .m_axi_wr_awready_i (m_axi_wr_awready_i),
    .m_axi_wr_bvalid_i  (m_axi_wr_bvalid_i),
    .m_axi_wr_bready_o  (m_axi_wr_bready_o),
    .cmd_valid          (cmd_valid),
    .cmd_ready          (cmd_ready),
    .cmd                (cmd),
    .rec_valid          (rec_valid),
    .rec_ready          (rec_ready),
    .rec                (rec),
    .rec_done           (rec_done),
    .rec_resp           (rec_resp),
    .done_valid         (done_valid),
    .done_ready         (done_ready),
    .done               (done),
    .stat_busy          (stat_busy),
    .sched_job_valid    (sched_job_valid),
    .sched_job_ready    (sched_job_ready),
    .sched_job          (sched_job),
    .susp_req           (susp_req),
    .susp_cmd           (susp_cmd),
    .cut                (cut),
    .stat_resume        (stat_resume),
    .hoist_valid        (hoist_valid),
    .hoist_ready        (hoist_ready),
    .restore_req_valid  (restore_req_valid),
    .restore_req_ready  (restore_req_ready),
    .restore_req        (restore_req),
    .restore_valid      (restore_valid),
    .restore_ready      (restore_ready),
    .restore_last       (restore_last),
    .key_valid          (key_valid),
    .key_ready          (key_ready),
    .key                (key),
    .val_valid          (val_valid),
    .val_ready          (val_ready),
    .val                (val),
    .score_valid        (score_valid),
    .score_ready        (score_ready),
    .score              (score),
    .rowst_valid        (rowst_valid),
    .rowst_ready        (rowst_ready),
    .rowst              (rowst),
    .stage_page_ready   (stage_page_ready),
    .stage_page_valid   (stage_page_valid),
    .stage_page         (stage_page),
    .stage_done_valid   (stage_done_valid),
    .stage_done         (stage_done),
    .stage_free_valid   (stage_free_valid),
    .stage_free_units   (stage_free_units),
    .app_ready_valid    (app_ready_valid),
    .app_ready          (app_ready),
    .scale_req_valid    (cl_req_valid[EW_CL_SCALE]),
    .scale_req_ready    (cl_req_ready[EW_CL_SCALE]),
    .scale_req          (cl_req[EW_CL_SCALE]),
    .scale_rsp_valid    (cl_rsp_valid[EW_CL_SCALE]),
    .scale_rsp          (cl_rsp),
    .ring_halt          (u_cmd_proc.u_fetch.ring_halt_o),
    .cmd_credit         (u_cmd_proc.u_fetch.credit_q),
    .cpl_held           (u_cmd_proc.u_cpl.held_q),
    .cring_room         (u_cmd_proc.u_cpl.cring_room_i),
    .desc_queue_ready   ({u_cmd_proc.g_queue[1].u_queue.in_ready_o, u_cmd_proc.g_queue[0].u_queue.in_ready_o}),
    .app_queue_ready    ({u_append.g_queue[1].u_queue.in_ready_o, u_append.g_queue[0].u_queue.in_ready_o}),
    .app_land_held      (u_append.held_q),
    .walker_skid_full   (u_bt_walker.skid_valid_q),
    .fetch_skid_ready   (u_kv_fetch.u_plan.u_in_skid.in_ready_o),
    .fetch_rec_ready    (u_kv_fetch.u_plan.u_rec_fifo.in_ready_o),
    .blk_ready          ({u_kv_fetch.g_port[1].u_mgr.blk_ready_o, u_kv_fetch.g_port[0].u_mgr.blk_ready_o}),
    .trk_normal_ok      ({u_kv_fetch.g_port[1].u_mgr.u_tracker.normal_ok_o,
                          u_kv_fetch.g_port[0].u_mgr.u_tracker.normal_ok_o}),
    .trk_free_ok        ({u_kv_fetch.g_port[1].u_mgr.u_tracker.free_ok_o,
                          u_kv_fetch.g_port[0].u_mgr.u_tracker.free_ok_o}),
    .stage_free         (u_kv_fetch.stage_free_q),
    .hoist_landed       (u_kv_fetch.hoist_landed_q),
    .hoist_waits        (u_kv_fetch.hoist_busy_q && !u_kv_fetch.hoist_bound_q &&
                         !u_kv_fetch.hoist_drop_q),
    .scale_queue_ready  (u_kv_stage.g_scale.u_scale.u_queue.in_ready_o),
    .key_slice_ready    (u_score_array.u_key_slice.in_ready_o),
    .score_queue_ready  (u_score_array.u_score_fifo.in_ready_o),
    .score_halves       (u_softmax.u_read.full_q),
    .rowst_queue_ready  (u_softmax.u_row.u_rowst_fifo.in_ready_o),
    .write_queue_ready  (u_merge_fin.u_write_queue.in_ready_o),
    .app_skid_ready     (u_write_path.u_app_skid.in_ready_o),
    .aw_queue_ready     (u_write_path.u_aw_fifo.in_ready_o),
    .w_queue_ready      (u_write_path.u_w_fifo.in_ready_o),
    .b_queue_ready      (u_write_path.u_b_fifo.in_ready_o),
    .susp_used          (u_susp_store.used_q),
    .rs_push            (u_softmax.u_row.rowst_push),
    .rs_save_push       (u_softmax.u_row.save_push),
    .rs_push_drop       (u_softmax.u_row.push_drop),
    .rs_head_drop       (u_softmax.u_row.head_drop),
    .rs_drop            (u_softmax.u_row.rs_drop_q),
    .rs_wr_ptr          (u_softmax.u_row.rs_wr_ptr_q),
    .row_sum_event      (u_softmax.u_row.sum_event_q),
    .row_fill           (u_softmax.u_row.fill_active_q),
    .row_sum_job        (u_softmax.u_row.sum_meta_q.job),
    .row_sum_empty      (u_softmax.u_row.sum_empty_q)
);
