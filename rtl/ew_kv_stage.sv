// =============================================================================
// ew_kv_stage.sv
// KV staging buffer
// =============================================================================

module ew_kv_stage
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG          = EW_CFG_DEFAULT,
    parameter type     stage_wr_t   = ew_stage_wr_t,
    parameter type     stage_done_t = ew_stage_done_t,
    parameter type     stage_page_t = ew_stage_page_t,
    parameter type     kchunk_t     = ew_kchunk_t,
    parameter type     vchunk_t     = ew_vchunk_t,
    parameter type     rd_req_t     = ew_rd_req_t,
    parameter type     rd_rsp_t     = ew_rd_rsp_t,
    parameter type     app_wr_t     = ew_app_wr_t,
    parameter type     app_ready_t  = ew_app_ready_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Fetch engine
    input  logic        [1:0]      stage_wr_valid_i,
    input  stage_wr_t   [1:0]      stage_wr_i,
    input  logic        [1:0]      stage_done_valid_i,
    input  stage_done_t [1:0]      stage_done_i,
    input  logic                   stage_page_valid_i,
    output logic                   stage_page_ready_o,
    input  stage_page_t            stage_page_i,
    output logic        [1:0]      stage_free_valid_o,
    output logic        [1:0][5:0] stage_free_units_o,

    // Suspend cut
    input ew_cut_t cut_i,

    // Append store
    input logic       app_wr_valid_i,
    input app_wr_t    app_wr_i,
    input logic       app_ready_valid_i,
    input app_ready_t app_ready_i,
    input logic       app_claim_valid_i,
    input logic       app_claim_high_i,

    // FP8 scale reads
    output logic                        scale_req_valid_o,
    input  logic                        scale_req_ready_i,
    output rd_req_t                     scale_req_o,
    input  logic    [              1:0] scale_rsp_valid_i,
    input  rd_rsp_t [              1:0] scale_rsp_i,
    output logic    [(1<<EW_CMD_W)-1:0] scale_abort_o,

    // Key chunks, with the page's K and V scales
    output logic           key_valid_o,
    input  logic           key_ready_i,
    output kchunk_t        key_o,
    output logic    [31:0] key_kscale_o,
    output logic    [31:0] key_vscale_o,

    // Value chunks
    output logic    val_valid_o,
    input  logic    val_ready_i,
    output vchunk_t val_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // One record per page until both sides have handed out its last chunk. 32
  // records cover a full side of 1 KB blocks.
  localparam int unsigned PAGE_DEPTH = 32;
  localparam int unsigned INDEX_W = $clog2(PAGE_DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned KEYS = 0;
  localparam int unsigned VALUES = 1;

  // ===========================================================================
  // Page records
  // ===========================================================================

  // A record keeps the fields that place, order and qualify the page's
  // chunks. The whole job goes out with the chunks and is kept in a register
  // file per side, read at that side's retire pointer.
  typedef struct packed {
    logic [EW_CMD_W-1:0]   cmd;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
    logic                  high;
    logic                  susp;
  } stage_order_t;

  typedef struct packed {
    logic [EW_UNIT_W-1:0] k_unit;
    logic [EW_UNIT_W-1:0] v_unit;
    logic [5:0]           unit_count;
    stage_order_t         order;
    logic                 err_ok;
    logic [1:0]           dcode;
    logic                 fp8;
    logic [3:0]           tok_hi;
    logic                 app_here;
    logic [3:0]           app_tok;
    logic [2:0]           app_row;
  } stage_rec_t;

  function automatic stage_rec_t record_of(input stage_page_t page);
    stage_rec_t rec;
    rec.k_unit      = page.k_unit;
    rec.v_unit      = page.v_unit;
    rec.unit_count  = page.unit_count;
    rec.order.cmd   = page.job.cmd;
    rec.order.pass  = page.job.pass;
    rec.order.lpage = page.job.lpage;
    rec.order.high  = page.job.high;
    rec.order.susp  = page.job.susp;
    rec.err_ok      = (page.job.err == EW_ST_OK);
    rec.dcode       = page.job.dcode;
    rec.fp8         = page.job.fp8;
    rec.tok_hi      = page.job.tok_hi;
    rec.app_here    = page.job.app_here;
    rec.app_tok     = page.job.app_tok;
    rec.app_row     = page.job.app_row;
    return rec;
  endfunction

  // A suspend cut applies to the page as it would to its job
  function automatic logic rec_stale(input ew_cut_t cut, input stage_order_t order);
    ew_job_t job;
    job       = '0;
    job.cmd   = order.cmd;
    job.pass  = order.pass;
    job.lpage = order.lpage;
    job.high  = order.high;
    job.susp  = order.susp;
    return job_stale(cut, job);
  endfunction

  stage_rec_t                        rec_q       [PAGE_DEPTH];
  logic       [PTR_W-1:0]            wr_ptr_q;
  logic                              run_q;

  logic       [      1:0][PTR_W-1:0] issue_ptr;
  logic       [      1:0][PTR_W-1:0] retire_ptr;
  logic       [      1:0][PTR_W-1:0] retire_next;
  logic       [      1:0][PTR_W-1:0] held;
  logic                              page_push;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      held[s] = wr_ptr_q - retire_ptr[s];
    end
  end

  logic scale_room;

  assign stage_page_ready_o = run_q && !held[KEYS][INDEX_W] && !held[VALUES][INDEX_W] && scale_room;
  assign page_push = stage_page_valid_i && stage_page_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= 1'b0;
      wr_ptr_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (page_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_push) begin
      rec_q[wr_ptr_q[INDEX_W-1:0]] <= record_of(stage_page_i);
    end
  end

  // ===========================================================================
  // FP8 scales
  // ===========================================================================

  logic       key_hold;
  logic       key_bad;
  logic [1:0] key_resp;

  if (CFG.fp8_en) begin : g_scale
    ew_fp8_scale #(
        .DEPTH   (PAGE_DEPTH),
        .rd_req_t(rd_req_t),
        .rd_rsp_t(rd_rsp_t)
    ) u_scale (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .page_push_i       (page_push),
        .page_room_o       (scale_room),
        .page_index_i      (wr_ptr_q[INDEX_W-1:0]),
        .page_want_i       (stage_page_i.job.fp8 && (stage_page_i.unit_count != '0)),
        .page_scale_base_i (stage_page_i.job.scale_base),
        .page_ppage_i      (stage_page_i.job.ppage),
        .page_scale_shift_i(stage_page_i.job.scale_shift),
        .req_valid_o       (scale_req_valid_o),
        .req_ready_i       (scale_req_ready_i),
        .req_o             (scale_req_o),
        .rsp_valid_i       (scale_rsp_valid_i),
        .rsp_i             (scale_rsp_i),
        .key_index_i       (issue_ptr[KEYS][INDEX_W-1:0]),
        .key_hold_o        (key_hold),
        .key_bad_o         (key_bad),
        .key_resp_o        (key_resp),
        .out_index_i       (retire_ptr[KEYS][INDEX_W-1:0]),
        .out_kscale_o      (key_kscale_o),
        .out_vscale_o      (key_vscale_o)
    );

    // A failed scale read aborts its command as a failed page burst does. A
    // stale page's response is still taken, and it aborts nothing.
    logic [(1<<EW_CMD_W)-1:0] scale_abort_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scale_abort_q <= '0;
      end else begin
        scale_abort_q <= '0;
        for (int p = 0; p < 2; p++) begin
          if (scale_rsp_valid_i[p] && (scale_rsp_i[p].resp != EW_RESP_OKAY)) begin
            if (!rec_stale(cut_i, rec_q[scale_rsp_i[p].tag[INDEX_W-1:0]].order)) begin
              scale_abort_q[rec_q[scale_rsp_i[p].tag[INDEX_W-1:0]].order.cmd] <= 1'b1;
            end
          end
        end
      end
    end

    assign scale_abort_o = scale_abort_q;
  end else begin : g_no_scale
    logic unused_scale;
    assign unused_scale      = ^{scale_req_ready_i, scale_rsp_valid_i, scale_rsp_i};
    assign scale_room        = 1'b1;
    assign scale_req_valid_o = 1'b0;
    assign scale_req_o       = '0;
    assign key_hold          = 1'b0;
    assign key_bad           = 1'b0;
    assign key_resp          = '0;
    assign key_kscale_o      = 32'h3F80_0000;
    assign key_vscale_o      = 32'h3F80_0000;
    assign scale_abort_o     = '0;
  end

  // ===========================================================================
  // Append store state
  // ===========================================================================

  // Per class, set when the store holds every row of cmd (or the append
  // failed) and cleared when the next append claims the store
  logic [1:0]               app_valid_q;
  logic [1:0][EW_CMD_W-1:0] app_cmd_q;
  logic [1:0]               app_fail_q;

  if (CFG.append_en) begin : g_app_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        app_valid_q <= '0;
        app_cmd_q   <= '0;
        app_fail_q  <= '0;
      end else begin
        for (int c = 0; c < 2; c++) begin
          if (app_claim_valid_i && (app_claim_high_i == 1'(c))) begin
            app_valid_q[c] <= 1'b0;
            app_fail_q[c]  <= 1'b0;
          end
          if (app_ready_valid_i && (app_ready_i.high == 1'(c))) begin
            app_valid_q[c] <= 1'b1;
            app_cmd_q[c]   <= app_ready_i.cmd;
            app_fail_q[c]  <= app_ready_i.fail;
          end
        end
      end
    end
  end else begin : g_no_app_state
    logic unused_app_state;
    assign unused_app_state = ^{app_ready_valid_i, app_ready_i};
    assign app_valid_q      = '0;
    assign app_cmd_q        = '0;
    assign app_fail_q       = '0;
  end

  // ===========================================================================
  // Sides
  // ===========================================================================

  logic      [1:0]      out_valid;
  logic      [1:0]      out_ready;
  logic      [1:0][3:0] out_tok;
  logic      [1:0][1:0] out_chunk;
  logic      [1:0]      out_tok_end;
  logic      [1:0]      out_nodata;
  logic      [1:0]      out_err;
  logic      [1:0][1:0] out_err_detail;
  logic      [1:0][7:0] out_kexp;
  ew_chunk_t [1:0]      out_data;
  ew_job_t   [1:0]      out_job;

  assign out_ready[KEYS]   = key_ready_i;
  assign out_ready[VALUES] = val_ready_i;

  for (genvar s = 0; s < 2; s++) begin : g_side
    stage_rec_t                 rec;
    logic       [EW_UNIT_W-1:0] rec_unit;
    logic                       rec_app_ready;
    ew_job_t                    job;

    assign rec = rec_q[issue_ptr[s][INDEX_W-1:0]];
    assign rec_unit = (s == KEYS) ? rec.k_unit : rec.v_unit;
    assign rec_app_ready = app_valid_q[rec.order.high]
                           && (app_cmd_q[rec.order.high] == rec.order.cmd);

    ew_kv_stage_side #(
        .CFG         (CFG),
        .SIDE        (1'(s)),
        .PTR_W       (PTR_W),
        .stage_wr_t  (stage_wr_t),
        .stage_done_t(stage_done_t),
        .app_wr_t    (app_wr_t)
    ) u_side (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .wr_valid_i       (stage_wr_valid_i),
        .wr_i             (stage_wr_i),
        .done_valid_i     (stage_done_valid_i),
        .done_i           (stage_done_i),
        .app_wr_valid_i   (app_wr_valid_i),
        .app_wr_i         (app_wr_i),
        .app_claim_valid_i(app_claim_valid_i),
        .app_claim_high_i (app_claim_high_i),
        .wr_ptr_i         (wr_ptr_q),
        .issue_ptr_o      (issue_ptr[s]),
        .retire_ptr_o     (retire_ptr[s]),
        .retire_next_o    (retire_next[s]),
        .rec_unit_i       (rec_unit),
        .rec_units_i      (rec.unit_count),
        .rec_dcode_i      (rec.dcode),
        .rec_fp8_i        (rec.fp8),
        .rec_err_ok_i     (rec.err_ok),
        .rec_stale_i      (rec_stale(cut_i, rec.order) || rec.order.susp),
        .rec_hold_i       ((s == KEYS) && key_hold),
        .rec_bad_i        ((s == KEYS) && key_bad),
        .rec_resp_i       ((s == KEYS) ? key_resp : 2'b00),
        .rec_high_i       (rec.order.high),
        .rec_tok_hi_i     (rec.tok_hi),
        .rec_app_here_i   (rec.app_here),
        .rec_app_tok_i    (rec.app_tok),
        .rec_app_row_i    (rec.app_row),
        .rec_app_ready_i  (rec_app_ready),
        .rec_app_fail_i   (app_fail_q[rec.order.high]),
        .out_valid_o      (out_valid[s]),
        .out_ready_i      (out_ready[s]),
        .out_tok_o        (out_tok[s]),
        .out_chunk_o      (out_chunk[s]),
        .out_tok_end_o    (out_tok_end[s]),
        .out_nodata_o     (out_nodata[s]),
        .out_err_o        (out_err[s]),
        .out_err_detail_o (out_err_detail[s]),
        .out_kexp_o       (out_kexp[s]),
        .out_data_o       (out_data[s]),
        .free_valid_o     (stage_free_valid_o[s]),
        .free_units_o     (stage_free_units_o[s])
    );

    // The job is read every cycle at the pointer's next value. A record is
    // written at least three cycles before its first chunk goes out, and its
    // entry is not written again until both sides have retired it.
    ew_rf_1r1w #(
        .WORDS(PAGE_DEPTH),
        .WIDTH($bits(ew_job_t))
    ) u_jobs (
        .clk_i  (clk_i),
        .we_i   (page_push),
        .waddr_i(wr_ptr_q[INDEX_W-1:0]),
        .wdata_i(stage_page_i.job),
        .wmask_i('1),
        .re_i   (1'b1),
        .raddr_i(retire_next[s][INDEX_W-1:0]),
        .rdata_o(job)
    );

    always_comb begin
      out_job[s] = job;
      if (out_err[s]) begin
        out_job[s].err        = EW_ST_RDERR;
        out_job[s].err_detail = 32'(out_err_detail[s]);
      end
    end
  end

  // ===========================================================================
  // Chunk streams
  // ===========================================================================

  always_comb begin
    key_o         = '0;
    key_o.job     = out_job[KEYS];
    key_o.tok     = out_tok[KEYS];
    key_o.chunk   = out_chunk[KEYS];
    key_o.tok_end = out_tok_end[KEYS];
    key_o.nodata  = out_nodata[KEYS];
    key_o.kexp    = out_kexp[KEYS];
    key_o.data    = out_data[KEYS];
  end

  always_comb begin
    val_o         = '0;
    val_o.job     = out_job[VALUES];
    val_o.tok     = out_tok[VALUES];
    val_o.chunk   = out_chunk[VALUES];
    val_o.tok_end = out_tok_end[VALUES];
    val_o.nodata  = out_nodata[VALUES];
    val_o.data    = out_data[VALUES];
  end

  assign key_valid_o = out_valid[KEYS];
  assign val_valid_o = out_valid[VALUES];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic unused_value_kexp;
  assign unused_value_kexp = ^out_kexp[VALUES];

  a_beats_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&stage_wr_valid_i && stage_wr_i[0].side == stage_wr_i[1].side) |->
    (stage_wr_i[0].offset[8] != stage_wr_i[1].offset[8]));

  for (genvar p = 0; p < 2; p++) begin : g_port_checks
    a_beat_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_wr_valid_i[p] |-> (stage_wr_i[p].offset[5:0] == '0));
  end

  // The store of a class is written only between its claim and its ready
  a_app_write_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    app_wr_valid_i |-> !app_valid_q[app_wr_i.high]);

  a_app_ready_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    app_ready_valid_i |-> !app_valid_q[app_ready_i.high]);

  a_app_claim_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (app_ready_valid_i && app_claim_valid_i) |-> (app_ready_i.high != app_claim_high_i));

  a_app_half_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_wr_valid_i |-> (app_wr_i.half != '0));

  a_records_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held[KEYS] <= PTR_W'(PAGE_DEPTH)) && (held[VALUES] <= PTR_W'(PAGE_DEPTH)));

  a_page_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_page_valid_i && !stage_page_ready_o) |=> stage_page_valid_i);

  a_key_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (key_valid_o && !key_ready_i) |=> (key_valid_o && $stable(
      key_o
  )));

  a_val_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (val_valid_o && !val_ready_i) |=> (val_valid_o && $stable(
      val_o
  )));

  // A free names the block of the page just retired on its side
  for (genvar s = 0; s < 2; s++) begin : g_free_checks
    logic [INDEX_W-1:0] freed_index;
    assign freed_index = retire_ptr[s][INDEX_W-1:0] - 1'b1;

    a_free_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_free_valid_o[s] |-> (stage_free_units_o[s] == rec_q[freed_index].unit_count));
  end
`endif

endmodule
