// =============================================================================
// ew_rd_mgr.sv
// AXI4 read manager of one port
// =============================================================================

module ew_rd_mgr
  import ew_pkg::*;
  import ew_kv_fetch_pkg::*;
#(
    parameter ew_cfg_t     CFG          = EW_CFG_DEFAULT,
    parameter int unsigned PORT         = 0,
    parameter type         rd_req_t     = ew_rd_req_t,
    parameter type         rd_rsp_t     = ew_rd_rsp_t,
    parameter type         stage_wr_t   = ew_stage_wr_t,
    parameter type         stage_done_t = ew_stage_done_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Page blocks
    input  logic          blk_valid_i,
    input  ew_fetch_blk_t blk_i,
    output logic          blk_ready_o,
    output logic          blk_empty_o,

    // Winning client at this port
    input  logic                  cl_valid_i,
    input  rd_req_t               cl_req_i,
    input  logic    [EW_CL_W-1:0] cl_client_i,
    output logic                  cl_ready_o,

    input logic    [EW_SLOTS-1:0]               abort_i,
    input logic    [EW_SLOTS-1:0]               abort_port_i,
    input logic    [         1:0][EW_POS_W-1:0] kill_pos_i,
    input logic    [EW_SLOTS-1:0][         1:0] abort_code_i,
    input ew_cut_t                              cut_i,

    // Read-ahead key burst, issued ahead of every other read of this port
    input  logic                 hoist_ar_valid_i,
    output logic                 hoist_ar_ready_o,
    input  logic [EW_ADDR_W-1:0] hoist_ar_addr_i,
    input  logic [ EW_CMD_W-1:0] hoist_ar_cmd_i,
    output logic                 hoist_beat_o,
    output logic                 hoist_last_o,
    output logic [          1:0] hoist_resp_o,
    output logic [EW_DATA_W-1:0] hoist_data_o,

    // Replay of the read-ahead buffer into a staging unit
    input  logic                 replay_valid_i,
    output logic                 replay_ready_o,
    input  logic [EW_UNIT_W-1:0] replay_unit_i,
    input  logic [          1:0] replay_beat_i,
    input  logic [EW_DATA_W-1:0] replay_data_i,
    input  logic [          1:0] replay_resp_i,
    input  logic                 replay_stale_i,
    input  logic [ EW_CMD_W-1:0] replay_cmd_i,

    // AR channel
    output logic [  EW_ID_W-1:0] arid_o,
    output logic [EW_ADDR_W-1:0] araddr_o,
    output logic [          7:0] arlen_o,
    output logic [          2:0] arsize_o,
    output logic [          1:0] arburst_o,
    output logic                 arvalid_o,
    input  logic                 arready_i,

    // R channel
    input  logic [  EW_ID_W-1:0] rid_i,
    input  logic [EW_DATA_W-1:0] rdata_i,
    input  logic [          1:0] rresp_i,
    input  logic                 rlast_i,
    input  logic                 rvalid_i,
    output logic                 rready_o,

    // Landing
    output logic                         stage_wr_valid_o,
    output stage_wr_t                    stage_wr_o,
    output logic                         stage_done_valid_o,
    output stage_done_t                  stage_done_o,
    output logic        [EW_CLIENTS-1:0] cl_rsp_valid_o,
    output rd_rsp_t                      cl_rsp_o,

    // Error on a page burst
    output logic [EW_SLOTS-1:0] kill_o,
    output logic [         1:0] kill_resp_o,
    output logic [EW_POS_W-1:0] kill_pos_o,

    // Statistics, qualified by the AR handshake
    output logic                stat_ar_page_o,
    output logic                stat_ar_key_o,
    output logic [EW_CMD_W-1:0] stat_ar_cmd_o,
    output logic                stat_trk_stall_o
);

  localparam int unsigned QDEPTH = 2;
  localparam int unsigned RING_UNITS = CFG.stage_bytes / EW_BURST_B;
  localparam logic [EW_UNIT_W-1:0] RING_MASK = EW_UNIT_W'(RING_UNITS - 1);
  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] PAGE_LEN = 2'd3;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Block queue
  // ===========================================================================

  // Entries stay markable, so an abort reaches blocks that have not issued yet
  ew_fetch_blk_t       queue_q       [QDEPTH];
  logic                queue_rd_q;
  logic                queue_wr_q;
  logic          [1:0] queue_count_q;
  ew_fetch_blk_t       queue_head;
  logic                queue_push;
  logic                queue_pop;

  assign blk_ready_o = run_q && (queue_count_q != 2'(QDEPTH));
  assign blk_empty_o = (queue_count_q == '0);
  assign queue_push  = blk_valid_i && blk_ready_o;
  assign queue_head  = queue_q[queue_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q    <= 1'b0;
      queue_wr_q    <= 1'b0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_q <= !queue_wr_q;
      end
      if (queue_pop) begin
        queue_rd_q <= !queue_rd_q;
      end
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(QDEPTH); i++) begin
      if (queue_push && (queue_wr_q == i[0])) begin
        queue_q[i] <= blk_i;
        queue_q[i].stale <= blk_i.stale || kill_hit(
            abort_i, abort_port_i, kill_pos_i, blk_i.cmd, blk_i.pass, blk_i.lpage
        );
        queue_q[i].drop <= blk_i.drop || cut_drop(
            cut_i, blk_i.high, blk_i.cmd, blk_i.pass, blk_i.lpage
        );
      end else begin
        if (kill_hit(
                abort_i, abort_port_i, kill_pos_i, queue_q[i].cmd, queue_q[i].pass,
                queue_q[i].lpage
            )) begin
          queue_q[i].stale <= 1'b1;
        end
        if (cut_drop(
                cut_i, queue_q[i].high, queue_q[i].cmd, queue_q[i].pass, queue_q[i].lpage
            )) begin
          queue_q[i].drop <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Page burst generator
  // ===========================================================================

  logic                  gen_valid_q;
  logic [ EW_ADDR_W-1:0] gen_addr_q;
  logic [ EW_ADDR_W-1:0] gen_base_q;
  logic [ EW_UNIT_W-1:0] gen_unit_q;
  logic [ EW_UNIT_W-1:0] gen_unit0_q;
  logic [           6:0] gen_rel_q;
  logic [           6:0] gen_count_q;
  logic [           6:0] gen_lo_q;
  logic [           6:0] gen_hi_q;
  logic                  gen_side_q;
  logic [  EW_CMD_W-1:0] gen_cmd_q;
  logic                  gen_high_q;
  logic                  gen_stale_q;
  logic [ EW_PASS_W-1:0] gen_pass_q;
  logic [EW_LPAGE_W-1:0] gen_lpage_q;
  logic                  gen_drop;
  logic                  gen_drop_q;
  logic                  gen_abort;
  logic                  head_abort;
  logic                  gen_skip;
  logic                  gen_load;
  logic                  gen_last;
  logic [           6:0] head_rel;
  logic [           6:0] next_rel;
  logic                  page_go;
  logic                  client_go;

  // First unit at or after rel on this port that is not appended rows
  function automatic logic [6:0] port_unit(input logic [6:0] rel, input logic [6:0] lo,
                                           input logic [6:0] hi);
    logic [6:0] past;
    past = hi + 7'(hi[0] != PORT[0]);
    return ((rel >= lo) && (rel < hi)) ? past : rel;
  endfunction

  // This port takes every other burst of a block, starting at unit PORT, and
  // jumps over the bursts that lie within appended rows. A block with no
  // burst left for this port leaves the generator in the cycle it is loaded.
  // A block cut off by a suspend is dropped whole, with no AR, since the
  // staging buffer frees its units without waiting for data.
  assign gen_drop  = gen_valid_q && (gen_drop_q ||
                     cut_drop(cut_i, gen_high_q, gen_cmd_q, gen_pass_q, gen_lpage_q));
  assign gen_abort = kill_hit(abort_i, abort_port_i, kill_pos_i, gen_cmd_q, gen_pass_q,
                              gen_lpage_q);
  assign head_abort = kill_hit(
      abort_i, abort_port_i, kill_pos_i, queue_head.cmd, queue_head.pass, queue_head.lpage
  );
  assign gen_skip  = queue_head.skip && (PORT == 0);
  assign head_rel  = port_unit(7'(PORT) + (gen_skip ? 7'd2 : 7'd0), 7'(queue_head.skip_lo),
                               7'(queue_head.skip_hi));
  assign next_rel  = port_unit(gen_rel_q + 7'd2, gen_lo_q, gen_hi_q);
  assign gen_last  = (next_rel >= gen_count_q);
  assign gen_load  = (queue_count_q != '0) &&
                     (!gen_valid_q || gen_drop || (page_go && gen_last));
  assign queue_pop = gen_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
    end else if (gen_load) begin
      gen_valid_q <= (head_rel < 7'(queue_head.unit_count));
    end else if (gen_drop || (page_go && gen_last)) begin
      gen_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_load) begin
      gen_base_q  <= queue_head.addr;
      gen_addr_q  <= queue_head.addr + (EW_ADDR_W'(head_rel) << 8);
      gen_unit0_q <= queue_head.unit;
      gen_unit_q  <= (queue_head.unit + EW_UNIT_W'(head_rel)) & RING_MASK;
      gen_rel_q   <= head_rel;
      gen_count_q <= 7'(queue_head.unit_count);
      gen_lo_q    <= 7'(queue_head.skip_lo);
      gen_hi_q    <= 7'(queue_head.skip_hi);
      gen_side_q  <= queue_head.side;
      gen_cmd_q   <= queue_head.cmd;
      gen_high_q  <= queue_head.high;
      gen_pass_q  <= queue_head.pass;
      gen_lpage_q <= queue_head.lpage;
      gen_drop_q  <= queue_head.drop;
      gen_stale_q <= queue_head.stale || head_abort;
    end else begin
      if (page_go) begin
        gen_addr_q <= gen_base_q + (EW_ADDR_W'(next_rel) << 8);
        gen_unit_q <= (gen_unit0_q + EW_UNIT_W'(next_rel)) & RING_MASK;
        gen_rel_q  <= next_rel;
      end
      if (gen_abort) begin
        gen_stale_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                        ar_free;
  logic                        trk_free_ok;
  logic          [EW_ID_W-1:0] trk_free_idx;
  logic                        trk_normal_ok;
  logic                        trk_high_ok;
  ew_trk_entry_t               alloc_entry;
  logic          [        1:0] alloc_len;
  logic                        ar_valid_q;
  logic                        hoist_go;

  // The read-ahead burst goes first. Clients are normal class and win over
  // page data at this port.
  assign ar_free          = !ar_valid_q || arready_i;
  assign hoist_go         = hoist_ar_valid_i && ar_free && trk_free_ok;
  assign hoist_ar_ready_o = hoist_go;
  assign cl_ready_o       = ar_free && trk_normal_ok && !hoist_ar_valid_i;
  assign client_go        = cl_valid_i && cl_ready_o;
  assign page_go          = gen_valid_q && ar_free && !client_go && !hoist_ar_valid_i && !gen_drop
                            && (gen_high_q ? trk_high_ok : trk_normal_ok);

  always_comb begin
    alloc_entry        = '0;
    alloc_entry.page   = page_go;
    alloc_entry.hoist  = hoist_go;
    alloc_entry.high   = hoist_go || (page_go && gen_high_q);
    alloc_entry.side   = gen_side_q;
    alloc_entry.unit   = gen_unit_q;
    alloc_entry.cmd    = hoist_go ? hoist_ar_cmd_i : gen_cmd_q;
    alloc_entry.pass   = gen_pass_q;
    alloc_entry.lpage  = client_go ? trk_client_bits(cl_client_i, cl_req_i.tag) : gen_lpage_q;
    alloc_entry.stale  = page_go && gen_stale_q;
  end

  assign alloc_len = client_go ? cl_req_i.len : PAGE_LEN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= hoist_go || client_go || page_go;
    end
  end

  logic                ar_page_q;
  logic                ar_key_q;
  logic [EW_CMD_W-1:0] ar_cmd_q;

  always_ff @(posedge clk_i) begin
    if (hoist_go || client_go || page_go) begin
      arid_o    <= trk_free_idx;
      araddr_o  <= hoist_go ? hoist_ar_addr_i : (client_go ? cl_req_i.addr : gen_addr_q);
      arlen_o   <= 8'(alloc_len);
      ar_page_q <= hoist_go || page_go;
      ar_key_q  <= hoist_go || (page_go && !gen_side_q && !gen_stale_q && !gen_abort);
      ar_cmd_q  <= alloc_entry.cmd;
    end
  end

  // A read that has the AR register but no tracker entry it may take
  assign stat_ar_page_o   = ar_page_q;
  assign stat_ar_key_o    = ar_key_q;
  assign stat_ar_cmd_o    = ar_cmd_q;
  assign stat_trk_stall_o = ar_free && ((hoist_ar_valid_i && !trk_free_ok) ||
                            (cl_valid_i && !trk_normal_ok) || (gen_valid_q && !client_go &&
                            !gen_drop && !(gen_high_q ? trk_high_ok : trk_normal_ok)));

  assign arvalid_o = ar_valid_q;
  assign arsize_o  = SIZE_64B;
  assign arburst_o = BURST_INCR;

  // ===========================================================================
  // Tracker
  // ===========================================================================

  ew_trk_entry_t       rd_entry;
  logic                rd_held;
  logic                beat;
  logic          [1:0] resp_all;
  logic                stale_now;
  logic          [1:0] stale_resp;

  // The replay of the read-ahead buffer holds R for its four cycles
  assign rready_o = run_q && !replay_valid_i;
  assign beat     = rvalid_i && rready_o;

  ew_rd_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (hoist_go || client_go || page_go),
      .alloc_entry_i(alloc_entry),
      .free_ok_o    (trk_free_ok),
      .free_idx_o   (trk_free_idx),
      .normal_ok_o  (trk_normal_ok),
      .high_ok_o    (trk_high_ok),
      .rd_idx_i     (rid_i),
      .rd_entry_o   (rd_entry),
      .rd_held_o    (rd_held),
      .beat_i       (beat),
      .last_i       (rlast_i),
      .resp_i       (resp_all),
      .abort_i      (abort_i),
      .abort_port_i (abort_port_i),
      .kill_pos_i   (kill_pos_i),
      .cut_i        (cut_i)
  );

  // ===========================================================================
  // Landing
  // ===========================================================================

  logic                  wr_valid_q;
  logic                  done_valid_q;
  logic [EW_CLIENTS-1:0] rsp_valid_q;
  logic [  EW_SLOTS-1:0] kill_q;
  logic [  EW_POS_W-1:0] kill_pos_q;
  logic [ EW_DATA_W-1:0] data_q;
  logic                  side_q;
  logic [ EW_UNIT_W-1:0] unit_q;
  logic [           1:0] beat_q;
  logic [           1:0] resp_q;
  logic [           1:0] beat_resp_q;
  logic                  stale_q;
  logic                  last_q;
  logic [  EW_TAG_W-1:0] tag_q;
  logic                  hoist_q;
  logic                  drop_now;
  logic                  replay_go;
  logic [           1:0] replay_resp;

  // DECERR outranks SLVERR, which outranks OKAY
  assign resp_all  = (rresp_i > rd_entry.resp) ? rresp_i : rd_entry.resp;
  assign stale_now = rd_entry.page && (rd_entry.stale || kill_hit(
      abort_i, abort_port_i, kill_pos_i, rd_entry.cmd, rd_entry.pass, rd_entry.lpage
  ));
  assign drop_now  = rd_entry.page && (rd_entry.drop ||
                     cut_drop(cut_i, rd_entry.high, rd_entry.cmd, rd_entry.pass, rd_entry.lpage));

  assign replay_ready_o = run_q;
  assign replay_go      = replay_valid_i && replay_ready_o;
  assign replay_resp    = (replay_stale_i && (abort_code_i[replay_cmd_i] > replay_resp_i)) ?
                          abort_code_i[replay_cmd_i] : replay_resp_i;

  // A stale burst reports its command's abort code, so a page emptied by the
  // abort carries the same detail as the failing burst, whichever comes first
  // in page order.
  assign stale_resp = (abort_code_i[rd_entry.cmd] > resp_all) ? abort_code_i[rd_entry.cmd] : resp_all;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q   <= 1'b0;
      done_valid_q <= 1'b0;
      rsp_valid_q  <= '0;
      kill_q       <= '0;
      hoist_q      <= 1'b0;
    end else begin
      wr_valid_q   <= (beat && rd_entry.page && !stale_now && !drop_now)
                      || (replay_go && !replay_stale_i);
      done_valid_q <= (beat && rd_entry.page && rlast_i && !drop_now)
                      || (replay_go && (replay_beat_i == PAGE_LEN));
      rsp_valid_q  <= '0;
      kill_q       <= '0;
      hoist_q      <= beat && rd_entry.hoist;
      if (beat && !rd_entry.page && !rd_entry.hoist) begin
        rsp_valid_q[trk_client(rd_entry)] <= 1'b1;
      end
      if (beat && rd_entry.page && rlast_i && !stale_now && !drop_now && resp_all[1]) begin
        kill_q[rd_entry.cmd] <= 1'b1;
      end
      if (replay_go && (replay_beat_i == PAGE_LEN) && !replay_stale_i && replay_resp_i[1]) begin
        kill_q[replay_cmd_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      data_q      <= rdata_i;
      side_q      <= rd_entry.side;
      unit_q      <= rd_entry.unit;
      beat_q      <= rd_entry.beat;
      resp_q      <= stale_now ? stale_resp : resp_all;
      beat_resp_q <= rresp_i;
      stale_q     <= stale_now;
      last_q      <= rlast_i;
      tag_q       <= trk_tag(rd_entry);
      kill_pos_q  <= {rd_entry.pass, rd_entry.lpage};
    end else if (replay_go) begin
      data_q      <= replay_data_i;
      side_q      <= 1'b0;
      unit_q      <= replay_unit_i;
      beat_q      <= replay_beat_i;
      resp_q      <= replay_resp;
      beat_resp_q <= replay_resp_i;
      stale_q     <= replay_stale_i;
      last_q      <= (replay_beat_i == PAGE_LEN);
      // The replayed burst is the first page's, so its abort covers every page
      kill_pos_q  <= '0;
    end
  end

  always_comb begin
    stage_wr_o         = '0;
    stage_wr_o.side    = side_q;
    stage_wr_o.offset  = {unit_q, beat_q, 6'd0};
    stage_wr_o.data    = data_q;

    stage_done_o       = '0;
    stage_done_o.side  = side_q;
    stage_done_o.unit  = unit_q;
    stage_done_o.resp  = resp_q;
    stage_done_o.stale = stale_q;

    cl_rsp_o           = '0;
    cl_rsp_o.tag       = tag_q;
    cl_rsp_o.beat      = beat_q;
    cl_rsp_o.last      = last_q;
    cl_rsp_o.resp      = beat_resp_q;
    cl_rsp_o.data      = data_q;
  end

  assign stage_wr_valid_o   = wr_valid_q;
  assign stage_done_valid_o = done_valid_q;
  assign cl_rsp_valid_o     = rsp_valid_q;
  assign kill_o             = kill_q;
  assign kill_resp_o        = resp_q;
  assign kill_pos_o         = kill_pos_q;
  assign hoist_beat_o       = hoist_q;
  assign hoist_last_o       = last_q;
  assign hoist_resp_o       = beat_resp_q;
  assign hoist_data_o       = data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (arvalid_o && !arready_i) |=> arvalid_o && $stable(
      arid_o
  ) && $stable(
      araddr_o
  ) && $stable(
      arlen_o
  ));
  a_ar_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_o |-> (araddr_o[8] == PORT[0]));
  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> rd_held);
  // Burst lengths, kept for this check only
  logic [1:0] len_q[1 << EW_ID_W];

  always_ff @(posedge clk_i) begin
    if (hoist_go || client_go || page_go) begin
      len_q[trk_free_idx] <= alloc_len;
    end
  end

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat |-> (rlast_i == (rd_entry.beat == len_q[rid_i])));
  a_done_with_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_done_valid_o && !stage_done_o.stale) |-> stage_wr_valid_o);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q <= 2'(QDEPTH));
  a_block_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_push |-> (blk_i.unit_count[0] == 1'b0) && (blk_i.unit_count != '0) &&
                   (blk_i.unit[0] == 1'b0) && (blk_i.addr[8:0] == '0));
  a_client_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (beat && !rd_entry.page && !rd_entry.hoist) |-> !rd_entry.high);
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({hoist_go, client_go, page_go}));
  a_no_dropped_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (beat && drop_now) |=> !stage_wr_valid_o && !stage_done_valid_o && (kill_o == '0));
  a_no_dropped_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_go |-> !gen_drop_q && !cut_drop(
      cut_i, gen_high_q, gen_cmd_q, gen_pass_q, gen_lpage_q
  ));
  a_hoist_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(hoist_ar_valid_i && ((PORT != 0) || (hoist_ar_addr_i[8:0] != '0))));
  a_replay_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(replay_valid_i && ((PORT != 0) || replay_unit_i[0])));
  a_skip_outside_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gen_load && gen_skip) |-> (queue_head.skip_lo != '0) || (queue_head.skip_hi == '0));
  a_issue_outside_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    page_go |-> !((gen_rel_q >= gen_lo_q) && (gen_rel_q < gen_hi_q)) && (gen_rel_q < gen_count_q)
                && (gen_rel_q[0] == PORT[0]));
  a_replay_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (replay_valid_i && (replay_beat_i != PAGE_LEN)) |=> replay_valid_i);
  a_rready_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rready_o |-> replay_valid_i || !run_q);
`endif

endmodule
