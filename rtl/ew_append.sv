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
  localparam int CREDIT_W = LAND_CNT_W + 1;
  localparam int BEAT_W = 7;  // source beat index, 2 x 8 rows x 8 beats
  localparam int COUNT_W = BEAT_W + 1;
  localparam int BURST_W = 6;  // source burst index, at most 33 bursts
  localparam int OFS_W = 13;  // byte offset in a page block
  localparam int SAT_ADD_W = $clog2(LANES + 1);

  // Tag: [7] block-table line, [6] class, [5:0] source burst
  localparam int TAG_BT = EW_TAG_W - 1;
  localparam int TAG_CLS = EW_TAG_W - 2;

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
    logic                 cls;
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

  state_e [CLASSES-1:0]               state_q;
  logic   [CLASSES-1:0]               store_busy_q;
  logic   [CLASSES-1:0][EW_CMD_W-1:0] store_owner_q;
  logic   [CLASSES-1:0]               pick;
  logic                               done_fire;

  assign done_fire = done_valid_i && done_ready_i;

  // Each class waits only for its own store. One claim per cycle, high first.
  assign pick[1]   = (state_q[1] == ST_IDLE) && queue_valid[1] && !store_busy_q[1];
  assign pick[0]   = (state_q[0] == ST_IDLE) && queue_valid[0] && !store_busy_q[0] && !pick[1];
  assign queue_pop = pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_busy_q  <= '0;
      store_owner_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (done_fire && store_busy_q[c] && (store_owner_q[c] == done_i.cmd)) begin
          store_busy_q[c] <= 1'b0;
        end
        if (pick[c]) begin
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
      claim_valid_q <= |pick;
      if (|pick) begin
        claim_high_q <= pick[1];
      end
    end
  end

  assign app_claim_valid_o = claim_valid_q;
  assign app_claim_high_o  = claim_high_q;

  // ===========================================================================
  // Current command of each class
  // ===========================================================================

  app_cmd_t [CLASSES-1:0]                 cur_q;
  logic     [CLASSES-1:0][           3:0] pos0_q;
  logic     [CLASSES-1:0][EW_LPAGE_W-1:0] page0_q;
  logic     [CLASSES-1:0]                 two_pages_q;
  logic     [CLASSES-1:0][   COUNT_W-1:0] total_q;

  for (genvar c = 0; c < CLASSES; c++) begin : g_setup
    logic [EW_LEN_W-1:0] pos0;
    logic [EW_LEN_W-1:0] pos_last;

    assign pos0     = cur_q[c].len - EW_LEN_W'(cur_q[c].tokens);
    assign pos_last = cur_q[c].len - EW_LEN_W'(1);

    always_ff @(posedge clk_i) begin
      if (pick[c]) begin
        cur_q[c] <= queue_head[c];
      end
      if (state_q[c] == ST_SETUP) begin
        pos0_q[c]      <= pos0[3:0];
        page0_q[c]     <= EW_LPAGE_W'(pos0 >> 4);
        two_pages_q[c] <= (pos0[EW_LEN_W-1:4] != pos_last[EW_LEN_W-1:4]);
        total_q[c]     <= COUNT_W'({cur_q[c].tokens, 2'b00} << cur_q[c].dcode);
      end
    end

`ifndef SYNTHESIS
    logic unused_pos;
    assign unused_pos = ^pos_last[3:0];
`endif
  end

  // ===========================================================================
  // Translation of the tail pages
  // ===========================================================================

  logic [CLASSES-1:0] xsel_q;  // page being translated, 0 or 1
  logic [CLASSES-1:0][1:0][31:0] ppage_q;
  ew_status_e [CLASSES-1:0] xstatus_q;
  logic [CLASSES-1:0][31:0] xdetail_q;
  logic [CLASSES-1:0] trans_ok_q;
  logic [CLASSES-1:0][EW_LPAGE_W-1:0] xpage;
  logic [CLASSES-1:0] xinline;
  logic [CLASSES-1:0][EW_ADDR_W-1:0] xentry;
  logic [CLASSES-1:0] xnext;  // the page was page0 of two
  logic [CLASSES-1:0] bt_hit;
  logic [CLASSES-1:0][1:0] bt_resp;
  logic [CLASSES-1:0][31:0] bt_word;

  // Page base addresses, [class][side][pair]
  logic [CLASSES-1:0][1:0][EW_ADDR_W-1:0] shifted_q;
  logic [CLASSES-1:0][1:0][1:0][EW_ADDR_W-1:0] base_q;

  for (genvar c = 0; c < CLASSES; c++) begin : g_xlate
    logic [     31:0] xindex;
    logic [PORTS-1:0] hit;

    assign xpage[c]  = page0_q[c] + EW_LPAGE_W'(xsel_q[c]);
    assign xindex    = 32'(xpage[c]) - 32'(cur_q[c].first_page);
    assign xinline[c] = (xindex < 32'd4);
    assign xentry[c] = cur_q[c].bt_base + EW_ADDR_W'({xpage[c], 2'b00});
    assign xnext[c]  = !xsel_q[c] && two_pages_q[c];

    for (genvar p = 0; p < PORTS; p++) begin : g_hit
      assign hit[p] = rd_rsp_valid_i[p] && rd_rsp_i[p].tag[TAG_BT]
                   && (rd_rsp_i[p].tag[TAG_CLS] == 1'(c));
    end

    assign bt_hit[c] = |hit;

    always_comb begin
      bt_resp[c] = rd_rsp_i[0].resp;
      bt_word[c] = rd_rsp_i[0].data[32*xentry[c][5:2]+:32];
      if (!hit[0]) begin
        bt_resp[c] = rd_rsp_i[1].resp;
        bt_word[c] = rd_rsp_i[1].data[32*xentry[c][5:2]+:32];
      end
    end

    always_ff @(posedge clk_i) begin
      if ((state_q[c] == ST_XLATE) && xinline[c]) begin
        ppage_q[c][xsel_q[c]] <= cur_q[c].inline_page[xindex[1:0]];
      end
      if ((state_q[c] == ST_XWAIT) && bt_hit[c]) begin
        ppage_q[c][xsel_q[c]] <= bt_word[c];
      end
      if (state_q[c] == ST_SHIFT) begin
        for (int p = 0; p < 2; p++) begin
          shifted_q[c][p] <= EW_ADDR_W'(ppage_q[c][p]) << cur_q[c].page_shift;
        end
      end
      if (state_q[c] == ST_BASE) begin
        for (int p = 0; p < 2; p++) begin
          base_q[c][0][p] <= cur_q[c].k_base + shifted_q[c][p];
          base_q[c][1][p] <= cur_q[c].v_base + shifted_q[c][p];
        end
      end
    end

`ifndef SYNTHESIS
    logic unused_entry;
    assign unused_entry = ^xentry[c][1:0];
`endif
  end

  // ===========================================================================
  // Read requests: block-table lines and source bursts, high first
  // ===========================================================================

  logic                                  req_valid_q;
  rd_req_t                               req_q;
  logic                                  req_free;
  logic    [CREDIT_W-1:0]                held_q;  // beats issued and not yet popped
  logic                                  land_pop;

  logic    [ CLASSES-1:0][  COUNT_W-1:0] issued_q;
  logic    [ CLASSES-1:0][  BURST_W-1:0] burst_q;
  logic    [ CLASSES-1:0][EW_ADDR_W-1:0] issue_addr_q;
  logic    [ CLASSES-1:0][    COUNT_W:0] left_q;  // beats issued and not yet retired
  logic    [ CLASSES-1:0]                src_err_q;
  logic    [ CLASSES-1:0][   BEAT_W-1:0] err_index_q;
  logic    [ CLASSES-1:0][          1:0] err_resp_q;
  logic    [ CLASSES-1:0][          2:0] burst_beats;
  logic    [ CLASSES-1:0]                issue_done;
  logic    [ CLASSES-1:0]                bt_want;
  logic    [ CLASSES-1:0]                src_want;
  logic    [ CLASSES-1:0]                grant;
  logic    [ CLASSES-1:0]                bt_issue;
  logic    [ CLASSES-1:0]                src_issue;
  logic    [ CLASSES-1:0]                retire;

  assign req_free = !req_valid_q || rd_req_ready_i;

  for (genvar c = 0; c < CLASSES; c++) begin : g_issue
    logic [        2:0] room;
    logic [COUNT_W-1:0] left;

    assign room = 3'd4 - 3'(issue_addr_q[c][7:6]);
    assign left = total_q[c] - issued_q[c];
    assign burst_beats[c] = (left < COUNT_W'(room)) ? 3'(left) : room;
    assign issue_done[c] = (issued_q[c] == total_q[c]) || src_err_q[c];

    // Credits: every issued beat has a landing FIFO entry waiting for it
    assign bt_want[c] = (state_q[c] == ST_XLATE) && !xinline[c];
    assign src_want[c] = (state_q[c] == ST_READ) && !issue_done[c]
                      && ((held_q + CREDIT_W'(burst_beats[c])) <= CREDIT_W'(LAND_DEPTH));

    assign bt_issue[c] = grant[c] && bt_want[c];
    assign src_issue[c] = grant[c] && src_want[c];
  end

  assign grant[1] = req_free && (bt_want[1] || src_want[1]);
  assign grant[0] = req_free && (bt_want[0] || src_want[0]) && !grant[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (|grant) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (bt_issue[c]) begin
        req_q              <= '0;
        req_q.addr         <= {xentry[c][EW_ADDR_W-1:6], 6'd0};
        req_q.len          <= 2'd0;
        req_q.tag[TAG_BT]  <= 1'b1;
        req_q.tag[TAG_CLS] <= 1'(c);
      end else if (src_issue[c]) begin
        req_q                  <= '0;
        req_q.addr             <= issue_addr_q[c];
        req_q.len              <= 2'(burst_beats[c] - 3'd1);
        req_q.tag[TAG_CLS]     <= 1'(c);
        req_q.tag[BURST_W-1:0] <= burst_q[c];
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (state_q[c] == ST_SETUP) begin
        issue_addr_q[c] <= cur_q[c].app_addr;
      end else if (src_issue[c]) begin
        issue_addr_q[c] <= issue_addr_q[c] + EW_ADDR_W'({burst_beats[c], 6'd0});
      end
    end
  end

  logic [CREDIT_W-1:0] held;

  always_comb begin
    held = held_q - CREDIT_W'(land_pop);
    for (int c = 0; c < CLASSES; c++) begin
      if (src_issue[c]) begin
        held = held + CREDIT_W'(burst_beats[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      burst_q  <= '0;
      held_q   <= '0;
      left_q   <= '0;
    end else begin
      held_q <= held;
      for (int c = 0; c < CLASSES; c++) begin
        if (state_q[c] == ST_SETUP) begin
          issued_q[c] <= '0;
          burst_q[c]  <= '0;
        end else if (src_issue[c]) begin
          issued_q[c] <= issued_q[c] + COUNT_W'(burst_beats[c]);
          burst_q[c]  <= burst_q[c] + 1'b1;
        end
        left_q[c] <= left_q[c] + (src_issue[c] ? (COUNT_W + 1)'(burst_beats[c]) : '0)
                   - (COUNT_W + 1)'(retire[c]);
      end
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

  // Beat index: the first burst runs to the 256-byte boundary, the rest are
  // four beats each
  for (genvar p = 0; p < PORTS; p++) begin : g_src_hit
    logic               cls;
    logic [BURST_W-1:0] burst;
    logic [        1:0] skip;

    assign cls = rd_rsp_i[p].tag[TAG_CLS];
    assign burst = rd_rsp_i[p].tag[BURST_W-1:0];
    assign skip = cur_q[cls].app_addr[7:6];

    assign src_hit[p] = rd_rsp_valid_i[p] && !rd_rsp_i[p].tag[TAG_BT];
    assign src_beat[p].cls = cls;
    assign src_beat[p].index = (burst == '0) ? BEAT_W'(rd_rsp_i[p].beat)
                             : BEAT_W'({burst, 2'b00}) - BEAT_W'(skip) + BEAT_W'(rd_rsp_i[p].beat);
    assign src_beat[p].resp = rd_rsp_i[p].resp;
    assign src_beat[p].data = rd_rsp_i[p].data;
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

  // Lowest failing beat of each class, whose response code the record carries
  logic [CLASSES-1:0]             err_next;
  logic [CLASSES-1:0][BEAT_W-1:0] err_index_next;
  logic [CLASSES-1:0][       1:0] err_resp_next;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      err_next[c]       = src_err_q[c] && (state_q[c] != ST_SETUP);
      err_index_next[c] = err_index_q[c];
      err_resp_next[c]  = err_resp_q[c];
      for (int p = 0; p < PORTS; p++) begin
        if (src_hit[p] && (src_beat[p].cls == 1'(c)) && (src_beat[p].resp != EW_RESP_OKAY)
            && (!err_next[c] || (src_beat[p].index < err_index_next[c]))) begin
          err_next[c]       = 1'b1;
          err_index_next[c] = src_beat[p].index;
          err_resp_next[c]  = src_beat[p].resp;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_err_q   <= '0;
      err_index_q <= '0;
      err_resp_q  <= '0;
    end else begin
      src_err_q   <= err_next;
      err_index_q <= err_index_next;
      err_resp_q  <= err_resp_next;
    end
  end

  // ===========================================================================
  // Beat pipeline: decode, product, FP32 rounding, E4M3 rounding
  // ===========================================================================

  land_t              head;
  logic  [       1:0] head_dcode;
  logic  [       3:0] head_tokens;
  logic  [BEAT_W-1:0] head_row;
  logic  [       2:0] head_k;
  logic               head_side;
  logic  [       2:0] head_tok;
  logic  [       4:0] head_pos;

  assign head        = land_q[land_rd_q];
  assign head_dcode  = cur_q[head.cls].dcode;
  assign head_tokens = cur_q[head.cls].tokens;
  assign head_row    = head.index >> (head_dcode + 2'd1);
  assign head_k      = 3'(head.index & ((BEAT_W'(2) << head_dcode) - BEAT_W'(1)));
  assign head_side   = (head_row >= BEAT_W'(head_tokens));
  assign head_tok    = head_side ? 3'(head_row - BEAT_W'(head_tokens)) : 3'(head_row);
  assign head_pos    = 5'(pos0_q[head.cls]) + 5'(head_tok);

  // Stage 0
  logic                 p0_valid_q;
  logic                 p0_cls_q;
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
  logic                 p1_cls_q;
  logic [EW_DATA_W-1:0] p1_data_q;
  logic [          1:0] p1_resp_q;
  logic                 p1_side_q;
  logic [          2:0] p1_tok_q;
  logic [          2:0] p1_k_q;
  logic                 p1_pair_q;
  logic [    OFS_W-1:0] p1_offset_q;

  // Stage 2
  logic                 p2_valid_q;
  logic                 p2_cls_q;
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
  logic                 p3_cls_q;
  logic [EW_DATA_W-1:0] p3_data_q;
  logic                 p3_side_q;
  logic [          2:0] p3_tok_q;
  logic [          2:0] p3_k_q;
  logic [EW_ADDR_W-1:0] p3_addr_q;

  logic                 advance;
  logic                 end_out;
  logic                 p0_fp8;
  logic [          1:0] p0_dcode;
  logic                 p3_fp8;
  logic [    OFS_W-1:0] row_offset;
  logic [    OFS_W-1:0] byte_offset;

  // An end request that holds the write port stalls the beats behind it
  assign stall   = p3_valid_q && p3_due_q && (!wr_ready_i || end_out);
  assign advance = !stall;
  assign retire  = (p3_valid_q && !stall) ? (CLASSES'(1) << p3_cls_q) : '0;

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
        p3_due_q   <= p2_valid_q && trans_ok_q[p2_cls_q] && !src_err_q[p2_cls_q]
                   && (p2_resp_q == EW_RESP_OKAY);
      end
    end
  end

  // Row offset in the page block, then the byte offset of the beat in the row
  assign p0_fp8 = cur_q[p0_cls_q].fp8;
  assign p0_dcode = cur_q[p0_cls_q].dcode;
  assign row_offset = OFS_W'(p0_slot_q) << (p0_fp8 ? 4'd6 + 4'(p0_dcode) : 4'd7 + 4'(p0_dcode));
  assign byte_offset = p0_fp8 ? OFS_W'({p0_k_q, 5'd0}) : OFS_W'({p0_k_q, 6'd0});

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p0_cls_q <= head.cls;
      p0_data_q <= head.data;
      p0_resp_q <= head.resp;
      p0_side_q <= head_side;
      p0_tok_q <= head_tok;
      p0_k_q <= head_k;
      p0_pair_q <= head_pos[4];
      p0_slot_q <= head_pos[3:0];
      p0_inv_q    <= head_side ? cur_q[head.cls].v_inv[head_pos[4]] : cur_q[head.cls].k_inv[head_pos[4]];

      p1_cls_q <= p0_cls_q;
      p1_data_q <= p0_data_q;
      p1_resp_q <= p0_resp_q;
      p1_side_q <= p0_side_q;
      p1_tok_q <= p0_tok_q;
      p1_k_q <= p0_k_q;
      p1_pair_q <= p0_pair_q;
      p1_offset_q <= row_offset | byte_offset;

      p2_cls_q <= p1_cls_q;
      p2_data_q <= p1_data_q;
      p2_resp_q <= p1_resp_q;
      p2_side_q <= p1_side_q;
      p2_tok_q <= p1_tok_q;
      p2_k_q <= p1_k_q;
      p2_addr_q <= base_q[p1_cls_q][p1_side_q][p1_pair_q] + EW_ADDR_W'(p1_offset_q);

      p3_cls_q <= p2_cls_q;
      p3_data_q <= p2_data_q;
      p3_side_q <= p2_side_q;
      p3_tok_q <= p2_tok_q;
      p3_k_q <= p2_k_q;
      p3_addr_q <= p2_addr_q;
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

  assign p3_fp8   = cur_q[p3_cls_q].fp8;
  assign out_data = p3_fp8 ? {quant_y, quant_y} : p3_data_q;
  assign out_half = p3_fp8 ? (p3_k_q[0] ? 2'b10 : 2'b01) : 2'b11;

  always_comb begin
    app_wr_o      = '0;
    app_wr_o.side = p3_side_q;
    app_wr_o.high = p3_cls_q;
    app_wr_o.row  = p3_tok_q;
    app_wr_o.beat = p3_fp8 ? {1'b0, p3_k_q[2:1]} : p3_k_q;
    app_wr_o.half = out_half;
    app_wr_o.data = out_data;
  end

  assign app_wr_valid_o = p3_valid_q && p3_fresh_q;

  // Saturations are summed a cycle after the beat retires
  logic [CLASSES-1:0][SAT_ADD_W-1:0] sat_add_q;
  logic [CLASSES-1:0][         31:0] sat_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_add_q   <= '0;
      sat_count_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        sat_add_q[c] <= (retire[c] && p3_fp8) ? SAT_ADD_W'($countones(quant_sat)) : '0;
        if (state_q[c] == ST_SETUP) begin
          sat_count_q[c] <= '0;
        end else begin
          sat_count_q[c] <= sat_count_q[c] + 32'(sat_add_q[c]);
        end
      end
    end
  end

  // A source read error wins over a translation error
  ew_status_e [CLASSES-1:0]       status;
  logic       [CLASSES-1:0][31:0] detail;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      if (src_err_q[c]) begin
        status[c] = EW_ST_RDERR;
        detail[c] = 32'(err_resp_q[c]);
      end else begin
        status[c] = xstatus_q[c];
        detail[c] = xdetail_q[c];
      end
    end
  end

  // The end request takes the write port between beats and keeps it until
  // accepted
  logic [CLASSES-1:0] end_want;
  logic               end_lock_q;
  logic               end_cls_q;
  logic               end_cls;
  logic               end_fire;
  logic               beat_out;

  for (genvar c = 0; c < CLASSES; c++) begin : g_end_want
    assign end_want[c] = (state_q[c] == ST_END);
  end

  assign beat_out = p3_valid_q && p3_due_q;
  assign end_cls  = end_lock_q ? end_cls_q : end_want[1];
  assign end_out  = end_lock_q || (!beat_out && (|end_want));
  assign end_fire = end_out && wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_lock_q <= 1'b0;
      end_cls_q  <= 1'b0;
    end else begin
      end_lock_q <= end_out && !wr_ready_i;
      end_cls_q  <= end_cls;
    end
  end

  always_comb begin
    wr_o = '0;
    if (end_out) begin
      wr_o.kind      = EW_WR_APP_END;
      wr_o.cmd       = cur_q[end_cls].slot;
      wr_o.status    = status[end_cls];
      wr_o.detail    = detail[end_cls];
      wr_o.sat_count = (status[end_cls] == EW_ST_OK) ? sat_count_q[end_cls] : '0;
    end else begin
      wr_o.kind  = EW_WR_DATA;
      wr_o.cmd   = cur_q[p3_cls_q].slot;
      wr_o.addr  = {p3_addr_q[EW_ADDR_W-1:6], 6'd0};
      wr_o.first = 1'b1;
      wr_o.last  = 1'b1;
      wr_o.len   = 2'd0;
      wr_o.strb  = {{32{out_half[1]}}, {32{out_half[0]}}};
      wr_o.data  = out_data;
    end
  end

  assign wr_valid_o = end_out || beat_out;

  // One ready pulse per cycle, high first
  logic [CLASSES-1:0] ready_grant;
  logic               ready_valid_q;
  logic               ready_cls_q;

  assign ready_grant[1] = (state_q[1] == ST_SUM);
  assign ready_grant[0] = (state_q[0] == ST_SUM) && !ready_grant[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_valid_q <= 1'b0;
      ready_cls_q   <= 1'b0;
    end else begin
      ready_valid_q <= |ready_grant;
      if (|ready_grant) begin
        ready_cls_q <= ready_grant[1];
      end
    end
  end

  always_comb begin
    app_ready_o      = '0;
    app_ready_o.high = ready_cls_q;
    app_ready_o.cmd  = cur_q[ready_cls_q].slot;
    app_ready_o.fail = (status[ready_cls_q] != EW_ST_OK);
  end

  assign app_ready_valid_o = ready_valid_q;

  // ===========================================================================
  // Sequencers, one per class
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {CLASSES{ST_IDLE}};
      xsel_q     <= '0;
      xstatus_q  <= {CLASSES{EW_ST_OK}};
      xdetail_q  <= '0;
      trans_ok_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        case (state_q[c])
          ST_IDLE: begin
            if (pick[c]) begin
              state_q[c] <= ST_SETUP;
            end
          end
          ST_SETUP: begin
            xsel_q[c]     <= 1'b0;
            xstatus_q[c]  <= EW_ST_OK;
            xdetail_q[c]  <= '0;
            trans_ok_q[c] <= 1'b0;
            state_q[c]    <= ST_XLATE;
          end
          ST_XLATE: begin
            if (!xinline[c]) begin
              if (bt_issue[c]) begin
                state_q[c] <= ST_XWAIT;
              end
            end else if (xnext[c]) begin
              xsel_q[c] <= 1'b1;
            end else begin
              state_q[c] <= ST_SHIFT;
            end
          end
          ST_XWAIT: begin
            if (bt_hit[c]) begin
              if (bt_resp[c] != EW_RESP_OKAY) begin
                xstatus_q[c] <= EW_ST_RDERR;
                xdetail_q[c] <= 32'(bt_resp[c]);
                state_q[c]   <= ST_READ;
              end else if (&bt_word[c]) begin
                xstatus_q[c] <= EW_ST_PAGEFAULT;
                xdetail_q[c] <= 32'(xpage[c]);
                state_q[c]   <= ST_READ;
              end else if (xnext[c]) begin
                xsel_q[c]  <= 1'b1;
                state_q[c] <= ST_XLATE;
              end else begin
                state_q[c] <= ST_SHIFT;
              end
            end
          end
          ST_SHIFT: begin
            state_q[c] <= ST_BASE;
          end
          ST_BASE: begin
            trans_ok_q[c] <= 1'b1;
            state_q[c]    <= ST_READ;
          end
          ST_READ: begin
            if (issue_done[c]) begin
              state_q[c] <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (left_q[c] == '0) begin
              state_q[c] <= ST_SUM;
            end
          end
          ST_SUM: begin
            if (ready_grant[c]) begin
              state_q[c] <= ST_END;
            end
          end
          ST_END: begin
            if (end_fire && (end_cls == 1'(c))) begin
              state_q[c] <= ST_IDLE;
            end
          end
          default: begin
            state_q[c] <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^{queue_count, p3_addr_q[5:0]};

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|queue_push) |-> |(queue_push & queue_ready));

  a_land_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    CREDIT_W'(land_count_q) + CREDIT_W'(src_pushes) <= CREDIT_W'(LAND_DEPTH));

  a_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q <= CREDIT_W'(LAND_DEPTH)) && (CREDIT_W'(land_count_q) <= held_q));

  a_credit_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_pop |-> (held_q != '0));

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  a_one_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick));

  a_end_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_lock_q |-> (end_want[end_cls_q] && (state_q[end_cls_q] == ST_END)));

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
    (rd_req_valid_o && !rd_req_o.tag[TAG_BT])
    |-> ((9'(rd_req_o.addr[7:6]) + 9'(rd_req_o.len)) < 9'd4));

  a_bt_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_rsp_valid_i[0] && rd_rsp_valid_i[1] && rd_rsp_i[0].tag[TAG_BT] && rd_rsp_i[1].tag[TAG_BT]
      && (rd_rsp_i[0].tag[TAG_CLS] == rd_rsp_i[1].tag[TAG_CLS])));

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_checks
    a_retire_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retire[c] |-> (left_q[c] != '0));

    a_src_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (src_hit[0] && (src_beat[0].cls == 1'(c))) || (src_hit[1] && (src_beat[1].cls == 1'(c)))
      |-> (left_q[c] != '0));

    a_bt_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bt_hit[c] |-> (state_q[c] == ST_XWAIT));

    a_claim_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick[c] |-> !store_busy_q[c]);

    a_claim_setup :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick[c] |=> (state_q[c] == ST_SETUP));

    a_ready_after_claim :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (app_ready_valid_o && (app_ready_o.high == 1'(c)))
      |-> (store_busy_q[c] && (store_owner_q[c] == cur_q[c].slot) && (state_q[c] == ST_END)));

    a_owner_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_fire && (state_q[c] != ST_IDLE)) |-> (done_i.cmd != cur_q[c].slot));
  end
`endif

endmodule
