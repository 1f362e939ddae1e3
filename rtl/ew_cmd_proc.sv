// =============================================================================
// ew_cmd_proc.sv
// Command processor: CSRs, rings, validation and completions
// =============================================================================

module ew_cmd_proc
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
    parameter type     rd_req_t = ew_rd_req_t,
    parameter type     rd_rsp_t = ew_rd_rsp_t,
    parameter type     cmd_t    = ew_cmd_t,
    parameter type     done_t   = ew_done_t,
    parameter type     rec_t    = ew_rec_t
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR port
    input  logic [11:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [11:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    // Descriptor reads
    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output rd_req_t       rd_req_o,
    input  logic    [1:0] rd_rsp_valid_i,
    input  rd_rsp_t [1:0] rd_rsp_i,

    // Commands to the scheduler
    output logic        cmd_valid_o,
    input  logic        cmd_ready_i,
    output cmd_t        cmd_o,
    output logic [15:0] part_default_o,
    output logic [31:0] starve_limit_o,
    output logic [15:0] starve_pages_o,

    // Completions
    input  logic        done_valid_i,
    output logic        done_ready_o,
    input  done_t       done_i,
    output logic        rec_valid_o,
    input  logic        rec_ready_i,
    output rec_t        rec_o,
    input  logic        rec_done_i,
    input  logic  [1:0] rec_resp_i,

    output logic irq_o,

    // Statistics events
    output logic                stat_busy_o,
    output logic                stat_accept_high_o,
    output logic [EW_CMD_W-1:0] stat_accept_slot_o,
    output logic                stat_retire_o,
    output logic                stat_retire_high_o,
    output logic [         7:0] stat_retire_status_o,
    output logic [        31:0] stat_retire_sat_o,
    output logic                stat_slot_free_o,
    output logic [EW_CMD_W-1:0] stat_free_slot_o,

    // Statistics snapshot, clear and read
    output logic        stat_snapshot_o,
    output logic        stat_clear_o,
    output logic [11:2] stat_addr_o,
    input  logic [31:0] stat_data_i
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                                enable;
  logic [          1:0][EW_ADDR_W-8:0] ring_base;
  logic [          1:0][         15:0] ring_head;
  logic [          1:0][         15:0] ring_tail;
  logic [          1:0]                ring_halted;
  logic [          1:0]                ring_advance;
  logic [          1:0]                ring_halt;
  logic [          1:0][          1:0] ring_halt_resp;
  logic                                cring_room;
  logic [EW_ADDR_W-1:0]                cring_addr;
  logic                                rec_sent;
  logic                                retire_high;
  logic                                retire_failed;
  logic [          7:0]                retire_status;
  logic [         31:0]                retire_sat;
  logic                                retire_cmd;
  logic [ EW_CMD_W-1:0]                retire_slot;
  logic                                busy;

  ew_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .enable_o        (enable),
      .ring_base_o     (ring_base),
      .ring_head_o     (ring_head),
      .ring_tail_o     (ring_tail),
      .ring_halted_o   (ring_halted),
      .ring_advance_i  (ring_advance),
      .ring_halt_i     (ring_halt),
      .ring_halt_resp_i(ring_halt_resp),
      .cring_room_o    (cring_room),
      .cring_addr_o    (cring_addr),
      .rec_sent_i      (rec_sent),
      .rec_done_i      (rec_done_i),
      .rec_resp_i      (rec_resp_i),
      .rec_failed_cmd_i(retire_failed),
      .rec_sat_i       (retire_sat),
      .busy_i          (busy),
      .part_default_o  (part_default_o),
      .starve_limit_o  (starve_limit_o),
      .starve_pages_o  (starve_pages_o),
      .irq_o           (irq_o),
      .stat_snapshot_o (stat_snapshot_o),
      .stat_clear_o    (stat_clear_o),
      .stat_addr_o     (stat_addr_o),
      .stat_data_i     (stat_data_i)
  );

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  logic [1:0]         queue_room;
  logic [1:0]         desc_valid;
  logic [1:0]         desc_ready;
  logic [1:0][1023:0] desc_raw;

  ew_cmd_fetch #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .ring_base_i     (ring_base),
      .ring_head_i     (ring_head),
      .ring_tail_i     (ring_tail),
      .ring_halted_i   (ring_halted),
      .ring_advance_o  (ring_advance),
      .ring_halt_o     (ring_halt),
      .ring_halt_resp_o(ring_halt_resp),
      .queue_room_i    (queue_room),
      .retire_i        (rec_done_i),
      .retire_high_i   (retire_high),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_rsp_valid_i  (rd_rsp_valid_i),
      .rd_rsp_i        (rd_rsp_i),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_raw_o      (desc_raw),
      .busy_o          (busy)
  );

  // ===========================================================================
  // Validation
  // ===========================================================================

  logic                    acc_valid;
  logic                    acc_high;
  logic                    acc_ok;
  logic     [        31:0] acc_detail;
  ew_desc_t                acc_desc;
  logic     [EW_CMD_W-1:0] acc_slot;

  ew_cmd_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_valid_i  (desc_valid),
      .desc_ready_o  (desc_ready),
      .desc_raw_i    (desc_raw),
      .part_default_i(part_default_o),
      .out_valid_o   (acc_valid),
      .out_high_o    (acc_high),
      .out_ok_o      (acc_ok),
      .out_detail_o  (acc_detail),
      .out_desc_o    (acc_desc)
  );

  // ===========================================================================
  // Class queues
  // ===========================================================================

  localparam int unsigned QCNT_W = $clog2(CFG.desc_queue + 1);

  logic [1:0]             q_push;
  logic [1:0]             q_in_ready;
  logic [1:0]             q_out_valid;
  logic [1:0]             q_out_ready;
  cmd_t [1:0]             q_out;
  cmd_t                   q_in;
  logic [1:0][QCNT_W-1:0] q_count;

  always_comb begin
    q_in      = '0;
    q_in.slot = acc_slot;
    q_in.high = acc_high;
    q_in.desc = acc_desc;
  end

  for (genvar c = 0; c < 2; c++) begin : g_queue
    assign q_push[c] = acc_valid && acc_ok && (acc_high == 1'(c));

    ew_fifo #(
        .T    (cmd_t),
        .DEPTH(CFG.desc_queue)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (q_push[c]),
        .in_ready_o (q_in_ready[c]),
        .in_i       (q_in),
        .out_valid_o(q_out_valid[c]),
        .out_ready_i(q_out_ready[c]),
        .out_o      (q_out[c]),
        .count_o    (q_count[c])
    );
  end

  assign queue_room     = q_in_ready;

  // A queued high command is offered ahead of the normal one, even while the
  // scheduler runs a normal command, because it takes high commands separately.
  assign cmd_valid_o    = |q_out_valid;
  assign cmd_o          = q_out_valid[1] ? q_out[1] : q_out[0];
  assign q_out_ready[1] = cmd_ready_i;
  assign q_out_ready[0] = cmd_ready_i && !q_out_valid[1];

  // ===========================================================================
  // Completions
  // ===========================================================================

  ew_cmd_cpl #(
      .CFG   (CFG),
      .done_t(done_t),
      .rec_t (rec_t)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acc_valid_i    (acc_valid),
      .acc_high_i     (acc_high),
      .acc_ok_i       (acc_ok),
      .acc_detail_i   (acc_detail),
      .acc_tag_i      (acc_desc.tag),
      .acc_slot_o     (acc_slot),
      .done_valid_i   (done_valid_i),
      .done_ready_o   (done_ready_o),
      .done_i         (done_i),
      .rec_valid_o    (rec_valid_o),
      .rec_ready_i    (rec_ready_i),
      .rec_o          (rec_o),
      .cring_room_i   (cring_room),
      .cring_addr_i   (cring_addr),
      .rec_sent_o     (rec_sent),
      .rec_done_i     (rec_done_i),
      .retire_high_o  (retire_high),
      .retire_failed_o(retire_failed),
      .retire_status_o(retire_status),
      .retire_sat_o   (retire_sat),
      .retire_cmd_o   (retire_cmd),
      .retire_slot_o  (retire_slot)
  );

  // ===========================================================================
  // Statistics events
  // ===========================================================================

  assign stat_busy_o          = busy;
  assign stat_accept_high_o   = acc_valid && acc_ok && acc_high;
  assign stat_accept_slot_o   = acc_slot;
  assign stat_retire_o        = rec_done_i;
  assign stat_retire_high_o   = retire_high;
  assign stat_retire_status_o = retire_status;
  assign stat_retire_sat_o    = retire_sat;
  assign stat_slot_free_o     = rec_done_i && retire_cmd;
  assign stat_free_slot_o     = retire_slot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (q_push & ~q_in_ready) == '0);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (q_count[0] <= QCNT_W'(CFG.desc_queue)) && (q_count[1] <= QCNT_W'(CFG.desc_queue)));
  a_cmd_high_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmd_valid_o && q_out_valid[1]) |-> cmd_o.high);
  a_done_ready_reset :
  assert property (@(posedge clk_i)
    !rst_ni |=> rst_ni || (!done_ready_o && !rec_valid_o && !cmd_valid_o && !rd_req_valid_o));
  a_done_flow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid_i && !done_ready_o) |=> done_valid_i);
`endif

endmodule
