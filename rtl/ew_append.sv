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

    // Command stopped at its append's first failure
    output logic [(1<<EW_CMD_W)-1:0] abort_o,

    // Write path: append stream
    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wr_req_t wr_o
);

  localparam int CLASSES = 2;
  localparam int PORTS = 2;
  localparam int SLOTS = CFG.cmd_slots;
  localparam int LAND_DEPTH = 16;  // landing FIFO beats
  localparam int CREDIT_W = $clog2(LAND_DEPTH) + 2;
  localparam int BEAT_W = 7;  // source beat index, 2 x 8 rows x 8 beats
  localparam int COUNT_W = BEAT_W + 1;
  localparam int BURST_W = 6;  // source burst index, at most 33 bursts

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

  // Descriptor fields by command slot. A slot is given to a new command only
  // after the done of its previous one, which waits for the append's end
  // record, so the fields stay in place while the queues and sequencers use
  // them.
  app_cmd_t [SLOTS-1:0] entry_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (cmd_append && (cmd_i.slot == EW_CMD_W'(s))) begin
        entry_q[s] <= cmd_entry;
      end
    end
  end

  // Class queues of command slots
  logic [CLASSES-1:0]                      queue_push;
  logic [CLASSES-1:0]                      queue_ready;
  logic [CLASSES-1:0]                      queue_valid;
  logic [CLASSES-1:0]                      queue_pop;
  logic [CLASSES-1:0][       EW_CMD_W-1:0] queue_head;
  logic [CLASSES-1:0][$clog2(SLOTS+1)-1:0] queue_count;

  for (genvar c = 0; c < CLASSES; c++) begin : g_queue
    assign queue_push[c] = cmd_append && (cmd_i.high == 1'(c));

    ew_fifo #(
        .T    (logic [EW_CMD_W-1:0]),
        .DEPTH(SLOTS)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (queue_push[c]),
        .in_ready_o (queue_ready[c]),
        .in_i       (cmd_i.slot),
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
  logic   [CLASSES-1:0]               release_store;
  logic                               done_fire;

  assign done_fire = done_valid_i && done_ready_i;

  // The owner's done releases its store at once, before its slot can be
  // given to a later command. A claim waits while a release takes the port.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      release_store[c] = done_fire && store_busy_q[c] && (store_owner_q[c] == done_i.cmd);
    end
  end

  // Each class waits only for its own store. One claim per cycle, high first.
  assign pick[1]   = (state_q[1] == ST_IDLE) && queue_valid[1] && !store_busy_q[1]
                     && !(|release_store);
  assign pick[0]   = (state_q[0] == ST_IDLE) && queue_valid[0] && !store_busy_q[0] && !pick[1]
                     && !(|release_store);
  assign queue_pop = pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_busy_q  <= '0;
      store_owner_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (release_store[c]) begin
          store_busy_q[c] <= 1'b0;
        end
        if (pick[c]) begin
          store_busy_q[c]  <= 1'b1;
          store_owner_q[c] <= queue_head[c];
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
      claim_valid_q <= (|pick) || (|release_store);
      if ((|pick) || (|release_store)) begin
        claim_high_q <= pick[1] || release_store[1];
      end
    end
  end

  assign app_claim_valid_o = claim_valid_q;
  assign app_claim_high_o  = claim_high_q;

  // ===========================================================================
  // Current command of each class
  // ===========================================================================

  app_cmd_t [CLASSES-1:0]                 cur;
  logic     [CLASSES-1:0][  EW_CMD_W-1:0] cur_slot;
  logic     [CLASSES-1:0][           3:0] pos0_q;
  logic     [CLASSES-1:0][EW_LPAGE_W-1:0] page0_q;
  logic     [CLASSES-1:0]                 two_pages_q;
  logic     [CLASSES-1:0][   COUNT_W-1:0] total_q;

  // The owner of a class's store is its current command
  assign cur_slot = store_owner_q;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      cur[c] = entry_q[0];
      for (int s = 1; s < SLOTS; s++) begin
        if (cur_slot[c] == EW_CMD_W'(s)) begin
          cur[c] = entry_q[s];
        end
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_setup
    logic [EW_LEN_W-1:0] pos0;
    logic [EW_LEN_W-1:0] pos_last;

    assign pos0     = cur[c].len - EW_LEN_W'(cur[c].tokens);
    assign pos_last = cur[c].len - EW_LEN_W'(1);

    always_ff @(posedge clk_i) begin
      if (state_q[c] == ST_SETUP) begin
        pos0_q[c]      <= pos0[3:0];
        page0_q[c]     <= EW_LPAGE_W'(pos0 >> 4);
        two_pages_q[c] <= (pos0[EW_LEN_W-1:4] != pos_last[EW_LEN_W-1:4]);
        total_q[c]     <= COUNT_W'({cur[c].tokens, 2'b00} << cur[c].dcode);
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
    assign xindex    = 32'(xpage[c]) - 32'(cur[c].first_page);
    assign xinline[c] = (xindex < 32'd4);
    assign xentry[c] = cur[c].bt_base + EW_ADDR_W'({xpage[c], 2'b00});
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
        ppage_q[c][xsel_q[c]] <= cur[c].inline_page[xindex[1:0]];
      end
      if ((state_q[c] == ST_XWAIT) && bt_hit[c]) begin
        ppage_q[c][xsel_q[c]] <= bt_word[c];
      end
      if (state_q[c] == ST_SHIFT) begin
        for (int p = 0; p < 2; p++) begin
          shifted_q[c][p] <= EW_ADDR_W'(ppage_q[c][p]) << cur[c].page_shift;
        end
      end
      if (state_q[c] == ST_BASE) begin
        for (int p = 0; p < 2; p++) begin
          base_q[c][0][p] <= cur[c].k_base + shifted_q[c][p];
          base_q[c][1][p] <= cur[c].v_base + shifted_q[c][p];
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
  logic                                  land_free;

  logic    [ CLASSES-1:0][  COUNT_W-1:0] issued_q;
  logic    [ CLASSES-1:0][  BURST_W-1:0] burst_q;
  logic    [ CLASSES-1:0][EW_ADDR_W-1:0] issue_addr_q;
  logic    [ CLASSES-1:0][    COUNT_W:0] left_q;  // beats issued and not yet retired
  logic    [ CLASSES-1:0]                src_err;
  logic    [ CLASSES-1:0][          2:0] burst_beats;
  logic    [ CLASSES-1:0]                issue_done;
  logic    [ CLASSES-1:0]                bt_want;
  logic    [ CLASSES-1:0]                src_want;
  logic    [ CLASSES-1:0]                grant;
  logic    [ CLASSES-1:0]                bt_issue;
  logic    [ CLASSES-1:0]                src_issue;
  logic    [ CLASSES-1:0]                retire;

  assign req_free = !req_valid_q || rd_req_ready_i;

  // The source is read from the end of the setup on, in parallel with the
  // translation, because the beats need the page base only in their second
  // stage. Landed beats of a class leave the FIFO once its translation is
  // over.
  logic [CLASSES-1:0] src_phase;
  logic [CLASSES-1:0] xlate_over;

  for (genvar c = 0; c < CLASSES; c++) begin : g_phase
    assign src_phase[c] = (state_q[c] == ST_XLATE) || (state_q[c] == ST_XWAIT)
                       || (state_q[c] == ST_SHIFT) || (state_q[c] == ST_BASE)
                       || (state_q[c] == ST_READ);
    assign xlate_over[c] = (state_q[c] == ST_READ) || (state_q[c] == ST_DRAIN)
                        || (state_q[c] == ST_SUM) || (state_q[c] == ST_END);
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_issue
    logic [        2:0] room;
    logic [COUNT_W-1:0] left;

    assign room = 3'd4 - 3'(issue_addr_q[c][7:6]);
    assign left = total_q[c] - issued_q[c];
    assign burst_beats[c] = (left < COUNT_W'(room)) ? 3'(left) : room;
    assign issue_done[c] = (issued_q[c] == total_q[c]) || src_err[c];

    // Credits: every issued beat has a landing FIFO entry waiting for it
    assign bt_want[c] = (state_q[c] == ST_XLATE) && !xinline[c];
    assign src_want[c] = src_phase[c] && !issue_done[c]
                      && ((held_q + CREDIT_W'(burst_beats[c])) <= CREDIT_W'(LAND_DEPTH));

    assign bt_issue[c] = grant[c] && bt_want[c];
    assign src_issue[c] = grant[c] && src_want[c] && !bt_want[c];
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
        issue_addr_q[c] <= cur[c].app_addr;
      end else if (src_issue[c]) begin
        issue_addr_q[c] <= issue_addr_q[c] + EW_ADDR_W'({burst_beats[c], 6'd0});
      end
    end
  end

  logic [CREDIT_W-1:0] held;

  always_comb begin
    held = held_q - CREDIT_W'(land_free);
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
  // Landing FIFO and beat pipeline
  // ===========================================================================

  logic    [CLASSES-1:0]             setup;
  logic    [CLASSES-1:0]             cur_fp8;
  logic    [CLASSES-1:0][ 1:0]       cur_dcode;
  logic    [CLASSES-1:0][ 3:0]       cur_tokens;
  logic    [CLASSES-1:0][ 1:0]       cur_skip;
  logic    [CLASSES-1:0][ 1:0][31:0] cur_k_inv;
  logic    [CLASSES-1:0][ 1:0][31:0] cur_v_inv;
  logic    [CLASSES-1:0][ 1:0]       err_resp;
  logic    [CLASSES-1:0][31:0]       sat_count;
  logic                              beat_valid;
  logic                              beat_ready;
  wr_req_t                           beat_wr;

  for (genvar c = 0; c < CLASSES; c++) begin : g_beat_cmd
    assign setup[c]      = (state_q[c] == ST_SETUP);
    assign cur_fp8[c]    = cur[c].fp8;
    assign cur_dcode[c]  = cur[c].dcode;
    assign cur_tokens[c] = cur[c].tokens;
    assign cur_skip[c]   = cur[c].app_addr[7:6];
    assign cur_k_inv[c]  = cur[c].k_inv;
    assign cur_v_inv[c]  = cur[c].v_inv;
  end

  ew_append_beat #(
      .CFG       (CFG),
      .LAND_DEPTH(LAND_DEPTH),
      .rd_rsp_t  (rd_rsp_t),
      .wr_req_t  (wr_req_t),
      .app_wr_t  (app_wr_t)
  ) u_beat (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .setup_i       (setup),
      .xlate_over_i  (xlate_over),
      .trans_ok_i    (trans_ok_q),
      .slot_i        (cur_slot),
      .fp8_i         (cur_fp8),
      .dcode_i       (cur_dcode),
      .tokens_i      (cur_tokens),
      .skip_i        (cur_skip),
      .pos0_i        (pos0_q),
      .k_inv_i       (cur_k_inv),
      .v_inv_i       (cur_v_inv),
      .base_i        (base_q),
      .land_free_o   (land_free),
      .retire_o      (retire),
      .src_err_o     (src_err),
      .err_resp_o    (err_resp),
      .sat_count_o   (sat_count),
      .app_wr_valid_o(app_wr_valid_o),
      .app_wr_o      (app_wr_o),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .beat_o        (beat_wr)
  );

  // ===========================================================================
  // Status and end requests
  // ===========================================================================

  // A source read error wins over a translation error
  ew_status_e [CLASSES-1:0]       status;
  logic       [CLASSES-1:0][31:0] detail;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      if (src_err[c]) begin
        status[c] = EW_ST_RDERR;
        detail[c] = 32'(err_resp[c]);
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
  logic               end_out;

  for (genvar c = 0; c < CLASSES; c++) begin : g_end_want
    assign end_want[c] = (state_q[c] == ST_END);
  end

  assign end_cls    = end_lock_q ? end_cls_q : end_want[1];
  assign end_out    = end_lock_q || (!beat_valid && (|end_want));
  assign end_fire   = end_out && wr_ready_i;
  assign beat_ready = wr_ready_i && !end_out;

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
      wr_o.cmd       = cur_slot[end_cls];
      wr_o.status    = status[end_cls];
      wr_o.detail    = detail[end_cls];
      wr_o.sat_count = (status[end_cls] == EW_ST_OK) ? sat_count[end_cls] : '0;
    end else begin
      wr_o = beat_wr;
    end
  end

  assign wr_valid_o = end_out || beat_valid;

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
    app_ready_o.cmd  = cur_slot[ready_cls_q];
    app_ready_o.fail = (status[ready_cls_q] != EW_ST_OK);
  end

  assign app_ready_valid_o = ready_valid_q;

  // ===========================================================================
  // Command abort
  // ===========================================================================

  // The first failure aborts the command at once, so its passes stop reading
  // while the writer finishes with its source. The source is still read to the
  // end after a failed translation, because the record names a failing source
  // beat ahead of the translation.
  logic [      CLASSES-1:0] failed_q;
  logic [      CLASSES-1:0] fail_now;
  logic [(1<<EW_CMD_W)-1:0] abort_q;

  for (genvar c = 0; c < CLASSES; c++) begin : g_fail
    logic live;
    logic xlate_fail;

    assign live = (state_q[c] != ST_IDLE) && (state_q[c] != ST_SETUP);
    assign xlate_fail = (state_q[c] == ST_XWAIT) && bt_hit[c]
                        && ((bt_resp[c] != EW_RESP_OKAY) || (&bt_word[c]));
    assign fail_now[c] = live && !failed_q[c] && (xlate_fail || src_err[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
      abort_q  <= '0;
    end else begin
      abort_q <= '0;
      for (int c = 0; c < CLASSES; c++) begin
        if (state_q[c] == ST_SETUP) begin
          failed_q[c] <= 1'b0;
        end else if (fail_now[c]) begin
          failed_q[c]          <= 1'b1;
          abort_q[cur_slot[c]] <= 1'b1;
        end
      end
    end
  end

  assign abort_o = abort_q;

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
  assign unused_bits = ^queue_count;

  logic [PORTS-1:0] src_rsp;

  for (genvar p = 0; p < PORTS; p++) begin : g_src_rsp
    assign src_rsp[p] = rd_rsp_valid_i[p] && !rd_rsp_i[p].tag[TAG_BT];
  end

  // A slot's fields are written again only after its append has ended
  logic [(1<<EW_CMD_W)-1:0] slot_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_open_q <= '0;
    end else begin
      for (int s = 0; s < (1 << EW_CMD_W); s++) begin
        if (cmd_append && (cmd_i.slot == EW_CMD_W'(s))) begin
          slot_open_q[s] <= 1'b1;
        end else if (end_fire && (cur_slot[end_cls] == EW_CMD_W'(s))) begin
          slot_open_q[s] <= 1'b0;
        end
      end
    end
  end

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_append |-> ((32'(cmd_i.slot) < SLOTS) && !slot_open_q[cmd_i.slot]));

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|queue_push) |-> |(queue_push & queue_ready));

  a_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_q <= CREDIT_W'(LAND_DEPTH)) && (CREDIT_W'(u_beat.land_count_q) <= held_q));

  a_credit_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_free |-> (held_q != '0));

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  a_one_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({pick, release_store}));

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
      (src_rsp[0] && (rd_rsp_i[0].tag[TAG_CLS] == 1'(c)))
      || (src_rsp[1] && (rd_rsp_i[1].tag[TAG_CLS] == 1'(c)))
      |-> (left_q[c] != '0));

    a_bt_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bt_hit[c] |-> (state_q[c] == ST_XWAIT));

    a_claim_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick[c] |-> !store_busy_q[c]);

    a_abort_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fail_now[c] |-> store_busy_q[c]);

    a_claim_setup :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick[c] |=> (state_q[c] == ST_SETUP));

    a_ready_after_claim :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (app_ready_valid_o && (app_ready_o.high == 1'(c)))
      |-> (store_busy_q[c] && (state_q[c] == ST_END)));

    a_owner_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_fire && (state_q[c] != ST_IDLE)) |-> (done_i.cmd != cur_slot[c]));
  end
`endif

endmodule
