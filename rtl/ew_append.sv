// =============================================================================
// ew_append.sv
// Append writer: source read, quantize, cache and store writes
// =============================================================================

module ew_append
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG         = EW_CFG_DEFAULT,
    parameter type     cmd_t       = ew_cmd_t,
    parameter type     done_t      = ew_done_t,
    parameter type     rd_req_t    = ew_rd_req_t,
    parameter type     rd_rsp_t    = ew_rd_rsp_t,
    parameter type     wr_req_t    = ew_wr_req_t,
    parameter type     app_wr_t    = ew_app_wr_t,
    parameter type     app_ready_t = ew_app_ready_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Command snoop at the scheduler input
    input logic cmd_valid_i,
    input logic cmd_ready_i,
    input cmd_t cmd_i,

    // Completion snoop
    input logic  done_valid_i,
    input logic  done_ready_i,
    // Only the slot of a completion is used
    /* verilator lint_off UNUSEDSIGNAL */
    input done_t done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read client
    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output rd_req_t       rd_req_o,
    input  logic    [1:0] rd_rsp_valid_i,
    input  rd_rsp_t [1:0] rd_rsp_i,

    // Write path: append pending
    output logic                app_start_valid_o,
    output logic [EW_CMD_W-1:0] app_start_cmd_o,

    // Staging buffer append store
    output logic       app_claim_valid_o,
    output logic       app_claim_high_o,
    output logic       app_wr_valid_o,
    output app_wr_t    app_wr_o,
    output logic       app_ready_valid_o,
    output app_ready_t app_ready_o,

    // Write path: append stream
    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wr_req_t wr_o
);

  localparam int CLASSES = 2;
  localparam int PORTS = 2;
  localparam int LANES = EW_DATA_W / 16;  // BF16 elements per source beat
  localparam int LAND_DEPTH = 16;  // landing FIFO beats
  localparam int LAND_PTR_W = $clog2(LAND_DEPTH);
  localparam int LAND_CNT_W = LAND_PTR_W + 1;
  localparam int BEAT_W = 7;  // source beat index, 2 x 8 rows x 8 beats
  localparam int COUNT_W = BEAT_W + 1;
  localparam int OFS_W = 13;  // byte offset in a page block
  localparam int SAT_ADD_W = $clog2(LANES + 1);

  localparam logic [EW_TAG_W-1:0] TAG_BT = EW_TAG_W'(1) << (EW_TAG_W - 1);

  typedef enum logic [3:0] {
    ST_IDLE  = 4'd0,
    ST_SETUP = 4'd1,
    ST_XLATE = 4'd2,
    ST_XWAIT = 4'd3,
    ST_SHIFT = 4'd4,
    ST_BASE  = 4'd5,
    ST_READ  = 4'd6,
    ST_DRAIN = 4'd7,
    ST_SUM   = 4'd8,
    ST_END   = 4'd9
  } state_e;

  // Descriptor fields one append needs
  typedef struct packed {
    logic [EW_CMD_W-1:0]  slot;
    logic                 fp8;
    logic [1:0]           dcode;
    logic [3:0]           tokens;
    logic [EW_LEN_W-1:0]  len;
    logic [15:0]          first_page;
    logic [3:0][31:0]     inline_page;
    logic [EW_ADDR_W-1:0] bt_base;
    logic [EW_ADDR_W-1:0] k_base;
    logic [EW_ADDR_W-1:0] v_base;
    logic [EW_ADDR_W-1:0] app_addr;
    logic [5:0]           page_shift;
    logic [1:0][31:0]     k_inv;
    logic [1:0][31:0]     v_inv;
  } app_cmd_t;

  typedef struct packed {
    logic [BEAT_W-1:0]    index;
    logic [1:0]           resp;
    logic [EW_DATA_W-1:0] data;
  } land_t;

  // ===========================================================================
  // Command snoop and class queues
  // ===========================================================================

  logic     cmd_fire;
  logic     cmd_append;
  app_cmd_t cmd_entry;

  assign cmd_fire   = cmd_valid_i && cmd_ready_i;
  assign cmd_append = cmd_fire && cmd_i.desc.append;

  always_comb begin
    cmd_entry             = '0;
    cmd_entry.slot        = cmd_i.slot;
    cmd_entry.fp8         = cmd_i.desc.fp8;
    cmd_entry.dcode       = cmd_i.desc.dcode;
    cmd_entry.tokens      = cmd_i.desc.tokens;
    cmd_entry.len         = cmd_i.desc.len[EW_LEN_W-1:0];
    cmd_entry.first_page  = cmd_i.desc.first_page;
    cmd_entry.inline_page = cmd_i.desc.inline_page;
    cmd_entry.bt_base     = cmd_i.desc.bt_base;
    cmd_entry.k_base      = cmd_i.desc.k_base;
    cmd_entry.v_base      = cmd_i.desc.v_base;
    cmd_entry.app_addr    = cmd_i.desc.app_addr;
    cmd_entry.page_shift  = cmd_i.desc.page_shift;
    cmd_entry.k_inv       = cmd_i.desc.k_inv;
    cmd_entry.v_inv       = cmd_i.desc.v_inv;
  end

  logic [EW_CMD_W-1:0] start_cmd_q;
  logic                start_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= cmd_append;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_append) begin
      start_cmd_q <= cmd_i.slot;
    end
  end

  assign app_start_valid_o = start_valid_q;
  assign app_start_cmd_o   = start_cmd_q;

  logic     [CLASSES-1:0]                              queue_push;
  logic     [CLASSES-1:0]                              queue_ready;
  logic     [CLASSES-1:0]                              queue_valid;
  logic     [CLASSES-1:0]                              queue_pop;
  app_cmd_t [CLASSES-1:0]                              queue_head;

  logic     [CLASSES-1:0][$clog2(CFG.cmd_slots+1)-1:0] queue_count;

  for (genvar c = 0; c < CLASSES; c++) begin : g_queue
    assign queue_push[c] = cmd_append && (cmd_i.high == 1'(c));

    ew_fifo #(
        .T    (app_cmd_t),
        .DEPTH(CFG.cmd_slots)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (queue_push[c]),
        .in_ready_o (queue_ready[c]),
        .in_i       (cmd_entry),
        .out_valid_o(queue_valid[c]),
        .out_ready_i(queue_pop[c]),
        .out_o      (queue_head[c]),
        .count_o    (queue_count[c])
    );
  end

  // ===========================================================================
  // Append store ownership
  // ===========================================================================

  state_e                             state_q;
  logic   [CLASSES-1:0]               store_busy_q;
  logic   [CLASSES-1:0][EW_CMD_W-1:0] store_owner_q;
  logic                               pick;
  logic                               pick_high;
  logic                               done_fire;

  assign done_fire    = done_valid_i && done_ready_i;

  // A class waits only for its own store, and high goes first
  assign pick_high    = queue_valid[1] && !store_busy_q[1];
  assign pick         = (state_q == ST_IDLE) && (pick_high || (queue_valid[0] && !store_busy_q[0]));

  assign queue_pop[1] = pick && pick_high;
  assign queue_pop[0] = pick && !pick_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_busy_q  <= '0;
      store_owner_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (done_fire && store_busy_q[c] && (store_owner_q[c] == done_i.cmd)) begin
          store_busy_q[c] <= 1'b0;
        end
        if (queue_pop[c]) begin
          store_busy_q[c]  <= 1'b1;
          store_owner_q[c] <= queue_head[c].slot;
        end
      end
    end
  end

  logic claim_valid_q;
  logic claim_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
      claim_high_q  <= 1'b0;
    end else begin
      claim_valid_q <= pick;
      if (pick) begin
        claim_high_q <= pick_high;
      end
    end
  end

  assign app_claim_valid_o = claim_valid_q;
  assign app_claim_high_o  = claim_high_q;

  // ===========================================================================
  // Current command
  // ===========================================================================

  app_cmd_t cur_q;
  logic     cur_high_q;

  always_ff @(posedge clk_i) begin
    if (pick) begin
      cur_q      <= pick_high ? queue_head[1] : queue_head[0];
      cur_high_q <= pick_high;
    end
  end

  // Tail positions, fixed at setup
  logic [           3:0] pos0_q;
  logic [EW_LPAGE_W-1:0] page0_q;
  logic                  two_pages_q;
  logic [   COUNT_W-1:0] total_q;
  logic [  EW_LEN_W-1:0] pos0;
  logic [  EW_LEN_W-1:0] pos_last;

  assign pos0     = cur_q.len - EW_LEN_W'(cur_q.tokens);
  assign pos_last = cur_q.len - EW_LEN_W'(1);

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      pos0_q      <= pos0[3:0];
      page0_q     <= EW_LPAGE_W'(pos0 >> 4);
      two_pages_q <= (pos0[EW_LEN_W-1:4] != pos_last[EW_LEN_W-1:4]);
      total_q     <= COUNT_W'({cur_q.tokens, 2'b00} << cur_q.dcode);
    end
  end

  // ===========================================================================
  // Translation of the tail pages
  // ===========================================================================

  logic                              xsel_q;  // page being translated, 0 or 1
  logic       [           1:0][31:0] ppage_q;
  ew_status_e                        xstatus_q;
  logic       [          31:0]       xdetail_q;
  logic                              trans_ok_q;
  logic       [EW_LPAGE_W-1:0]       xpage;
  logic       [          31:0]       xindex;
  logic                              xinline;
  logic       [ EW_ADDR_W-1:0]       xentry;
  logic       [     PORTS-1:0]       bt_hit;
  logic       [           1:0]       bt_resp;
  logic       [          31:0]       bt_word;
  logic                              xnext;  // the translated page was page0 of two

  assign xpage   = page0_q + EW_LPAGE_W'(xsel_q);
  assign xindex  = 32'(xpage) - 32'(cur_q.first_page);
  assign xinline = (xindex < 32'd4);
  assign xentry  = cur_q.bt_base + EW_ADDR_W'({xpage, 2'b00});
  assign xnext   = !xsel_q && two_pages_q;

  for (genvar p = 0; p < PORTS; p++) begin : g_bt_hit
    assign bt_hit[p] = rd_rsp_valid_i[p] && rd_rsp_i[p].tag[EW_TAG_W-1];
  end

  always_comb begin
    bt_resp = rd_rsp_i[0].resp;
    bt_word = rd_rsp_i[0].data[32*xentry[5:2]+:32];
    if (!bt_hit[0]) begin
      bt_resp = rd_rsp_i[1].resp;
      bt_word = rd_rsp_i[1].data[32*xentry[5:2]+:32];
    end
  end

  // Page base addresses, [side][pair]
  logic [1:0][EW_ADDR_W-1:0]                shifted_q;
  logic [1:0][          1:0][EW_ADDR_W-1:0] base_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SHIFT) begin
      for (int p = 0; p < 2; p++) begin
        shifted_q[p] <= EW_ADDR_W'(ppage_q[p]) << cur_q.page_shift;
      end
    end
    if (state_q == ST_BASE) begin
      for (int p = 0; p < 2; p++) begin
        base_q[0][p] <= cur_q.k_base + shifted_q[p];
        base_q[1][p] <= cur_q.v_base + shifted_q[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_XLATE) && xinline) begin
      ppage_q[xsel_q] <= cur_q.inline_page[xindex[1:0]];
    end
    if ((state_q == ST_XWAIT) && (|bt_hit)) begin
      ppage_q[xsel_q] <= bt_word;
    end
  end

  // ===========================================================================
  // Source reads
  // ===========================================================================

  logic                    req_valid_q;
  rd_req_t                 req_q;
  logic                    req_free;
  logic    [  COUNT_W-1:0] issued_q;
  logic    [EW_ADDR_W-1:0] issue_addr_q;
  logic    [ LAND_CNT_W:0] held_q;  // beats issued and not yet popped
  logic    [    COUNT_W:0] left_q;  // beats issued and not yet retired
  logic                    src_err_q;
  logic    [   BEAT_W-1:0] err_index_q;
  logic    [          1:0] err_resp_q;
  logic    [          2:0] burst_room;
  logic    [  COUNT_W-1:0] burst_left;
  logic    [          2:0] burst_beats;
  logic                    issue;
  logic                    issue_done;
  logic                    bt_issue;
  logic                    land_pop;
  logic                    retire;

  assign req_free = !req_valid_q || rd_req_ready_i;
  assign burst_room = 3'd4 - 3'(issue_addr_q[7:6]);
  assign burst_left = total_q - issued_q;
  assign burst_beats = (burst_left < COUNT_W'(burst_room)) ? 3'(burst_left) : burst_room;
  assign issue_done = (issued_q == total_q) || src_err_q;

  // Credits: every issued beat has a landing FIFO entry waiting for it
  assign issue    = (state_q == ST_READ) && !issue_done && req_free
                 && ((held_q + (LAND_CNT_W + 1)'(burst_beats)) <= (LAND_CNT_W + 1)'(LAND_DEPTH));
  assign bt_issue = (state_q == ST_XLATE) && !xinline;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue || bt_issue) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bt_issue) begin
      req_q      <= '0;
      req_q.addr <= {xentry[EW_ADDR_W-1:6], 6'd0};
      req_q.len  <= 2'd0;
      req_q.tag  <= TAG_BT;
    end else if (issue) begin
      req_q      <= '0;
      req_q.addr <= issue_addr_q;
      req_q.len  <= 2'(burst_beats - 3'd1);
      req_q.tag  <= EW_TAG_W'(issued_q);
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      issue_addr_q <= cur_q.app_addr;
    end else if (issue) begin
      issue_addr_q <= issue_addr_q + EW_ADDR_W'({burst_beats, 6'd0});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      held_q   <= '0;
      left_q   <= '0;
    end else begin
      if (state_q == ST_SETUP) begin
        issued_q <= '0;
      end else if (issue) begin
        issued_q <= issued_q + COUNT_W'(burst_beats);
      end
      held_q <= held_q + (issue ? (LAND_CNT_W + 1)'(burst_beats) : '0) - (LAND_CNT_W + 1)'(land_pop);
      left_q <= left_q + (issue ? (COUNT_W + 1)'(burst_beats) : '0) - (COUNT_W + 1)'(retire);
    end
  end

  // ===========================================================================
  // Landing FIFO: two beats in, one out per cycle
  // ===========================================================================

  land_t [LAND_DEPTH-1:0] land_q;
  logic  [LAND_PTR_W-1:0] land_wr_q;
  logic  [LAND_PTR_W-1:0] land_rd_q;
  logic  [LAND_CNT_W-1:0] land_count_q;
  logic  [     PORTS-1:0] src_hit;
  land_t [     PORTS-1:0] src_beat;
  logic  [           1:0] src_pushes;
  logic                   stall;

  for (genvar p = 0; p < PORTS; p++) begin : g_src_hit
    assign src_hit[p]        = rd_rsp_valid_i[p] && !rd_rsp_i[p].tag[EW_TAG_W-1];
    assign src_beat[p].index = rd_rsp_i[p].tag[BEAT_W-1:0] + BEAT_W'(rd_rsp_i[p].beat);
    assign src_beat[p].resp  = rd_rsp_i[p].resp;
    assign src_beat[p].data  = rd_rsp_i[p].data;
  end

  assign src_pushes = 2'(src_hit[0]) + 2'(src_hit[1]);
  assign land_pop   = (land_count_q != '0) && !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_wr_q    <= '0;
      land_rd_q    <= '0;
      land_count_q <= '0;
    end else begin
      land_wr_q    <= land_wr_q + LAND_PTR_W'(src_pushes);
      land_rd_q    <= land_rd_q + LAND_PTR_W'(land_pop);
      land_count_q <= land_count_q + LAND_CNT_W'(src_pushes) - LAND_CNT_W'(land_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (src_hit[0]) begin
      land_q[land_wr_q] <= src_beat[0];
    end
    if (src_hit[1]) begin
      land_q[land_wr_q+LAND_PTR_W'(src_hit[0])] <= src_beat[1];
    end
  end

  // Lowest failing beat, whose response code the record carries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_err_q   <= 1'b0;
      err_index_q <= '0;
      err_resp_q  <= '0;
    end else if (state_q == ST_SETUP) begin
      src_err_q <= 1'b0;
    end else begin
      logic              err;
      logic [BEAT_W-1:0] index;
      logic [       1:0] resp;
      err   = src_err_q;
      index = err_index_q;
      resp  = err_resp_q;
      for (int p = 0; p < PORTS; p++) begin
        if (src_hit[p] && (src_beat[p].resp != EW_RESP_OKAY) && (!err || (src_beat[p].index < index)))
        begin
          err   = 1'b1;
          index = src_beat[p].index;
          resp  = src_beat[p].resp;
        end
      end
      src_err_q   <= err;
      err_index_q <= index;
      err_resp_q  <= resp;
    end
  end

  // ===========================================================================
  // Beat pipeline: decode, product, FP32 rounding, E4M3 rounding
  // ===========================================================================

  land_t              head;
  logic  [BEAT_W-1:0] head_row;
  logic  [       2:0] head_k;
  logic               head_side;
  logic  [       2:0] head_tok;
  logic  [       4:0] head_pos;

  assign head      = land_q[land_rd_q];
  assign head_row  = head.index >> (cur_q.dcode + 2'd1);
  assign head_k    = 3'(head.index & ((BEAT_W'(2) << cur_q.dcode) - BEAT_W'(1)));
  assign head_side = (head_row >= BEAT_W'(cur_q.tokens));
  assign head_tok  = head_side ? 3'(head_row - BEAT_W'(cur_q.tokens)) : 3'(head_row);
  assign head_pos  = 5'(pos0_q[3:0]) + 5'(head_tok);

  // Stage 0
  logic                 p0_valid_q;
  logic [EW_DATA_W-1:0] p0_data_q;
  logic [          1:0] p0_resp_q;
  logic                 p0_side_q;
  logic [          2:0] p0_tok_q;
  logic [          2:0] p0_k_q;
  logic                 p0_pair_q;
  logic [          3:0] p0_slot_q;
  logic [         31:0] p0_inv_q;

  // Stage 1
  logic                 p1_valid_q;
  logic [EW_DATA_W-1:0] p1_data_q;
  logic [          1:0] p1_resp_q;
  logic                 p1_side_q;
  logic [          2:0] p1_tok_q;
  logic [          2:0] p1_k_q;
  logic                 p1_pair_q;
  logic [    OFS_W-1:0] p1_offset_q;

  // Stage 2
  logic                 p2_valid_q;
  logic [EW_DATA_W-1:0] p2_data_q;
  logic [          1:0] p2_resp_q;
  logic                 p2_side_q;
  logic [          2:0] p2_tok_q;
  logic [          2:0] p2_k_q;
  logic [EW_ADDR_W-1:0] p2_addr_q;

  // Stage 3
  logic                 p3_valid_q;
  logic                 p3_fresh_q;
  logic                 p3_due_q;
  logic [EW_DATA_W-1:0] p3_data_q;
  logic                 p3_side_q;
  logic [          2:0] p3_tok_q;
  logic [          2:0] p3_k_q;
  logic [EW_ADDR_W-1:0] p3_addr_q;

  logic                 advance;
  logic [    OFS_W-1:0] row_offset;
  logic [    OFS_W-1:0] byte_offset;

  assign stall   = p3_valid_q && p3_due_q && !wr_ready_i;
  assign advance = !stall;
  assign retire  = p3_valid_q && !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p3_fresh_q <= 1'b0;
      p3_due_q   <= 1'b0;
    end else begin
      p3_fresh_q <= advance && p2_valid_q;
      if (advance) begin
        p0_valid_q <= land_pop;
        p1_valid_q <= p0_valid_q;
        p2_valid_q <= p1_valid_q;
        p3_valid_q <= p2_valid_q;
        p3_due_q   <= p2_valid_q && trans_ok_q && !src_err_q && (p2_resp_q == EW_RESP_OKAY);
      end
    end
  end

  // Row offset in the page block, then the byte offset of the beat in the row
  assign row_offset  = OFS_W'(p0_slot_q) << (cur_q.fp8 ? 4'd6 + 4'(cur_q.dcode) : 4'd7 + 4'(cur_q.dcode));
  assign byte_offset = cur_q.fp8 ? OFS_W'({p0_k_q, 5'd0}) : OFS_W'({p0_k_q, 6'd0});

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p0_data_q   <= head.data;
      p0_resp_q   <= head.resp;
      p0_side_q   <= head_side;
      p0_tok_q    <= head_tok;
      p0_k_q      <= head_k;
      p0_pair_q   <= head_pos[4];
      p0_slot_q   <= head_pos[3:0];
      p0_inv_q    <= head_side ? cur_q.v_inv[head_pos[4]] : cur_q.k_inv[head_pos[4]];

      p1_data_q   <= p0_data_q;
      p1_resp_q   <= p0_resp_q;
      p1_side_q   <= p0_side_q;
      p1_tok_q    <= p0_tok_q;
      p1_k_q      <= p0_k_q;
      p1_pair_q   <= p0_pair_q;
      p1_offset_q <= row_offset | byte_offset;

      p2_data_q   <= p1_data_q;
      p2_resp_q   <= p1_resp_q;
      p2_side_q   <= p1_side_q;
      p2_tok_q    <= p1_tok_q;
      p2_k_q      <= p1_k_q;
      p2_addr_q   <= base_q[p1_side_q][p1_pair_q] + EW_ADDR_W'(p1_offset_q);

      p3_data_q   <= p2_data_q;
      p3_side_q   <= p2_side_q;
      p3_tok_q    <= p2_tok_q;
      p3_k_q      <= p2_k_q;
      p3_addr_q   <= p2_addr_q;
    end
  end

  logic [LANES-1:0][7:0] quant_y;
  logic [LANES-1:0]      quant_sat;

  if (CFG.fp8_en) begin : g_quant
    ew_append_quant #(
        .LANES(LANES)
    ) u_quant (
        .clk_i(clk_i),
        .en_i (advance),
        .x_i  (p0_data_q),
        .inv_i(p0_inv_q),
        .y_o  (quant_y),
        .sat_o(quant_sat)
    );
  end else begin : g_no_quant
    logic unused_inv;
    assign unused_inv = ^p0_inv_q;
    assign quant_y    = '0;
    assign quant_sat  = '0;
  end

  // ===========================================================================
  // Store writes and append write requests
  // ===========================================================================

  logic [EW_DATA_W-1:0] out_data;
  logic [          1:0] out_half;

  assign out_data = cur_q.fp8 ? {quant_y, quant_y} : p3_data_q;
  assign out_half = cur_q.fp8 ? (p3_k_q[0] ? 2'b10 : 2'b01) : 2'b11;

  always_comb begin
    app_wr_o      = '0;
    app_wr_o.side = p3_side_q;
    app_wr_o.high = cur_high_q;
    app_wr_o.row  = p3_tok_q;
    app_wr_o.beat = cur_q.fp8 ? {1'b0, p3_k_q[2:1]} : p3_k_q;
    app_wr_o.half = out_half;
    app_wr_o.data = out_data;
  end

  assign app_wr_valid_o = p3_valid_q && p3_fresh_q;

  // Saturations are summed a cycle after the beat retires
  logic [SAT_ADD_W-1:0] sat_add_q;
  logic [         31:0] sat_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_add_q   <= '0;
      sat_count_q <= '0;
    end else begin
      sat_add_q <= (retire && cur_q.fp8) ? SAT_ADD_W'($countones(quant_sat)) : '0;
      if (state_q == ST_SETUP) begin
        sat_count_q <= '0;
      end else begin
        sat_count_q <= sat_count_q + 32'(sat_add_q);
      end
    end
  end

  // Final status in the model's precedence
  ew_status_e status;
  logic [31:0] detail;

  always_comb begin
    if (src_err_q) begin
      status = EW_ST_RDERR;
      detail = 32'(err_resp_q);
    end else begin
      status = xstatus_q;
      detail = xdetail_q;
    end
  end

  always_comb begin
    wr_o = '0;
    if (state_q == ST_END) begin
      wr_o.kind      = EW_WR_APP_END;
      wr_o.cmd       = cur_q.slot;
      wr_o.status    = status;
      wr_o.detail    = detail;
      wr_o.sat_count = (status == EW_ST_OK) ? sat_count_q : '0;
    end else begin
      wr_o.kind  = EW_WR_DATA;
      wr_o.cmd   = cur_q.slot;
      wr_o.addr  = {p3_addr_q[EW_ADDR_W-1:6], 6'd0};
      wr_o.first = 1'b1;
      wr_o.last  = 1'b1;
      wr_o.len   = 2'd0;
      wr_o.strb  = {{32{out_half[1]}}, {32{out_half[0]}}};
      wr_o.data  = out_data;
    end
  end

  assign wr_valid_o = (state_q == ST_END) || (p3_valid_q && p3_due_q);

  logic ready_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_valid_q <= 1'b0;
    end else begin
      ready_valid_q <= (state_q == ST_SUM);
    end
  end

  always_comb begin
    app_ready_o      = '0;
    app_ready_o.high = cur_high_q;
    app_ready_o.cmd  = cur_q.slot;
    app_ready_o.fail = (status != EW_ST_OK);
  end

  assign app_ready_valid_o = ready_valid_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      xsel_q     <= 1'b0;
      xstatus_q  <= EW_ST_OK;
      xdetail_q  <= '0;
      trans_ok_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (pick) begin
            state_q <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          xsel_q     <= 1'b0;
          xstatus_q  <= EW_ST_OK;
          xdetail_q  <= '0;
          trans_ok_q <= 1'b0;
          state_q    <= ST_XLATE;
        end
        ST_XLATE: begin
          if (!xinline) begin
            state_q <= ST_XWAIT;
          end else if (xnext) begin
            xsel_q <= 1'b1;
          end else begin
            state_q <= ST_SHIFT;
          end
        end
        ST_XWAIT: begin
          if (|bt_hit) begin
            if (bt_resp != EW_RESP_OKAY) begin
              xstatus_q <= EW_ST_RDERR;
              xdetail_q <= 32'(bt_resp);
              state_q   <= ST_READ;
            end else if (&bt_word) begin
              xstatus_q <= EW_ST_PAGEFAULT;
              xdetail_q <= 32'(xpage);
              state_q   <= ST_READ;
            end else if (xnext) begin
              xsel_q  <= 1'b1;
              state_q <= ST_XLATE;
            end else begin
              state_q <= ST_SHIFT;
            end
          end
        end
        ST_SHIFT: begin
          state_q <= ST_BASE;
        end
        ST_BASE: begin
          trans_ok_q <= 1'b1;
          state_q    <= ST_READ;
        end
        ST_READ: begin
          if (issue_done && !issue) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (left_q == '0) begin
            state_q <= ST_SUM;
          end
        end
        ST_SUM: begin
          state_q <= ST_END;
        end
        ST_END: begin
          if (wr_ready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{queue_count, pos_last[3:0], xentry[1:0], p3_addr_q[5:0]};

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|queue_push) |-> |(queue_push & queue_ready));

  a_land_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (LAND_CNT_W + 1)'(land_count_q) + (LAND_CNT_W + 1)'(src_pushes) <= (LAND_CNT_W + 1)'(LAND_DEPTH));

  a_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q <= (LAND_CNT_W + 1)'(LAND_DEPTH)) && ((LAND_CNT_W + 1)'(land_count_q) <= held_q));

  a_credit_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_pop |-> (held_q != '0));

  a_retire_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> (left_q != '0));

  a_src_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|src_hit) |-> (left_q != '0));

  a_bt_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|bt_hit) |-> (state_q == ST_XWAIT));

  a_bt_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&bt_hit));

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> !store_busy_q[pick_high]);

  a_one_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |=> (state_q == ST_SETUP));

  a_ready_after_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    app_ready_valid_o |-> (store_busy_q[cur_high_q] && (store_owner_q[cur_high_q] == cur_q.slot)));

  a_owner_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_fire && (state_q != ST_IDLE)) |-> (done_i.cmd != cur_q.slot));

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(
      rd_req_o
  )));

  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_valid_o && !wr_ready_i) |=> (wr_valid_o && $stable(
      wr_o
  )));

  a_burst_in_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_req_valid_o && !rd_req_o.tag[EW_TAG_W-1])
    |-> ((9'(rd_req_o.addr[7:6]) + 9'(rd_req_o.len)) < 9'd4));
`endif

endmodule
