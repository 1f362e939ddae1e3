// =============================================================================
// ew_rd_mgr_fv.sv
// Formal wrapper and properties for one read manager
// =============================================================================

module ew_rd_mgr_fv
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter int unsigned PORT        = 0,
    parameter int unsigned TRK_ENTRIES = EW_CFG_SMALL.trk_entries,
    parameter int unsigned TRK_NORMAL  = EW_CFG_SMALL.trk_normal,
    parameter int unsigned STAGE_BYTES = EW_CFG_SMALL.stage_bytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          blk_valid_i,
    input ew_fetch_blk_t blk_i,

    input logic                     cl_valid_i,
    input ew_rd_req_t               cl_req_i,
    input logic       [EW_CL_W-1:0] cl_client_i,

    input logic    [EW_SLOTS-1:0]               abort_i,
    input logic    [EW_SLOTS-1:0]               abort_port_i,
    input logic    [         1:0][EW_POS_W-1:0] kill_pos_i,
    input logic    [EW_SLOTS-1:0][         1:0] abort_code_i,
    input ew_cut_t                              cut_i,

    input logic                 arready_i,
    input logic [  EW_ID_W-1:0] rid_i,
    input logic [EW_DATA_W-1:0] rdata_i,
    input logic [          1:0] rresp_i,
    input logic                 rlast_i,
    input logic                 rvalid_i
);

  // Small build with the tracker and ring sizes open
  localparam ew_cfg_t CFG = '{
      rows: EW_CFG_SMALL.rows,
      lanes: EW_CFG_SMALL.lanes,
      page_tokens: EW_CFG_SMALL.page_tokens,
      cmd_slots: EW_CFG_SMALL.cmd_slots,
      desc_queue: EW_CFG_SMALL.desc_queue,
      trk_entries: TRK_ENTRIES,
      trk_normal: TRK_NORMAL,
      stage_bytes: STAGE_BYTES,
      bt_lines: EW_CFG_SMALL.bt_lines,
      susp_slots: EW_CFG_SMALL.susp_slots,
      job_depth: EW_CFG_SMALL.job_depth,
      cpl_queue: EW_CFG_SMALL.cpl_queue,
      fp8_en: EW_CFG_SMALL.fp8_en,
      append_en: EW_CFG_SMALL.append_en,
      tree_en: EW_CFG_SMALL.tree_en
  };

  localparam int unsigned ENTRIES = CFG.trk_entries;
  localparam int unsigned NORMAL = CFG.trk_normal;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned CNT_W = EW_ID_W + 1;

  // Failing page of each command, as the fetch engine picks it from the two
  // ports' kill positions
  logic [EW_SLOTS-1:0][EW_POS_W-1:0] abort_pos;

  always_comb begin
    for (int s = 0; s < EW_SLOTS; s++) begin
      abort_pos[s] = kill_pos_i[abort_port_i[s]];
    end
  end
  localparam int unsigned RING_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam logic [EW_UNIT_W-1:0] RING_MASK = EW_UNIT_W'(RING_UNITS - 1);
  localparam int unsigned BLOCKS = 4;
  localparam int unsigned DATA_CHK = 16;

  // ===========================================================================
  // Manager under test
  // ===========================================================================

  logic                            blk_ready;
  logic                            blk_empty;
  logic                            cl_ready;
  logic           [   EW_ID_W-1:0] arid;
  logic           [ EW_ADDR_W-1:0] araddr;
  logic           [           7:0] arlen;
  logic           [           2:0] arsize;
  logic           [           1:0] arburst;
  logic                            arvalid;
  logic                            rready;
  logic                            stage_wr_valid;
  ew_stage_wr_t                    stage_wr;
  logic                            stage_done_valid;
  ew_stage_done_t                  stage_done;
  logic           [EW_CLIENTS-1:0] cl_rsp_valid;
  ew_rd_rsp_t                      cl_rsp;
  logic           [  EW_SLOTS-1:0] kill;
  logic           [           1:0] kill_resp;
  logic           [  EW_POS_W-1:0] kill_pos;
  logic                            stat_ar_page;
  logic                            stat_ar_key;
  logic           [  EW_CMD_W-1:0] stat_ar_cmd;
  logic                            stat_trk_stall;
  logic                            hoist_ar_ready;
  logic                            hoist_beat;
  logic                            hoist_last;
  logic           [           1:0] hoist_resp;
  logic           [ EW_DATA_W-1:0] hoist_data;
  logic                            replay_ready;

  ew_rd_mgr #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .blk_valid_i       (blk_valid_i),
      .blk_i             (blk_i),
      .blk_ready_o       (blk_ready),
      .blk_empty_o       (blk_empty),
      .cl_valid_i        (cl_valid_i),
      .cl_req_i          (cl_req_i),
      .cl_client_i       (cl_client_i),
      .cl_ready_o        (cl_ready),
      .abort_i           (abort_i),
      .abort_port_i      (abort_port_i),
      .kill_pos_i        (kill_pos_i),
      .abort_code_i      (abort_code_i),
      .cut_i             (cut_i),
      .hoist_ar_valid_i  (1'b0),
      .hoist_ar_ready_o  (hoist_ar_ready),
      .hoist_ar_addr_i   ('0),
      .hoist_ar_cmd_i    ('0),
      .hoist_beat_o      (hoist_beat),
      .hoist_last_o      (hoist_last),
      .hoist_resp_o      (hoist_resp),
      .hoist_data_o      (hoist_data),
      .replay_valid_i    (1'b0),
      .replay_ready_o    (replay_ready),
      .replay_unit_i     ('0),
      .replay_beat_i     ('0),
      .replay_data_i     ('0),
      .replay_resp_i     ('0),
      .replay_stale_i    (1'b0),
      .replay_cmd_i      ('0),
      .arid_o            (arid),
      .araddr_o          (araddr),
      .arlen_o           (arlen),
      .arsize_o          (arsize),
      .arburst_o         (arburst),
      .arvalid_o         (arvalid),
      .arready_i         (arready_i),
      .rid_i             (rid_i),
      .rdata_i           (rdata_i),
      .rresp_i           (rresp_i),
      .rlast_i           (rlast_i),
      .rvalid_i          (rvalid_i),
      .rready_o          (rready),
      .stage_wr_valid_o  (stage_wr_valid),
      .stage_wr_o        (stage_wr),
      .stage_done_valid_o(stage_done_valid),
      .stage_done_o      (stage_done),
      .cl_rsp_valid_o    (cl_rsp_valid),
      .cl_rsp_o          (cl_rsp),
      .kill_o            (kill),
      .kill_resp_o       (kill_resp),
      .kill_pos_o        (kill_pos),
      .stat_ar_page_o    (stat_ar_page),
      .stat_ar_key_o     (stat_ar_key),
      .stat_ar_cmd_o     (stat_ar_cmd),
      .stat_trk_stall_o  (stat_trk_stall)
  );


  // ===========================================================================
  // Reset and history
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  logic                       live_q;
  logic                       ar_wait_q;
  logic       [  EW_ID_W-1:0] arid_q;
  logic       [EW_ADDR_W-1:0] araddr_q;
  logic       [          7:0] arlen_q;
  logic                       cl_take_q;
  ew_rd_req_t                 cl_req_q;
  logic       [  EW_CL_W-1:0] cl_client_q;
  logic                       cut_run_q;
  logic                       cut_long_q;
  ew_cut_t                    cut_prev_q;
  logic                       cl_take;
  logic                       blk_take;
  logic                       ar_take;
  logic                       ar_new;
  logic                       beat;

  assign cl_take  = cl_valid_i && cl_ready;
  assign blk_take = blk_valid_i && blk_ready;
  assign ar_take  = arvalid && arready_i;
  assign ar_new   = arvalid && !ar_wait_q;
  assign beat     = rvalid_i && rready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      ar_wait_q  <= 1'b0;
      cl_take_q  <= 1'b0;
      cut_run_q  <= 1'b0;
      cut_long_q <= 1'b0;
    end else begin
      live_q     <= 1'b1;
      ar_wait_q  <= arvalid && !arready_i;
      cl_take_q  <= cl_take;
      cut_run_q  <= cut_i.valid;
      cut_long_q <= cut_i.valid && cut_run_q;
    end
  end

  always_ff @(posedge clk_i) begin
    arid_q      <= arid;
    araddr_q    <= araddr;
    arlen_q     <= arlen;
    cl_req_q    <= cl_req_i;
    cl_client_q <= cl_client_i;
    cut_prev_q  <= cut_i;
  end

  // ===========================================================================
  // Reference block list
  // ===========================================================================

  // Blocks in acceptance order that still owe this port a burst, each with
  // the unit of its next burst. A block named by the cut leaves the list in
  // that cycle, and a block that owes this port nothing never enters it. A
  // new AR that no client took the cycle before is the head's next burst.
  typedef struct packed {
    logic [EW_CMD_W-1:0]   cmd;
    logic                  high;
    logic                  side;
    logic                  stale;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
    logic [EW_ADDR_W-1:0]  base;
    logic [EW_UNIT_W-1:0]  unit0;
    logic [5:0]            count;
    logic [5:0]            lo;
    logic [5:0]            hi;
    logic [6:0]            rel;
  } ref_blk_t;

  typedef struct packed {
    logic                  page;
    logic [EW_CL_W-1:0]    client;
    logic [EW_TAG_W-1:0]   tag;
    logic [1:0]            len;
    logic [EW_ADDR_W-1:0]  addr;
    logic [EW_CMD_W-1:0]   cmd;
    logic                  high;
    logic                  side;
    logic                  stale;
    logic                  drop;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
    logic [EW_UNIT_W-1:0]  unit;
  } ref_burst_t;

  // Lowest unit at or above unit, on this port's side of the block, that is
  // not appended rows
  function automatic logic [6:0] outside_rows(input logic [6:0] unit, input logic [5:0] lo,
                                              input logic [5:0] hi);
    if ((unit >= 7'(lo)) && (unit < 7'(hi))) begin
      return (hi[0] == PORT[0]) ? 7'(hi) : 7'(hi) + 7'd1;
    end
    return unit;
  endfunction

  // A block skips its first key burst on port 0 when that burst was read ahead
  function automatic logic [6:0] first_unit(input ew_fetch_blk_t blk);
    logic [6:0] start;
    start = 7'(PORT) + (((PORT == 0) && blk.skip) ? 7'd2 : 7'd0);
    return outside_rows(start, blk.skip_lo, blk.skip_hi);
  endfunction

  function automatic logic blk_owes(input ew_fetch_blk_t blk);
    return first_unit(blk) < 7'(blk.unit_count);
  endfunction

  function automatic logic blk_legal_fn(input ew_fetch_blk_t blk);
    return (blk.unit_count[0] == 1'b0) && (blk.unit_count != '0) && (blk.unit[0] == 1'b0) &&
           (blk.addr[8:0] == '0) && ((blk.unit & ~RING_MASK) == '0) &&
           (blk.skip_lo <= blk.unit_count) && (blk.skip_hi <= blk.unit_count) &&
           (!blk.skip || (blk.skip_lo != '0) || (blk.skip_hi == '0));
  endfunction

  function automatic logic ref_named(input ew_cut_t cut, input ref_blk_t blk);
    return cut_drop(cut, blk.high, blk.cmd, blk.pass, blk.lpage);
  endfunction

  function automatic logic burst_named(input ew_cut_t cut, input ref_burst_t burst);
    return burst.page && cut_drop(cut, burst.high, burst.cmd, burst.pass, burst.lpage);
  endfunction

  ref_blk_t         blocks_q       [BLOCKS];
  ref_blk_t         blocks_d       [BLOCKS];
  logic       [2:0] blocks_count_q;
  logic       [2:0] blocks_count_d;
  logic             page_new;
  logic             blocks_over;
  ref_burst_t       head_burst;
  ref_blk_t         blk_new;

  assign page_new = ar_new && !cl_take_q;

  always_comb begin
    head_burst       = '0;
    head_burst.page  = 1'b1;
    head_burst.len   = 2'd3;
    head_burst.addr  = blocks_q[0].base + (EW_ADDR_W'(blocks_q[0].rel) << 8);
    head_burst.cmd   = blocks_q[0].cmd;
    head_burst.high  = blocks_q[0].high;
    head_burst.side  = blocks_q[0].side;
    head_burst.stale = blocks_q[0].stale;
    head_burst.pass  = blocks_q[0].pass;
    head_burst.lpage = blocks_q[0].lpage;
    head_burst.unit  = (blocks_q[0].unit0 + EW_UNIT_W'(blocks_q[0].rel)) & RING_MASK;
  end

  always_comb begin
    blk_new       = '0;
    blk_new.cmd   = blk_i.cmd;
    blk_new.high  = blk_i.high;
    blk_new.side  = blk_i.side;
    blk_new.stale = blk_i.stale || abort_hit(abort_i, abort_pos, blk_i.cmd, blk_i.pass, blk_i.lpage);
    blk_new.pass  = blk_i.pass;
    blk_new.lpage = blk_i.lpage;
    blk_new.base  = blk_i.addr;
    blk_new.unit0 = blk_i.unit;
    blk_new.count = blk_i.unit_count;
    blk_new.lo    = blk_i.skip_lo;
    blk_new.hi    = blk_i.skip_hi;
    blk_new.rel   = first_unit(blk_i);
  end

  // Blocks after this cycle's burst, then after this cycle's cut and aborts
  ref_blk_t       blocks_shift       [BLOCKS];
  logic     [2:0] blocks_shift_count;
  ref_blk_t       blocks_pop         [BLOCKS];
  logic     [2:0] blocks_pop_count;
  logic     [6:0] head_next;

  always_comb begin
    blocks_shift       = blocks_q;
    blocks_shift_count = blocks_count_q;
    head_next          = outside_rows(blocks_q[0].rel + 7'd2, blocks_q[0].lo, blocks_q[0].hi);

    if (page_new && (blocks_count_q != '0)) begin
      blocks_shift[0].rel = head_next;
      if (head_next >= 7'(blocks_q[0].count)) begin
        for (int b = 0; b < BLOCKS - 1; b++) begin
          blocks_shift[b] = blocks_shift[b+1];
        end
        blocks_shift_count = blocks_count_q - 3'd1;
      end
    end

    blocks_pop       = blocks_shift;
    blocks_pop_count = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      if ((3'(b) < blocks_shift_count) && !ref_named(cut_i, blocks_shift[b])) begin
        blocks_pop[blocks_pop_count[1:0]] = blocks_shift[b];
        if (abort_hit(abort_i, abort_pos, blocks_shift[b].cmd, blocks_shift[b].pass,
                      blocks_shift[b].lpage)) begin
          blocks_pop[blocks_pop_count[1:0]].stale = 1'b1;
        end
        blocks_pop_count = blocks_pop_count + 3'd1;
      end
    end
  end

  always_comb begin
    blocks_d       = blocks_pop;
    blocks_count_d = blocks_pop_count;
    blocks_over    = 1'b0;

    if (blk_take && !blk_i.drop && blk_owes(
            blk_i
        ) && !cut_drop(
            cut_i, blk_i.high, blk_i.cmd, blk_i.pass, blk_i.lpage
        )) begin
      if (blocks_count_d == 3'(BLOCKS)) begin
        blocks_over = 1'b1;
      end else begin
        blocks_d[blocks_count_d[1:0]] = blk_new;
        blocks_count_d                = blocks_count_d + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_count_q <= '0;
    end else begin
      blocks_count_q <= blocks_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    blocks_q <= blocks_d;
  end

  // ===========================================================================
  // Presented AR and outstanding bursts
  // ===========================================================================

  ref_burst_t               ar_burst_q;
  ref_burst_t               ar_burst;
  ref_burst_t               ar_fresh;
  ref_burst_t               bursts_q   [ENTRIES];
  logic       [ENTRIES-1:0] out_q;
  logic       [        1:0] beats_q    [ENTRIES];
  logic       [  IDX_W-1:0] rid_slot;
  logic       [  IDX_W-1:0] arid_slot;
  ref_burst_t               rid_burst;

  assign rid_slot  = rid_i[IDX_W-1:0];
  assign arid_slot = arid[IDX_W-1:0];
  assign rid_burst = bursts_q[rid_slot];

  always_comb begin
    ar_fresh = head_burst;
    if (cl_take_q) begin
      ar_fresh        = '0;
      ar_fresh.client = cl_client_q;
      ar_fresh.tag    = cl_req_q.tag;
      ar_fresh.len    = cl_req_q.len;
      ar_fresh.addr   = cl_req_q.addr;
    end
    ar_burst = ar_new ? ar_fresh : ar_burst_q;
    if (ar_burst.page && abort_hit(abort_i, abort_pos, ar_burst.cmd, ar_burst.pass, ar_burst.lpage)) begin
      ar_burst.stale = 1'b1;
    end
    if (burst_named(cut_i, ar_burst)) begin
      ar_burst.drop = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_burst_q <= ar_burst;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        if (ar_take && (arid_slot == IDX_W'(e))) begin
          out_q[e] <= 1'b1;
        end else if (beat && rlast_i && (rid_slot == IDX_W'(e))) begin
          out_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (ar_take && (arid_slot == IDX_W'(e))) begin
        bursts_q[e] <= ar_burst;
        beats_q[e]  <= '0;
      end else begin
        if (bursts_q[e].page && abort_hit(abort_i, abort_pos, bursts_q[e].cmd, bursts_q[e].pass,
                                          bursts_q[e].lpage)) begin
          bursts_q[e].stale <= 1'b1;
        end
        if (burst_named(cut_i, bursts_q[e])) begin
          bursts_q[e].drop <= 1'b1;
        end
        if (beat && (rid_slot == IDX_W'(e))) begin
          beats_q[e] <= beats_q[e] + 2'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Landing expected from the last beat
  // ===========================================================================

  logic                        land_q;
  ref_burst_t                  land_burst_q;
  logic       [           1:0] land_beat_q;
  logic                        land_last_q;
  logic       [           1:0] land_resp_q;
  logic       [  DATA_CHK-1:0] land_data_q;
  logic       [EW_CLIENTS-1:0] land_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q <= 1'b0;
    end else begin
      land_q <= beat;
    end
  end

  always_ff @(posedge clk_i) begin
    land_burst_q       <= rid_burst;
    land_burst_q.stale <= rid_burst.stale || (rid_burst.page && abort_hit(
        abort_i, abort_pos, rid_burst.cmd, rid_burst.pass, rid_burst.lpage
    ));
    land_burst_q.drop  <= rid_burst.drop || burst_named(cut_i, rid_burst);
    land_beat_q        <= beats_q[rid_slot];
    land_last_q        <= rlast_i;
    land_resp_q        <= rresp_i;
    land_data_q        <= rdata_i[DATA_CHK-1:0];
  end

  always_comb begin
    land_rsp = '0;
    if (land_q && !land_burst_q.page) begin
      land_rsp[land_burst_q.client] = 1'b1;
    end
  end

  // ===========================================================================
  // Tracker entries and class counts
  // ===========================================================================

  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0] held;
  logic               alloc;
  logic [EW_ID_W-1:0] alloc_idx;
  logic [  CNT_W-1:0] held_normal;
  logic [  CNT_W-1:0] held_high;
  logic [  CNT_W-1:0] ref_normal;
  logic [  CNT_W-1:0] ref_high;
  logic [  CNT_W-1:0] ref_held;

  assign alloc       = u_dut.u_tracker.alloc_i;
  assign alloc_idx   = u_dut.u_tracker.free_idx_o;
  assign held_normal = u_dut.u_tracker.held_normal_q;
  assign held_high   = u_dut.u_tracker.held_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int e = 0; e < int'(ENTRIES); e++) begin
        if (alloc && (alloc_idx == EW_ID_W'(e))) begin
          held_q[e] <= 1'b1;
        end else if (beat && rlast_i && (rid_i == EW_ID_W'(e))) begin
          held_q[e] <= 1'b0;
        end
      end
    end
  end

  // An entry is held while its AR is presented or its burst is outstanding
  always_comb begin
    held       = out_q;
    ref_normal = '0;
    ref_high   = '0;
    ref_held   = '0;
    if (arvalid) begin
      held[arid_slot] = 1'b1;
      ref_normal      = CNT_W'(!ar_burst.high);
      ref_high        = CNT_W'(ar_burst.high);
    end
    for (int e = 0; e < int'(ENTRIES); e++) begin
      ref_normal = ref_normal + CNT_W'(out_q[e] && !bursts_q[e].high);
      ref_high   = ref_high + CNT_W'(out_q[e] && bursts_q[e].high);
      ref_held   = ref_held + CNT_W'(held_q[e]);
    end
  end

  // ===========================================================================
  // Manager state against the reference
  // ===========================================================================

  // These tie the generator, block queue and tracker entries to the reference
  // so that the proof closes by induction. Stale and drop marks are compared
  // before this cycle's abort and cut, as the manager registers them.
  function automatic logic blk_match(ref_blk_t ref_blk, ew_fetch_blk_t queued);
    return (ref_blk.cmd == queued.cmd) && (ref_blk.high == queued.high) &&
           (ref_blk.side == queued.side) && (ref_blk.stale == queued.stale) &&
           (ref_blk.pass == queued.pass) && (ref_blk.lpage == queued.lpage) &&
           (ref_blk.base == queued.addr) && (ref_blk.unit0 == queued.unit) &&
           (ref_blk.count == queued.unit_count) && (ref_blk.lo == queued.skip_lo) &&
           (ref_blk.hi == queued.skip_hi) && (ref_blk.rel == first_unit(queued));
  endfunction

  function automatic logic entry_match(ref_burst_t ref_burst, ew_trk_entry_t entry);
    return (ref_burst.page == entry.page) &&
           (ref_burst.high == entry.high) && !entry.hoist &&
           (ref_burst.page ? ((ref_burst.cmd == entry.cmd) && (ref_burst.side == entry.side) &&
                              (ref_burst.unit == entry.unit) && (ref_burst.stale == entry.stale) &&
                              (ref_burst.drop == entry.drop) && (ref_burst.pass == entry.pass) &&
                              (ref_burst.lpage == entry.lpage))
                           : ((ref_burst.client == trk_client(entry)) &&
                              (ref_burst.tag == trk_tag(entry))));
  endfunction

  function automatic logic ref_legal(ref_blk_t blk);
    return (blk.count[0] == 1'b0) && (blk.count != '0) && (blk.lo <= blk.count) &&
           (blk.hi <= blk.count) && (blk.rel < 7'(blk.count)) && (blk.rel[0] == PORT[0]) &&
           !((blk.rel >= 7'(blk.lo)) && (blk.rel < 7'(blk.hi))) && (blk.base[8:0] == '0) &&
           (blk.unit0[0] == 1'b0) && ((blk.unit0 & ~RING_MASK) == '0);
  endfunction

  ref_blk_t            gen_blk;
  ref_burst_t          ar_burst_old;
  ew_fetch_blk_t       queue_first;
  ew_fetch_blk_t       queue_second;
  logic                gen_valid;
  logic                gen_live;
  logic                gen_named;
  logic          [1:0] queue_count;
  logic                gen_ok;
  logic                queue_ok;
  logic                entries_ok;
  logic                named_ok;

  assign gen_valid    = u_dut.gen_valid_q;
  assign queue_count  = u_dut.queue_count_q;
  assign queue_first  = u_dut.queue_q[u_dut.queue_rd_q];
  assign queue_second = u_dut.queue_q[!u_dut.queue_rd_q];

  always_comb begin
    gen_blk       = '0;
    gen_blk.cmd   = u_dut.gen_cmd_q;
    gen_blk.high  = u_dut.gen_high_q;
    gen_blk.side  = u_dut.gen_side_q;
    gen_blk.stale = u_dut.gen_stale_q;
    gen_blk.pass  = u_dut.gen_pass_q;
    gen_blk.lpage = u_dut.gen_lpage_q;
    gen_blk.base  = u_dut.gen_base_q;
    gen_blk.unit0 = u_dut.gen_unit0_q;
    gen_blk.count = 6'(u_dut.gen_count_q);
    gen_blk.lo    = 6'(u_dut.gen_lo_q);
    gen_blk.hi    = 6'(u_dut.gen_hi_q);
    gen_blk.rel   = u_dut.gen_rel_q;

    ar_burst_old  = ar_new ? ar_fresh : ar_burst_q;
  end

  // A block loaded into the generator in the first cycle of a cut is still
  // unmarked, and the generator drops it in the next cycle by the held cut
  assign gen_named = cut_run_q && ref_named(cut_prev_q, gen_blk);
  assign gen_live  = gen_valid && !u_dut.gen_drop_q && !gen_named;

  always_comb begin
    int k;

    gen_ok = (u_dut.run_q == live_q) && (queue_count <= 2'd2) &&
             (u_dut.queue_wr_q == (u_dut.queue_rd_q ^ queue_count[0])) &&
             (u_dut.u_tracker.held_hoist_q == '0) && !u_dut.hoist_q;
    for (int b = 0; b < BLOCKS; b++) begin
      if ((3'(b) < blocks_count_q) && !ref_legal(blocks_q[b])) begin
        gen_ok = 1'b0;
      end
    end
    if ((queue_count != '0) && !blk_legal_fn(queue_first)) gen_ok = 1'b0;
    if ((queue_count == 2'd2) && !blk_legal_fn(queue_second)) gen_ok = 1'b0;

    // Generator position within its block
    if (gen_valid) begin
      gen_ok = gen_ok && (u_dut.gen_rel_q[0] == PORT[0]) &&
               (u_dut.gen_rel_q < u_dut.gen_count_q) &&
               !((u_dut.gen_rel_q >= u_dut.gen_lo_q) && (u_dut.gen_rel_q < u_dut.gen_hi_q)) &&
               (u_dut.gen_count_q[0] == 1'b0) && (u_dut.gen_count_q[6] == 1'b0) &&
               (u_dut.gen_lo_q <= u_dut.gen_count_q) && (u_dut.gen_hi_q <= u_dut.gen_count_q) &&
               (u_dut.gen_base_q[8:0] == '0) && (u_dut.gen_unit0_q[0] == 1'b0) &&
               ((u_dut.gen_unit0_q & ~RING_MASK) == '0) &&
               (u_dut.gen_addr_q == u_dut.gen_base_q + (EW_ADDR_W'(u_dut.gen_rel_q) << 8)) &&
               (u_dut.gen_unit_q == ((u_dut.gen_unit0_q + EW_UNIT_W'(u_dut.gen_rel_q)) & RING_MASK));
    end

    // Live generator and queue entries, in order, are the reference list
    k        = 0;
    queue_ok = 1'b1;
    if (gen_live) begin
      queue_ok = queue_ok && (3'(k) < blocks_shift_count) && (gen_blk == blocks_shift[k]);
      k++;
    end
    if ((queue_count != '0) && !queue_first.drop && blk_owes(queue_first)) begin
      queue_ok = queue_ok && (3'(k) < blocks_shift_count) &&
          blk_match(blocks_shift[k], queue_first);
      k++;
    end
    if ((queue_count == 2'd2) && !queue_second.drop && blk_owes(queue_second)) begin
      queue_ok = queue_ok && (3'(k) < blocks_shift_count) &&
          blk_match(blocks_shift[k], queue_second);
      k++;
    end
    queue_ok = queue_ok && (blocks_shift_count == 3'(k));
  end

  // The cut of the last cycle has marked everything it names
  always_comb begin
    named_ok = !(gen_valid && !u_dut.gen_drop_q && gen_named) || !cut_long_q;
    for (int b = 0; b < BLOCKS; b++) begin
      if ((3'(b) < blocks_count_q) && cut_run_q && ref_named(cut_prev_q, blocks_q[b])) begin
        named_ok = 1'b0;
      end
    end
    if ((queue_count != '0) && cut_run_q && !queue_first.drop && cut_drop(
            cut_prev_q, queue_first.high, queue_first.cmd, queue_first.pass, queue_first.lpage
        )) begin
      named_ok = 1'b0;
    end
    if ((queue_count == 2'd2) && cut_run_q && !queue_second.drop && cut_drop(
            cut_prev_q, queue_second.high, queue_second.cmd, queue_second.pass, queue_second.lpage
        )) begin
      named_ok = 1'b0;
    end
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (out_q[e] && cut_run_q && burst_named(cut_prev_q, bursts_q[e]) && !bursts_q[e].drop) begin
        named_ok = 1'b0;
      end
    end
  end

  always_comb begin
    entries_ok = 1'b1;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (out_q[e]) begin
        entries_ok = entries_ok && entry_match(bursts_q[e], u_dut.u_tracker.entry_q[e]) &&
            (beats_q[e] == u_dut.u_tracker.entry_q[e].beat);
      end
    end
    if (arvalid) begin
      entries_ok = entries_ok && entry_match(ar_burst_old, u_dut.u_tracker.entry_q[arid_slot]) &&
          (u_dut.u_tracker.entry_q[arid_slot].beat == '0);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // A cut is held unchanged until it is cleared, and for two cycles at least
  logic blk_legal;
  logic cl_legal;
  logic r_legal;
  logic cut_legal;

  assign blk_legal = !blk_valid_i || blk_legal_fn(blk_i);
  assign cl_legal  = !cl_valid_i ||
                     ((32'(cl_client_i) < EW_CLIENTS) && (cl_req_i.addr[8] == PORT[0]));
  assign r_legal   = !rvalid_i ||
                     ((32'(rid_i) < ENTRIES) && out_q[rid_slot] &&
                      (rlast_i == (beats_q[rid_slot] == rid_burst.len)));
  assign cut_legal = !cut_run_q || (cut_i == cut_prev_q) || (!cut_i.valid && cut_long_q);

`ifdef FORMAL
  always_comb begin
    m_blk_legal : assume (blk_legal);
    m_cl_legal : assume (cl_legal);
    m_r_legal : assume (r_legal);
    m_cut_legal : assume (cut_legal);
  end
`else
  m_blk_legal :
  assume property (@(posedge clk_i) blk_legal);
  m_cl_legal :
  assume property (@(posedge clk_i) cl_legal);
  m_r_legal :
  assume property (@(posedge clk_i) r_legal);
  m_cut_legal :
  assume property (@(posedge clk_i) cut_legal);
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic skip_issue;
  logic drop_beat;

  assign skip_issue = u_dut.page_go && (u_dut.gen_lo_q < u_dut.gen_hi_q) &&
                      (u_dut.gen_rel_q > u_dut.gen_hi_q);
  assign drop_beat = land_q && land_burst_q.page && land_burst_q.drop && !land_burst_q.stale;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_page_last : cover (stage_wr_valid && (stage_wr.offset[7:6] == 2'd3));
      c_client_last : cover ((cl_rsp_valid != '0) && cl_rsp.last);
      c_stale_done : cover (stage_done_valid && stage_done.stale);
      c_entries_full : cover ((held_normal + held_high) == CNT_W'(ENTRIES - 1));
      c_normal_full : cover ((held_normal == CNT_W'(NORMAL)) && (held_high != '0));
      c_skip_issue : cover (skip_issue);
      c_drop_beat : cover (drop_beat && land_last_q);
      c_drop_queued : cover (u_dut.gen_drop && u_dut.gen_drop_q);
    end
  end
`else
  c_page_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    stage_wr_valid && (stage_wr.offset[7:6] == 2'd3));
  c_client_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cl_rsp_valid != '0) && cl_rsp.last);
  c_stale_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_done_valid && stage_done.stale);
  c_entries_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (held_normal + held_high) == CNT_W'(ENTRIES - 1));
  c_normal_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (held_normal == CNT_W'(NORMAL)) && (held_high != '0));
  c_skip_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_issue);
  c_drop_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_beat && land_last_q);
  c_drop_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.gen_drop && u_dut.gen_drop_q);
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic reset_quiet;
  logic ar_fields;
  logic rsp_fields;
  logic wr_fields;
  logic done_fields;
  logic blocks_drained;

  assign reset_quiet = !arvalid && !rready && !stage_wr_valid && !stage_done_valid &&
                       (cl_rsp_valid == '0) && (kill == '0) && !blk_ready && !cl_ready;

  assign ar_fields = (32'(arid) < ENTRIES) && !out_q[arid_slot] &&
                     (arsize == 3'd6) && (arburst == 2'b01) &&
                     (arlen == 8'(ar_burst.len)) && (araddr == ar_burst.addr) &&
                     (araddr[8] == PORT[0]);

  assign rsp_fields = (cl_rsp.tag == land_burst_q.tag) && (cl_rsp.beat == land_beat_q) &&
                      (cl_rsp.last == land_last_q) && (cl_rsp.resp == land_resp_q) &&
                      (cl_rsp.data[DATA_CHK-1:0] == land_data_q);

  assign wr_fields = (stage_wr.offset == {land_burst_q.unit, land_beat_q, 6'd0}) &&
                     (stage_wr.side == land_burst_q.side) &&
                     (stage_wr.data[DATA_CHK-1:0] == land_data_q);

  assign done_fields = (stage_done.unit == land_burst_q.unit) &&
                       (stage_done.side == land_burst_q.side) &&
                       (stage_done.stale == land_burst_q.stale);

  // The last burst of a block may be on its way from the generator to AR
  assign blocks_drained = (blocks_count_q == '0) ||
                          ((blocks_count_q == 3'd1) && page_new && (blocks_shift_count == '0));

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      // AR channel
      f_ar_fields : assert (!arvalid || ar_fields);
      f_ar_owed : assert (!page_new || (blocks_count_q != '0));
      f_rready : assert (rready || (!live_q && (out_q == '0)));
      if (live_q && ar_wait_q) begin
        f_ar_hold :
        assert (arvalid && (arid == arid_q) && (araddr == araddr_q) && (arlen == arlen_q));
      end

      // Tracker entries
      f_one_alloc : assert (!(u_dut.client_go && u_dut.page_go));
      f_alloc_fresh :
      assert (!alloc || ((32'(alloc_idx) < ENTRIES) && !held_q[alloc_idx[IDX_W-1:0]]));
      f_held_match : assert (held_q == held);
      f_free_match : assert (held_q == ~u_dut.u_tracker.free_q);
      f_normal_cnt : assert (held_normal == ref_normal);
      f_high_cnt : assert (held_high == ref_high);
      f_normal_bound : assert (held_normal <= CNT_W'(NORMAL));
      f_high_bound : assert (held_high <= CNT_W'(ENTRIES));
      f_total_bound : assert ((held_normal + held_high) == ref_held);
      f_spare_entry : assert ((held_normal + held_high) <= CNT_W'(ENTRIES - 1));

      // Landing
      f_rsp_route : assert (cl_rsp_valid == land_rsp);
      f_rsp_fields : assert (!(land_q && !land_burst_q.page) || rsp_fields);
      f_wr_route :
      assert (stage_wr_valid ==
                             (land_q && land_burst_q.page && !land_burst_q.stale &&
                              !land_burst_q.drop));
      f_wr_fields : assert (!stage_wr_valid || wr_fields);
      f_done_route :
      assert (stage_done_valid ==
                             (land_q && land_burst_q.page && land_last_q && !land_burst_q.drop));
      f_done_fields : assert (!stage_done_valid || done_fields);

      // Blocks
      f_blocks_bound : assert (!blocks_over && (blocks_count_q <= 3'd3));
      f_blocks_issued : assert (!(blk_empty && !u_dut.gen_valid_q) || blocks_drained);

      // Induction strengthening
      f_gen_match : assert (gen_ok);
      f_queue_match : assert (queue_ok);
      f_entries_match : assert (entries_ok);
      f_named_match : assert (named_ok);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_ar_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> ar_fields);
  a_ar_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_new |-> blocks_count_q != '0);
  a_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q || (out_q != '0) |-> rready);
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid && !arready_i |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));
  a_one_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(u_dut.client_go && u_dut.page_go));
  a_alloc_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc |-> (32'(alloc_idx) < ENTRIES) && !held_q[alloc_idx[IDX_W-1:0]]);
  a_held_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == held);
  a_free_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == ~u_dut.u_tracker.free_q);
  a_normal_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_normal == ref_normal);
  a_high_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_high == ref_high);
  a_normal_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_normal <= CNT_W'(NORMAL));
  a_high_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_high <= CNT_W'(ENTRIES));
  a_total_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_normal + held_high) == ref_held);
  a_spare_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_normal + held_high) <= CNT_W'(ENTRIES - 1));
  a_rsp_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cl_rsp_valid == land_rsp);
  a_rsp_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    land_q && !land_burst_q.page |-> rsp_fields);
  a_wr_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_wr_valid == (land_q && land_burst_q.page && !land_burst_q.stale && !land_burst_q.drop));
  a_wr_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_wr_valid |-> wr_fields);
  a_done_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_done_valid == (land_q && land_burst_q.page && land_last_q && !land_burst_q.drop));
  a_done_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_done_valid |-> done_fields);
  a_blocks_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !blocks_over && (blocks_count_q <= 3'd3));
  a_blocks_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blk_empty && !u_dut.gen_valid_q |-> blocks_drained);
  a_gen_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_ok);
  a_queue_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);
  a_entries_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_ok);
  a_named_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) named_ok);
`endif

endmodule
