// =============================================================================
// ew_fp8_scale.sv
// FP8 page scale reads and scale store
// =============================================================================

module ew_fp8_scale
  import ew_pkg::*;
#(
    parameter  int unsigned DEPTH    = 32,
    parameter  type         rd_req_t = ew_rd_req_t,
    parameter  type         rd_rsp_t = ew_rd_rsp_t,
    localparam int unsigned INDEX_W  = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Page record pushed into the staging buffer
    input  logic                 page_push_i,
    output logic                 page_room_o,
    input  logic [  INDEX_W-1:0] page_index_i,
    input  logic                 page_want_i,
    input  logic [EW_ADDR_W-1:0] page_scale_base_i,
    input  logic [         31:0] page_ppage_i,
    input  logic [          5:0] page_scale_shift_i,

    // Scale client of the fetch engine
    output logic          req_valid_o,
    input  logic          req_ready_i,
    output rd_req_t       req_o,
    input  logic    [1:0] rsp_valid_i,
    input  rd_rsp_t [1:0] rsp_i,

    // Record at the key side
    input  logic [INDEX_W-1:0] key_index_i,
    output logic               key_hold_o,
    output logic               key_bad_o,
    output logic [        1:0] key_resp_o,

    // Record whose key chunks are leaving
    input  logic [INDEX_W-1:0] out_index_i,
    output logic [       31:0] out_kscale_o,
    output logic [       31:0] out_vscale_o
);

  localparam int unsigned QUEUE = 4;
  localparam logic [31:0] FP32_ONE = 32'h3F80_0000;

  typedef struct packed {
    logic [EW_ADDR_W-1:0] addr;
    logic [INDEX_W-1:0]   index;
  } req_entry_t;

  // ===========================================================================
  // Request queue
  // ===========================================================================

  req_entry_t                       push_entry;
  req_entry_t                       head;
  logic                             queue_ready;
  logic       [$clog2(QUEUE+1)-1:0] queue_count;
  logic       [      EW_ADDR_W-1:0] entry_addr;

  assign entry_addr = page_scale_base_i + (EW_ADDR_W'(page_ppage_i) << page_scale_shift_i);

  always_comb begin
    push_entry       = '0;
    push_entry.addr  = entry_addr;
    push_entry.index = page_index_i;
  end

  ew_fifo #(
      .T    (req_entry_t),
      .DEPTH(QUEUE)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (page_push_i && page_want_i),
      .in_ready_o (queue_ready),
      .in_i       (push_entry),
      .out_valid_o(req_valid_o),
      .out_ready_i(req_ready_i),
      .out_o      (head),
      .count_o    (queue_count)
  );

  // One beat from the start of the 64-byte line that holds the entry. A read
  // error anywhere in that line therefore fails the page.
  always_comb begin
    req_o      = '0;
    req_o.addr = {head.addr[EW_ADDR_W-1:6], 6'd0};
    req_o.len  = 2'd0;
    req_o.tag  = EW_TAG_W'(head.index);
  end

  // ===========================================================================
  // Scale store
  // ===========================================================================

  logic [DEPTH-1:0]       want_q;
  logic [DEPTH-1:0]       landed_q;
  logic [DEPTH-1:0]       bad_q;
  logic [DEPTH-1:0][ 1:0] resp_q;
  logic [DEPTH-1:0][ 2:0] word_q;
  logic [DEPTH-1:0][63:0] pair_q;
  logic                   slot_pending;

  // A record slot is not reused while its scale read is out, because a stale
  // page retires without waiting for it.
  assign slot_pending = want_q[page_index_i] && !landed_q[page_index_i];
  assign page_room_o  = queue_ready && !slot_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q   <= '0;
      landed_q <= '0;
      bad_q    <= '0;
      resp_q   <= '0;
    end else begin
      if (page_push_i) begin
        want_q[page_index_i]   <= page_want_i;
        landed_q[page_index_i] <= 1'b0;
        bad_q[page_index_i]    <= 1'b0;
        resp_q[page_index_i]   <= '0;
      end
      for (int p = 0; p < 2; p++) begin
        if (rsp_valid_i[p]) begin
          landed_q[rsp_i[p].tag[INDEX_W-1:0]] <= 1'b1;
          bad_q[rsp_i[p].tag[INDEX_W-1:0]]    <= (rsp_i[p].resp != EW_RESP_OKAY);
          resp_q[rsp_i[p].tag[INDEX_W-1:0]]   <= rsp_i[p].resp;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_push_i) begin
      word_q[page_index_i] <= entry_addr[5:3];
    end
    for (int p = 0; p < 2; p++) begin
      if (rsp_valid_i[p]) begin
        pair_q[rsp_i[p].tag[INDEX_W-1:0]] <= rsp_i[p].data[64*word_q[rsp_i[p].tag[INDEX_W-1:0]]+:64];
      end
    end
  end

  // ===========================================================================
  // Record views
  // ===========================================================================

  assign key_hold_o = want_q[key_index_i] && !landed_q[key_index_i];
  assign key_bad_o  = want_q[key_index_i] && bad_q[key_index_i];
  assign key_resp_o = want_q[key_index_i] ? resp_q[key_index_i] : 2'b00;

  // Pages without a scale read carry 1.0, so they never raise a nonfinite row
  always_comb begin
    out_kscale_o = FP32_ONE;
    out_vscale_o = FP32_ONE;
    if (want_q[out_index_i] && !bad_q[out_index_i]) begin
      out_kscale_o = pair_q[out_index_i][31:0];
      out_vscale_o = pair_q[out_index_i][63:32];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic unused_queue;
  assign unused_queue = ^{queue_count, head.addr[5:0]};

  for (genvar p = 0; p < 2; p++) begin : g_rsp_checks
    a_rsp_wanted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i[p] |-> (want_q[rsp_i[p].tag[INDEX_W-1:0]] && !landed_q[rsp_i[p].tag[INDEX_W-1:0]]));
    a_rsp_one_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i[p] |-> rsp_i[p].last);
  end

  a_rsp_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&rsp_valid_i) |-> (rsp_i[0].tag != rsp_i[1].tag));

  a_push_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    page_push_i |-> !(want_q[page_index_i] && !landed_q[page_index_i]));

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_push_i |-> queue_ready);

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_valid_o && !req_ready_i) |=> (req_valid_o && $stable(
      req_o
  )));
`endif

endmodule
