// =============================================================================
// ew_append_beat.sv
// Append writer landing FIFO and beat pipeline
// =============================================================================

module ew_append_beat
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG        = EW_CFG_DEFAULT,
    parameter int      LAND_DEPTH = 16,
    parameter type     rd_rsp_t   = ew_rd_rsp_t,
    parameter type     wr_req_t   = ew_wr_req_t,
    parameter type     app_wr_t   = ew_app_wr_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Source responses
    input logic    [1:0] rd_rsp_valid_i,
    input rd_rsp_t [1:0] rd_rsp_i,

    // Current command of each class
    input logic [1:0]                                    setup_i,
    input logic [1:0]                                    xlate_over_i,
    input logic [1:0]                                    trans_ok_i,
    input logic [1:0][EW_CMD_W-1:0]                      slot_i,
    input logic [1:0]                                    fp8_i,
    input logic [1:0][         1:0]                      dcode_i,
    input logic [1:0][         3:0]                      tokens_i,
    input logic [1:0][         1:0]                      skip_i,
    input logic [1:0][         3:0]                      pos0_i,
    input logic [1:0][         1:0][31:0]                k_inv_i,
    input logic [1:0][         1:0][31:0]                v_inv_i,
    input logic [1:0][         1:0][ 1:0][EW_ADDR_W-1:0] base_i,

    // Credits and progress
    output logic             land_free_o,
    output logic [1:0]       retire_o,
    output logic [1:0]       src_err_o,
    output logic [1:0][ 1:0] err_resp_o,
    output logic [1:0][31:0] sat_count_o,

    // Staging buffer append store
    output logic    app_wr_valid_o,
    output app_wr_t app_wr_o,

    // Beat write requests
    output logic    beat_valid_o,
    input  logic    beat_ready_i,
    output wr_req_t beat_o
);

  localparam int CLASSES = 2;
  localparam int PORTS = 2;
  localparam int LANES = EW_DATA_W / 16;  // BF16 elements per source beat
  localparam int LAND_PTR_W = $clog2(LAND_DEPTH);
  localparam int LAND_CNT_W = LAND_PTR_W + 1;
  localparam int CREDIT_W = LAND_CNT_W + 1;
  localparam int BEAT_W = 7;  // source beat index, 2 x 8 rows x 8 beats
  localparam int BURST_W = 6;  // source burst index, at most 33 bursts
  localparam int OFS_W = 13;  // byte offset in a page block
  localparam int SAT_ADD_W = $clog2(LANES + 1);
  localparam int BANKS = 2;
  localparam int BANK_WORDS = LAND_DEPTH / BANKS;
  localparam int BANK_PTR_W = $clog2(BANK_WORDS);
  localparam int QUANT_LANES = 8;  // an FP8 beat spends LANES / QUANT_LANES cycles in stage 0
  localparam int PARTS = LANES / QUANT_LANES;
  localparam int PART_W = $clog2(PARTS);
  localparam int QUANT_STAGES = 3;

  // Tag: [7] block-table line, [6] class, [5:0] source burst
  localparam int TAG_BT = EW_TAG_W - 1;
  localparam int TAG_CLS = EW_TAG_W - 2;

  typedef struct packed {
    logic              cls;
    logic [BEAT_W-1:0] index;
    logic [1:0]        resp;
  } land_t;

  // ===========================================================================
  // Landing FIFO: two beats in, one out per cycle
  // ===========================================================================

  // The beat data lives in two register file banks of even and odd entries, so
  // the two beats of one cycle always land in different banks. The beat
  // fields stay in flops, because the head is decoded before its data is read.
  land_t [LAND_DEPTH-1:0]                 land_q;
  logic  [LAND_PTR_W-1:0]                 land_wr_q;
  logic  [LAND_PTR_W-1:0]                 land_rd_q;
  logic  [LAND_CNT_W-1:0]                 land_count_q;  // entries not yet free
  logic  [LAND_CNT_W-1:0]                 land_wait_q;  // entries not yet popped
  logic  [     PORTS-1:0]                 src_hit;
  land_t [     PORTS-1:0]                 src_beat;
  logic  [     PORTS-1:0][LAND_PTR_W-1:0] src_entry;
  logic  [           1:0]                 src_pushes;
  logic                                   land_pop;
  logic                                   land_free;
  logic                                   head_quant;
  logic                                   stall;

  // Beat index: the first burst runs to the 256-byte boundary, the rest are
  // four beats each
  for (genvar p = 0; p < PORTS; p++) begin : g_src_hit
    logic               cls;
    logic [BURST_W-1:0] burst;
    logic [        1:0] skip;

    assign cls = rd_rsp_i[p].tag[TAG_CLS];
    assign burst = rd_rsp_i[p].tag[BURST_W-1:0];
    assign skip = skip_i[cls];

    assign src_hit[p] = rd_rsp_valid_i[p] && !rd_rsp_i[p].tag[TAG_BT];
    assign src_beat[p].cls = cls;
    assign src_beat[p].index = (burst == '0) ? BEAT_W'(rd_rsp_i[p].beat)
                             : BEAT_W'({burst, 2'b00}) - BEAT_W'(skip) + BEAT_W'(rd_rsp_i[p].beat);
    assign src_beat[p].resp = rd_rsp_i[p].resp;
  end

  assign src_entry[0] = land_wr_q;
  assign src_entry[1] = land_wr_q + LAND_PTR_W'(src_hit[0]);
  assign src_pushes   = 2'(src_hit[0]) + 2'(src_hit[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_wr_q    <= '0;
      land_rd_q    <= '0;
      land_count_q <= '0;
      land_wait_q  <= '0;
    end else begin
      land_wr_q    <= land_wr_q + LAND_PTR_W'(src_pushes);
      land_rd_q    <= land_rd_q + LAND_PTR_W'(land_pop);
      land_count_q <= land_count_q + LAND_CNT_W'(src_pushes) - LAND_CNT_W'(land_free);
      land_wait_q  <= land_wait_q + LAND_CNT_W'(src_pushes) - LAND_CNT_W'(land_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PORTS; p++) begin
      if (src_hit[p]) begin
        land_q[src_entry[p]] <= src_beat[p];
      end
    end
  end

  // Lowest failing beat of each class, whose response code the record carries
  logic [CLASSES-1:0]             src_err_q;
  logic [CLASSES-1:0][BEAT_W-1:0] err_index_q;
  logic [CLASSES-1:0][       1:0] err_resp_q;
  logic [CLASSES-1:0]             err_next;
  logic [CLASSES-1:0][BEAT_W-1:0] err_index_next;
  logic [CLASSES-1:0][       1:0] err_resp_next;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      err_next[c]       = src_err_q[c] && !setup_i[c];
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

  assign src_err_o  = src_err_q;
  assign err_resp_o = err_resp_q;

  // ===========================================================================
  // Beat pipeline: decode, row offset, page address, write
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
  assign head_dcode  = dcode_i[head.cls];
  assign head_tokens = tokens_i[head.cls];
  assign head_row    = head.index >> (head_dcode + 2'd1);
  assign head_k      = 3'(head.index & ((BEAT_W'(2) << head_dcode) - BEAT_W'(1)));
  assign head_side   = (head_row >= BEAT_W'(head_tokens));
  assign head_tok    = head_side ? 3'(head_row - BEAT_W'(head_tokens)) : 3'(head_row);
  assign head_pos    = 5'(pos0_i[head.cls]) + 5'(head_tok);

  // Stage 0
  logic                  p0_valid_q;
  logic                  p0_cls_q;
  logic [           1:0] p0_resp_q;
  logic                  p0_side_q;
  logic [           2:0] p0_tok_q;
  logic [           2:0] p0_k_q;
  logic                  p0_pair_q;
  logic [           3:0] p0_slot_q;
  logic [          31:0] p0_inv_q;
  logic [LAND_PTR_W-1:0] p0_entry_q;

  // Stage 1
  logic                  p1_valid_q;
  logic                  p1_cls_q;
  logic [           1:0] p1_resp_q;
  logic                  p1_side_q;
  logic [           2:0] p1_tok_q;
  logic [           2:0] p1_k_q;
  logic                  p1_pair_q;
  logic [     OFS_W-1:0] p1_offset_q;
  logic [LAND_PTR_W-1:0] p1_entry_q;
  logic                  p1_fp8_q;

  // Stage 2
  logic                  p2_valid_q;
  logic                  p2_cls_q;
  logic [           1:0] p2_resp_q;
  logic                  p2_side_q;
  logic [           2:0] p2_tok_q;
  logic [           2:0] p2_k_q;
  logic [ EW_ADDR_W-1:0] p2_addr_q;
  logic [LAND_PTR_W-1:0] p2_entry_q;
  logic                  p2_fp8_q;

  // Stage 3
  logic                  p3_valid_q;
  logic                  p3_fresh_q;
  logic                  p3_due_q;
  logic                  p3_cls_q;
  logic                  p3_side_q;
  logic [           2:0] p3_tok_q;
  logic [           2:0] p3_k_q;
  logic [ EW_ADDR_W-1:0] p3_addr_q;
  logic                  p3_fp8_q;

  logic                  advance;
  logic [   CLASSES-1:0] retire;
  logic [    PART_W-1:0] part_q;
  logic                  p0_fp8;
  logic                  p0_hold;
  logic [           2:0] late_ahead;
  logic [           1:0] p0_dcode;
  logic                  p3_fp8;
  logic [     OFS_W-1:0] row_offset;
  logic [     OFS_W-1:0] byte_offset;

  // An end request that holds the write port stalls the beats behind it
  assign stall   = beat_valid_o && !beat_ready_i;
  assign advance = !stall;
  assign retire  = (p3_valid_q && !stall) ? (CLASSES'(1) << p3_cls_q) : '0;

  // An FP8 beat stays in stage 0 until its last part has entered the quantizer
  assign p0_hold = CFG.fp8_en && p0_valid_q && p0_fp8 && (part_q != PART_W'(PARTS - 1));

  // ===========================================================================
  // Data banks
  // ===========================================================================

  // An FP8 beat reads its data as it enters stage 0 and a BF16 beat as it
  // enters stage 3, where each needs it, and the entry is free after the read.
  // The read register of the bank holds the data while the beat waits. An FP8
  // head therefore waits while a BF16 beat in stages 0 to 2 has its read to
  // come, which also keeps the entries freed in order.
  logic                                 read_early;
  logic                                 read_late;
  logic [LAND_PTR_W-1:0]                read_entry;
  logic [     BANKS-1:0][EW_DATA_W-1:0] bank_rdata;
  logic                                 bank_sel_q;
  logic [ EW_DATA_W-1:0]                read_data;

  assign late_ahead[0] = p0_valid_q && !(CFG.fp8_en && p0_fp8);
  assign late_ahead[1] = p1_valid_q && !(CFG.fp8_en && fp8_i[p1_cls_q]);
  assign late_ahead[2] = p2_valid_q && !(CFG.fp8_en && fp8_i[p2_cls_q]);
  assign head_quant = CFG.fp8_en && fp8_i[land_q[land_rd_q].cls];

  // A head beat waits until its class's page base is known
  assign land_pop = (land_wait_q != '0) && !stall && !p0_hold && xlate_over_i[land_q[land_rd_q].cls]
                    && !(head_quant && (|late_ahead));

  assign read_early = land_pop && head_quant;
  assign read_late = advance && late_ahead[2];
  assign read_entry = read_late ? p2_entry_q : land_rd_q;
  assign land_free = read_early || read_late;
  assign land_free_o = land_free;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [     PORTS-1:0] take;
    logic [BANK_PTR_W-1:0] waddr;
    logic [ EW_DATA_W-1:0] wdata;

    for (genvar p = 0; p < PORTS; p++) begin : g_take
      assign take[p] = src_hit[p] && (src_entry[p][0] == 1'(b));
    end

    assign waddr = take[0] ? src_entry[0][LAND_PTR_W-1:1] : src_entry[1][LAND_PTR_W-1:1];
    assign wdata = take[0] ? rd_rsp_i[0].data : rd_rsp_i[1].data;

    ew_rf_1r1w #(
        .WORDS(BANK_WORDS),
        .WIDTH(EW_DATA_W)
    ) u_rf (
        .clk_i  (clk_i),
        .we_i   (|take),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .wmask_i('1),
        .re_i   (land_free && (read_entry[0] == 1'(b))),
        .raddr_i(read_entry[LAND_PTR_W-1:1]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_sel_q <= 1'b0;
    end else if (land_free) begin
      bank_sel_q <= read_entry[0];
    end
  end

  assign read_data = bank_rdata[bank_sel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      part_q     <= '0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p3_fresh_q <= 1'b0;
      p3_due_q   <= 1'b0;
    end else begin
      p3_fresh_q <= advance && p2_valid_q;
      if (advance) begin
        if (!p0_hold) begin
          p0_valid_q <= land_pop;
        end
        part_q <= p0_hold ? part_q + PART_W'(1) : '0;
        p1_valid_q <= p0_valid_q && !p0_hold;
        p2_valid_q <= p1_valid_q;
        p3_valid_q <= p2_valid_q;
        p3_due_q   <= p2_valid_q && trans_ok_i[p2_cls_q] && !src_err_q[p2_cls_q]
                   && (p2_resp_q == EW_RESP_OKAY);
      end
    end
  end

  // Row offset in the page block, then the byte offset of the beat in the row
  assign p0_fp8 = fp8_i[p0_cls_q];
  assign p0_dcode = dcode_i[p0_cls_q];
  assign row_offset = OFS_W'(p0_slot_q) << (p0_fp8 ? 4'd6 + 4'(p0_dcode) : 4'd7 + 4'(p0_dcode));
  assign byte_offset = p0_fp8 ? OFS_W'({p0_k_q, 5'd0}) : OFS_W'({p0_k_q, 6'd0});

  always_ff @(posedge clk_i) begin
    if (advance && !p0_hold) begin
      p0_cls_q  <= head.cls;
      p0_resp_q <= head.resp;
      p0_side_q <= head_side;
      p0_tok_q  <= head_tok;
      p0_k_q    <= head_k;
      p0_pair_q <= head_pos[4];
      p0_slot_q <= head_pos[3:0];
      p0_inv_q  <= head_side ? v_inv_i[head.cls][head_pos[4]] : k_inv_i[head.cls][head_pos[4]];
      p0_entry_q <= land_rd_q;
    end

    if (advance) begin
      p1_cls_q <= p0_cls_q;
      p1_entry_q <= p0_entry_q;
      p1_resp_q <= p0_resp_q;
      p1_side_q <= p0_side_q;
      p1_tok_q <= p0_tok_q;
      p1_k_q <= p0_k_q;
      p1_pair_q <= p0_pair_q;
      p1_offset_q <= row_offset | byte_offset;
      p1_fp8_q <= p0_fp8;

      p2_cls_q <= p1_cls_q;
      p2_entry_q <= p1_entry_q;
      p2_resp_q <= p1_resp_q;
      p2_side_q <= p1_side_q;
      p2_tok_q <= p1_tok_q;
      p2_k_q <= p1_k_q;
      p2_addr_q <= base_i[p1_cls_q][p1_side_q][p1_pair_q] + EW_ADDR_W'(p1_offset_q);
      p2_fp8_q <= p1_fp8_q;

      p3_cls_q <= p2_cls_q;
      p3_side_q <= p2_side_q;
      p3_tok_q <= p2_tok_q;
      p3_k_q <= p2_k_q;
      p3_addr_q <= p2_addr_q;
      p3_fp8_q <= p2_fp8_q;
    end
  end

  // ===========================================================================
  // Quantizer, one part of an FP8 beat per cycle
  // ===========================================================================

  logic [LANES-1:0][7:0] quant_y;
  logic [LANES-1:0]      quant_sat;

  if (CFG.fp8_en) begin : g_quant
    logic [ QUANT_LANES-1:0][           15:0]      part_x;
    logic [ QUANT_LANES-1:0][            7:0]      part_y;
    logic [ QUANT_LANES-1:0]                       part_sat;
    logic [QUANT_STAGES-1:0]                       tag_valid_q;
    logic [QUANT_STAGES-1:0][     PART_W-1:0]      tag_part_q;
    logic [       PARTS-2:0][QUANT_LANES-1:0][7:0] early_y_q;
    logic [       PARTS-2:0][QUANT_LANES-1:0]      early_sat_q;

    assign part_x = read_data[QUANT_LANES*16*part_q+:QUANT_LANES*16];

    ew_append_quant #(
        .LANES(QUANT_LANES)
    ) u_quant (
        .clk_i(clk_i),
        .en_i (advance),
        .x_i  (part_x),
        .inv_i(p0_inv_q),
        .y_o  (part_y),
        .sat_o(part_sat)
    );

    // Part tags run beside the quantizer stages
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_valid_q <= '0;
        tag_part_q  <= '0;
      end else if (advance) begin
        tag_valid_q <= {tag_valid_q[QUANT_STAGES-2:0], p0_valid_q && p0_fp8};
        tag_part_q  <= {tag_part_q[QUANT_STAGES-2:0], part_q};
      end
    end

    // The early parts wait for the last, which leaves the quantizer as the
    // beat reaches stage 3
    always_ff @(posedge clk_i) begin
      if (advance && tag_valid_q[QUANT_STAGES-1]
          && (tag_part_q[QUANT_STAGES-1] != PART_W'(PARTS - 1))) begin
        early_y_q[tag_part_q[QUANT_STAGES-1]]   <= part_y;
        early_sat_q[tag_part_q[QUANT_STAGES-1]] <= part_sat;
      end
    end

    assign quant_y   = {part_y, early_y_q};
    assign quant_sat = {part_sat, early_sat_q};

`ifndef SYNTHESIS
    a_quant_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (p3_valid_q && p3_fp8) |-> (tag_valid_q[QUANT_STAGES-1]
                                  && (tag_part_q[QUANT_STAGES-1] == PART_W'(PARTS - 1))));
`endif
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

  // The format travels with the beat, because the class's format comes
  // through the slot's descriptor fields and would set the select of every
  // store write bit late in the cycle
  assign p3_fp8   = p3_fp8_q;
  assign out_data = p3_fp8 ? {quant_y, quant_y} : read_data;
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
        if (setup_i[c]) begin
          sat_count_q[c] <= '0;
        end else begin
          sat_count_q[c] <= sat_count_q[c] + 32'(sat_add_q[c]);
        end
      end
    end
  end

  assign retire_o    = retire;
  assign sat_count_o = sat_count_q;

  assign beat_valid_o = p3_valid_q && p3_due_q;

  always_comb begin
    beat_o        = '0;
    beat_o.kind   = EW_WR_DATA;
    beat_o.cmd    = slot_i[p3_cls_q];
    beat_o.addr   = {p3_addr_q[EW_ADDR_W-1:6], 6'd0};
    beat_o.first  = 1'b1;
    beat_o.last   = 1'b1;
    beat_o.len    = 2'd0;
    beat_o.strb   = {{32{out_half[1]}}, {32{out_half[0]}}};
    beat_o.data   = out_data;

    // Row order of the beat, for the write path's error detail
    beat_o.detail = 32'({p3_side_q, p3_tok_q, p3_k_q});
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic unused_bits;
  assign unused_bits = ^p3_addr_q[5:0];

  a_land_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    CREDIT_W'(land_count_q) + CREDIT_W'(src_pushes) <= CREDIT_W'(LAND_DEPTH));

  // Entries are freed in landing order
  logic [LAND_PTR_W-1:0] free_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ptr_q <= '0;
    end else begin
      free_ptr_q <= free_ptr_q + LAND_PTR_W'(land_free);
    end
  end

  a_free_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_free |-> (read_entry == free_ptr_q));

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_early && read_late));

  a_wait_within :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_wait_q <= land_count_q);

  a_base_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_valid_q |-> xlate_over_i[p1_cls_q]);

  a_format_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p3_valid_q |-> (p3_fp8 == fp8_i[p3_cls_q]));
`endif

endmodule
