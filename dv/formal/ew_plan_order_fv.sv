// =============================================================================
// ew_plan_order_fv.sv
// Formal wrapper for fetch plan block and record order
// =============================================================================

module ew_plan_order_fv
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    // Small sizes with the FP8 path and the append writer, whose skip ranges
    // the blocks carry
    parameter ew_cfg_t CFG = '{
        rows: 8,
        lanes: 64,
        page_tokens: 16,
        cmd_slots: 2,
        desc_queue: 2,
        trk_entries: 8,
        trk_normal: 6,
        stage_bytes: 16384,
        bt_lines: 2,
        susp_slots: 3,
        job_depth: 2,
        cpl_queue: 2,
        fp8_en: 1'b1,
        append_en: 1'b1,
        tree_en: 1'b0
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    job_valid_i,
    input ew_job_t job_i,
    input logic    mark_i,

    input logic            page_ready_i,
    input logic [1:0]      free_valid_i,
    input logic [1:0][5:0] free_units_i,

    input logic blk_ready_i,
    input logic blk_idle_i,

    input logic [EW_SLOTS-1:0]               abort_i,
    input logic [EW_SLOTS-1:0][EW_POS_W-1:0] abort_pos_i,
    input logic [         1:0]               abort_resp_i,

    input logic [EW_SLOTS-1:0]                drop_i,
    input logic [EW_SLOTS-1:0][EW_PASS_W-1:0] drop_pass_i,
    input logic [EW_SLOTS-1:0][          1:0] drop_resp_i,

    input ew_cut_t                cut_i,
    input logic    [EW_SLOTS-1:0] accept_i,
    input logic                   skip_i
);

  localparam int unsigned RING_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam int unsigned OWED_W = $clog2(RING_UNITS + 1) + 1;
  localparam logic [EW_UNIT_W-1:0] RING_MASK = EW_UNIT_W'(RING_UNITS - 1);

  // ===========================================================================
  // Plan under test
  // ===========================================================================

  logic                 job_ready;
  logic                 page_valid;
  ew_stage_page_t       page;
  logic                 blk_valid;
  ew_fetch_blk_t        blk;
  logic                 first_valid;
  logic [ EW_CMD_W-1:0] first_cmd;
  logic [EW_ADDR_W-1:0] first_kaddr;
  logic [EW_UNIT_W-1:0] first_unit;
  logic                 first_need;
  logic                 first_take;

  // Fields that the plan neither reads nor writes only pass through its
  // registers, so they are tied off to keep the proof small
  ew_job_t job_in;

  always_comb begin
    job_in                = job_i;
    job_in.part           = '0;
    job_in.lpage_end      = '0;
    job_in.tok_lo         = '0;
    job_in.part_first     = 1'b0;
    job_in.part_last      = 1'b0;
    job_in.pass_last      = 1'b0;
    job_in.rows           = '0;
    job_in.bt_base        = '0;
    job_in.scale_base     = '0;
    job_in.scale_shift    = '0;
    job_in.o_addr         = '0;
    job_in.lse_addr       = '0;
    job_in.resume         = 1'b0;
    job_in.susp_slot      = '0;
    job_in.susp_bank      = 1'b0;
    job_in.susp_bank_slot = '0;
    job_in.app_row        = '0;
  end

  ew_kv_fetch_plan #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready),
      .job_i        (job_in),
      .page_valid_o (page_valid),
      .page_ready_i (page_ready_i),
      .page_o       (page),
      .free_valid_i (free_valid_i),
      .free_units_i (free_units_i),
      .blk_valid_o  (blk_valid),
      .blk_o        (blk),
      .blk_ready_i  (blk_ready_i),
      .blk_idle_i   (blk_idle_i),
      .abort_i      (abort_i),
      .abort_pos_i  (abort_pos_i),
      .abort_resp_i (abort_resp_i),
      .drop_i       (drop_i),
      .drop_pass_i  (drop_pass_i),
      .drop_resp_i  (drop_resp_i),
      .cut_i        (cut_i),
      .accept_i     (accept_i),
      .first_valid_o(first_valid),
      .first_cmd_o  (first_cmd),
      .first_kaddr_o(first_kaddr),
      .first_unit_o (first_unit),
      .first_need_o (first_need),
      .first_take_o (first_take),
      .first_skip_i (skip_i)
  );

  // ===========================================================================
  // Reset and history
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  logic    live_q;
  logic    job_wait_q;
  ew_job_t job_q;
  ew_cut_t cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      job_wait_q <= 1'b0;
    end else begin
      live_q     <= 1'b1;
      job_wait_q <= job_valid_i && !job_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    job_q <= job_in;
    cut_q <= cut_i;
  end

  // ===========================================================================
  // Jobs in flight and the marked job
  // ===========================================================================

  logic       job_take;
  logic       page_take;
  logic [2:0] occupancy_q;

  assign job_take  = job_valid_i && job_ready;
  assign page_take = page_valid && page_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + 3'(job_take) - 3'(page_take);
    end
  end

  logic       track_q;
  logic [2:0] track_ahead_q;
  ew_job_t    track_job_q;
  logic       track_out;

  assign track_out = track_q && page_take && (track_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      track_ahead_q <= '0;
    end else if (!track_q) begin
      if (job_take && mark_i) begin
        track_q       <= 1'b1;
        track_ahead_q <= occupancy_q - 3'(page_take);
      end
    end else if (page_take) begin
      if (track_ahead_q == '0) begin
        track_q <= 1'b0;
      end else begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!track_q && job_take && mark_i) begin
      track_job_q <= job_in;
    end
  end

  // ===========================================================================
  // Ring heads and owed units
  // ===========================================================================

  logic                 blk_take;
  logic                 key_take;
  logic                 value_take;
  logic [EW_UNIT_W-1:0] key_head_q;
  logic [EW_UNIT_W-1:0] value_head_q;
  logic [   OWED_W-1:0] key_owed_q;
  logic [   OWED_W-1:0] value_owed_q;

  assign blk_take   = blk_valid && blk_ready_i;
  assign key_take   = blk_take && !blk.side;
  assign value_take = blk_take && blk.side;

  // Records leave the plan in job order, so their units follow the heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_head_q   <= '0;
      value_head_q <= '0;
      key_owed_q   <= '0;
      value_owed_q <= '0;
    end else begin
      if (page_take) begin
        key_head_q   <= (key_head_q + EW_UNIT_W'(page.unit_count)) & RING_MASK;
        value_head_q <= (value_head_q + EW_UNIT_W'(page.unit_count)) & RING_MASK;
      end
      key_owed_q <= key_owed_q + (key_take ? OWED_W'(blk.unit_count) : '0)
                    - (free_valid_i[0] ? OWED_W'(free_units_i[0]) : '0);
      value_owed_q <= value_owed_q + (key_take ? OWED_W'(blk.unit_count) : '0)
                      - (free_valid_i[1] ? OWED_W'(free_units_i[1]) : '0);
    end
  end

  // ===========================================================================
  // Blocks of each record
  // ===========================================================================

  // The record written in this cycle, and the blocks it needs
  logic           rec_push;
  ew_stage_page_t rec;
  logic [EW_ADDR_W-1:0] rec_offset;
  logic [5:0]     rec_skip_lo;
  logic [5:0]     rec_skip_hi;
  ew_fetch_blk_t  rec_key;
  ew_fetch_blk_t  rec_value;

  assign rec_push   = u_dut.alloc_take;
  assign rec        = u_dut.rec;
  assign rec_offset = EW_ADDR_W'(rec.job.ppage) << rec.job.page_shift;
  assign rec_skip_lo = app_skip_lo(CFG.append_en && rec.job.app_here, rec.job.app_tok,
                                   rec.job.dcode, CFG.fp8_en && rec.job.fp8);
  assign rec_skip_hi = app_skip_hi(CFG.append_en && rec.job.app_here, rec.job.tok_hi,
                                   rec.job.dcode, CFG.fp8_en && rec.job.fp8);

  always_comb begin
    rec_key            = '0;
    rec_key.cmd        = rec.job.cmd;
    rec_key.high       = rec.job.high;
    rec_key.pass       = rec.job.pass;
    rec_key.lpage      = rec.job.lpage;
    rec_key.addr       = rec.job.k_base + rec_offset;
    rec_key.unit       = rec.k_unit;
    rec_key.unit_count = rec.unit_count;
    rec_key.skip_lo    = rec_skip_lo;
    rec_key.skip_hi    = rec_skip_hi;
    rec_value          = rec_key;
    rec_value.side     = 1'b1;
    rec_value.addr     = rec.job.v_base + rec_offset;
    rec_value.unit     = rec.v_unit;
  end

  // Value blocks owed, oldest first, with the abort and cut seen since the
  // key block went out
  logic          [1:0]      value_count_q;
  ew_fetch_blk_t [1:0]      value_blk_q;
  logic          [1:0]      value_stale_q;
  logic          [1:0]      value_named_q;
  ew_fetch_blk_t            key_seen;
  ew_fetch_blk_t            value_seen;
  logic                     value_slot;

  // A key block is never taken with a value block, nor with two owed
  assign value_slot = value_count_q[0];

  always_comb begin
    key_seen       = blk;
    key_seen.stale = 1'b0;
    key_seen.skip  = 1'b0;
    key_seen.drop  = 1'b0;
    value_seen       = blk;
    value_seen.stale = 1'b0;
    value_seen.skip  = 1'b0;
    value_seen.drop  = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_count_q <= '0;
      value_stale_q <= '0;
      value_named_q <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (abort_hit(abort_i, abort_pos_i, value_blk_q[i].cmd, value_blk_q[i].pass,
                      value_blk_q[i].lpage)) begin
          value_stale_q[i] <= 1'b1;
        end
        if (cut_drop(cut_i, value_blk_q[i].high, value_blk_q[i].cmd, value_blk_q[i].pass,
                     value_blk_q[i].lpage)) begin
          value_named_q[i] <= 1'b1;
        end
      end
      if (value_take) begin
        value_stale_q[0] <= value_stale_q[1]
            || abort_hit(abort_i, abort_pos_i, value_blk_q[1].cmd, value_blk_q[1].pass,
                         value_blk_q[1].lpage);
        value_named_q[0] <= value_named_q[1]
            || cut_drop(cut_i, value_blk_q[1].high, value_blk_q[1].cmd, value_blk_q[1].pass,
                        value_blk_q[1].lpage);
      end
      if (key_take) begin
        value_stale_q[value_slot] <= 1'b0;
        value_named_q[value_slot] <= 1'b0;
      end
      value_count_q <= value_count_q + 2'(key_take) - 2'(value_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (value_take) begin
      value_blk_q[0] <= value_blk_q[1];
    end
    if (key_take) begin
      value_blk_q[value_slot] <= rec_value;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic job_hold;
  logic job_legal;
  logic free_legal;
  logic idle_legal;
  logic cut_hold;

  assign job_hold   = !(live_q && job_wait_q) || (job_valid_i && (job_in == job_q));
  assign job_legal  = !job_valid_i || (job_in.dcode != 2'd3);
  assign free_legal = (!free_valid_i[0] || (OWED_W'(free_units_i[0]) <= key_owed_q)) &&
                      (!free_valid_i[1] || (OWED_W'(free_units_i[1]) <= value_owed_q));
  assign idle_legal = !blk_idle_i || blk_ready_i;
  assign cut_hold   = !live_q || !cut_q.valid || !cut_i.valid || (cut_i == cut_q);

`ifdef FORMAL
  always_comb begin
    m_job_hold   : assume (job_hold);
    m_job_legal  : assume (job_legal);
    m_free_legal : assume (free_legal);
    m_idle_legal : assume (idle_legal);
    m_cut_hold   : assume (cut_hold);
  end
`else
  m_job_hold : assume property (@(posedge clk_i) job_hold);
  m_job_legal : assume property (@(posedge clk_i) job_legal);
  m_free_legal : assume property (@(posedge clk_i) free_legal);
  m_idle_legal : assume property (@(posedge clk_i) idle_legal);
  m_cut_hold : assume property (@(posedge clk_i) cut_hold);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic    reset_quiet;
  logic    same_job;
  logic    keeps_error;
  logic    units_right;
  logic    ring_order;
  logic    key_with_record;
  logic    key_fields;
  logic    value_fields;
  logic    value_marks;
  logic    value_ahead;
  ew_job_t page_masked;
  ew_job_t track_masked;

  always_comb begin
    page_masked            = page.job;
    page_masked.err        = EW_ST_OK;
    page_masked.err_detail = '0;
    track_masked            = track_job_q;
    track_masked.err        = EW_ST_OK;
    track_masked.err_detail = '0;
  end

  assign reset_quiet = !job_ready && !page_valid && !blk_valid;
  assign same_job = !track_out || (page_masked == track_masked);
  assign keeps_error = !track_out || (track_job_q.err == EW_ST_OK)
                    || ((page.job.err == track_job_q.err)
                        && (page.job.err_detail == track_job_q.err_detail));

  // A record reads its whole block, or nothing when it is failed, cut or a marker
  assign units_right = !page_take || (page.unit_count == '0)
                    || ((page.job.err == EW_ST_OK) && page.job.ppage_ok && !page.job.susp
                        && (page.unit_count == (page.job.fp8 ? (6'd4 << page.job.dcode)
                                                             : (6'd8 << page.job.dcode))));
  assign ring_order = !page_take || ((page.k_unit == key_head_q) && (page.v_unit == value_head_q));

  // A key block goes out exactly with a record that reads, and carries it
  assign key_with_record = key_take == (rec_push && (rec.unit_count != '0));
  assign key_fields = !key_take || (key_seen == rec_key);
  assign value_fields = !value_take || ((value_count_q != '0) && (value_seen == value_blk_q[0]));
  assign value_marks = !value_take || ((blk.stale == value_stale_q[0])
                                       && (blk.drop == value_named_q[0]));

  // Keys run at most one page ahead of values
  assign value_ahead = (value_count_q <= 2'd2) && (!key_take || (value_count_q <= 2'd1));

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_track_held      : assert (!track_q || (track_ahead_q < occupancy_q));
      f_same_job        : assert (same_job);
      f_keeps_error     : assert (keeps_error);
      f_units_right     : assert (units_right);
      f_ring_order      : assert (ring_order);
      f_key_with_record : assert (key_with_record);
      f_key_fields      : assert (key_fields);
      f_value_fields    : assert (value_fields);
      f_value_marks     : assert (value_marks);
      f_value_ahead     : assert (value_ahead);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_track_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_q |-> track_ahead_q < occupancy_q);
  a_same_job : assert property (@(posedge clk_i) disable iff (!rst_ni) same_job);
  a_keeps_error : assert property (@(posedge clk_i) disable iff (!rst_ni) keeps_error);
  a_units_right : assert property (@(posedge clk_i) disable iff (!rst_ni) units_right);
  a_ring_order : assert property (@(posedge clk_i) disable iff (!rst_ni) ring_order);
  a_key_with_record : assert property (@(posedge clk_i) disable iff (!rst_ni) key_with_record);
  a_key_fields : assert property (@(posedge clk_i) disable iff (!rst_ni) key_fields);
  a_value_fields : assert property (@(posedge clk_i) disable iff (!rst_ni) value_fields);
  a_value_marks : assert property (@(posedge clk_i) disable iff (!rst_ni) value_marks);
  a_value_ahead : assert property (@(posedge clk_i) disable iff (!rst_ni) value_ahead);
`endif

  // ===========================================================================
  // Strengthening for the induction
  // ===========================================================================

  // Jobs in the plan, oldest first: record FIFO, allocation register, intake
  // main and skid entries
  logic           [1:0] rec_count;
  logic                 rec_rd;
  logic                 alloc_valid;
  logic                 main_valid;
  logic                 second_valid;
  ew_stage_page_t [1:0] rec_entry;
  logic           [2:0] alloc_place;
  logic           [2:0] main_place;
  logic                 flow_ok;
  logic                 track_ok;
  logic                 fifo_ok;
  logic                 alloc_ok;
  logic                 value_ok;

  assign rec_count    = u_dut.u_rec_fifo.count_q;
  assign rec_rd       = u_dut.u_rec_fifo.rd_ptr_q;
  assign alloc_valid  = u_dut.alloc_valid_q;
  assign main_valid   = u_dut.u_in_skid.main_valid_q;
  assign second_valid = u_dut.u_in_skid.skid_valid_q;
  assign rec_entry[0] = u_dut.u_rec_fifo.mem_q[rec_rd];
  assign rec_entry[1] = u_dut.u_rec_fifo.mem_q[!rec_rd];
  assign alloc_place  = 3'(rec_count);
  assign main_place   = 3'(rec_count) + 3'(alloc_valid);

  function automatic logic [5:0] job_units(input ew_job_t job);
    return job.fp8 ? (6'd4 << job.dcode) : (6'd8 << job.dcode);
  endfunction

  function automatic ew_job_t err_masked(input ew_job_t job);
    ew_job_t masked;
    masked            = job;
    masked.err        = EW_ST_OK;
    masked.err_detail = '0;
    return masked;
  endfunction

  function automatic ew_fetch_blk_t marks_masked(input ew_fetch_blk_t blk_in);
    ew_fetch_blk_t masked;
    masked       = blk_in;
    masked.stale = 1'b0;
    masked.skip  = 1'b0;
    masked.drop  = 1'b0;
    return masked;
  endfunction

  assign flow_ok = (occupancy_q == 3'(rec_count) + 3'(alloc_valid) + 3'(main_valid)
                                   + 3'(second_valid))
                && (rec_count <= 2'd2) && (!second_valid || main_valid)
                && (u_dut.u_rec_fifo.wr_ptr_q == (rec_rd ^ rec_count[0]))
                && ((key_head_q & ~RING_MASK) == '0) && ((value_head_q & ~RING_MASK) == '0)
                && (!alloc_valid || (u_dut.alloc_job_q.dcode != 2'd3))
                && (!main_valid || (u_dut.u_in_skid.main_q.dcode != 2'd3))
                && (!second_valid || (u_dut.u_in_skid.skid_q.dcode != 2'd3));

  always_comb begin
    track_ok = 1'b1;
    if (track_q) begin
      if (track_ahead_q < 3'(rec_count)) begin
        if (err_masked(rec_entry[track_ahead_q[0]].job) != track_masked) begin
          track_ok = 1'b0;
        end
        if ((track_job_q.err != EW_ST_OK)
            && ((rec_entry[track_ahead_q[0]].job.err != track_job_q.err)
                || (rec_entry[track_ahead_q[0]].job.err_detail != track_job_q.err_detail))) begin
          track_ok = 1'b0;
        end
      end else if (alloc_valid && (track_ahead_q == alloc_place)) begin
        if (u_dut.alloc_job_q != track_job_q) begin
          track_ok = 1'b0;
        end
      end else if (track_ahead_q == main_place) begin
        if (u_dut.u_in_skid.main_q != track_job_q) begin
          track_ok = 1'b0;
        end
      end else if (u_dut.u_in_skid.skid_q != track_job_q) begin
        track_ok = 1'b0;
      end
    end
  end

  // Waiting records read whole blocks and follow the ring heads
  always_comb begin
    logic [EW_UNIT_W-1:0] key_next;
    logic [EW_UNIT_W-1:0] value_next;
    fifo_ok    = 1'b1;
    key_next   = key_head_q;
    value_next = value_head_q;
    for (int i = 0; i < 2; i++) begin
      if (i < int'(rec_count)) begin
        if ((rec_entry[i].unit_count != '0)
            && ((rec_entry[i].job.err != EW_ST_OK) || !rec_entry[i].job.ppage_ok
                || rec_entry[i].job.susp
                || (rec_entry[i].unit_count != job_units(rec_entry[i].job)))) begin
          fifo_ok = 1'b0;
        end
        if ((rec_entry[i].k_unit != key_next) || (rec_entry[i].v_unit != value_next)) begin
          fifo_ok = 1'b0;
        end
        key_next   = (key_next + EW_UNIT_W'(rec_entry[i].unit_count)) & RING_MASK;
        value_next = (value_next + EW_UNIT_W'(rec_entry[i].unit_count)) & RING_MASK;
      end
    end
    if ((u_dut.khead_q != key_next) || (u_dut.vhead_q != value_next)) begin
      fifo_ok = 1'b0;
    end
  end

  // The allocation register holds what it derived from its job
  assign alloc_ok = !alloc_valid
      || ((u_dut.alloc_ok_q == ((u_dut.alloc_job_q.err == EW_ST_OK) && u_dut.alloc_job_q.ppage_ok))
          && (u_dut.alloc_kaddr_q == u_dut.alloc_job_q.k_base
                                     + (EW_ADDR_W'(u_dut.alloc_job_q.ppage)
                                        << u_dut.alloc_job_q.page_shift))
          && (u_dut.alloc_vaddr_q == u_dut.alloc_job_q.v_base
                                     + (EW_ADDR_W'(u_dut.alloc_job_q.ppage)
                                        << u_dut.alloc_job_q.page_shift))
          && (u_dut.alloc_units_q == job_units(u_dut.alloc_job_q))
          && (u_dut.alloc_skip_lo_q
              == app_skip_lo(CFG.append_en && u_dut.alloc_job_q.app_here, u_dut.alloc_job_q.app_tok,
                             u_dut.alloc_job_q.dcode, CFG.fp8_en && u_dut.alloc_job_q.fp8))
          && (u_dut.alloc_skip_hi_q
              == app_skip_hi(CFG.append_en && u_dut.alloc_job_q.app_here, u_dut.alloc_job_q.tok_hi,
                             u_dut.alloc_job_q.dcode, CFG.fp8_en && u_dut.alloc_job_q.fp8)));

  // Owed value blocks are the plan's waiting ones, with their marks
  always_comb begin
    ew_fetch_blk_t oldest;
    oldest   = u_dut.vdue_valid_q ? u_dut.vdue_q : u_dut.vpend_q;
    value_ok = (value_count_q == 2'(u_dut.vpend_valid_q) + 2'(u_dut.vdue_valid_q))
            && (!u_dut.vdue_valid_q || u_dut.vpend_valid_q)
            && (!u_dut.vpend_valid_q || u_dut.vpend_q.side)
            && (!u_dut.vdue_valid_q || u_dut.vdue_q.side);
    if (value_count_q != '0) begin
      if ((marks_masked(oldest) != value_blk_q[0]) || (oldest.stale != value_stale_q[0])
          || (oldest.drop != value_named_q[0])) begin
        value_ok = 1'b0;
      end
    end
    if (value_count_q == 2'd2) begin
      if ((marks_masked(u_dut.vpend_q) != value_blk_q[1])
          || (u_dut.vpend_q.stale != value_stale_q[1])
          || (u_dut.vpend_q.drop != value_named_q[1])) begin
        value_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_flow_ok  : assert (flow_ok);
      f_track_ok : assert (track_ok);
      f_fifo_ok  : assert (fifo_ok);
      f_alloc_ok : assert (alloc_ok);
      f_value_ok : assert (value_ok);
    end
  end
`else
  a_flow_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) flow_ok);
  a_track_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) track_ok);
  a_fifo_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_ok);
  a_alloc_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ok);
  a_value_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) value_ok);
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic cover_page;
  logic cover_ahead;
  logic cover_stale;
  logic cover_drop;

  assign cover_page  = track_out && (page.unit_count != '0) && page.job.app_here;
  assign cover_ahead = key_take && (value_count_q == 2'd1);
  assign cover_stale = value_take && blk.stale;
  assign cover_drop  = value_take && blk.drop;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_page  : cover (cover_page);
      c_ahead : cover (cover_ahead);
      c_stale : cover (cover_stale);
      c_drop  : cover (cover_drop);
    end
  end
`else
  c_page : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_page);
  c_ahead : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_ahead);
  c_stale : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_stale);
  c_drop : cover property (@(posedge clk_i) disable iff (!rst_ni) cover_drop);
`endif

endmodule
