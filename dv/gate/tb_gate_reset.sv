// =============================================================================
// tb_gate_reset.sv
// Reset from unknown state of the gate-level top
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_reset;

  localparam int HalfPeriod = 5;
  localparam int RunCycles = 4;
  localparam int ResetCycles = 8;
  localparam int IdleCycles = 32;
  localparam int CheckWidth = 64;

  logic         clk;
  logic         rst_n;
  logic         in_reset;
  logic         ready;
  logic [511:0] payload;
  int           errors;
  int           checks;
  int           cycle;

  // Payloads are unknown throughout. Readies from outside are unknown in reset.
  assign payload = 'x;
  assign ready   = in_reset ? 1'bx : 1'b1;

  // ===========================================================================
  // Engine
  // ===========================================================================

  wire       axil_awready;
  wire       axil_wready;
  wire       axil_bvalid;
  wire       axil_arready;
  wire       axil_rvalid;
  wire [1:0] arvalid;
  wire [1:0] rready;
  wire       awvalid;
  wire       wvalid;
  wire       bready;
  wire       irq;

  ew_top u_top (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axil_awaddr_i    (payload[11:0]),
      .s_axil_awvalid_i   (1'b0),
      .s_axil_awready_o   (axil_awready),
      .s_axil_wdata_i     (payload[31:0]),
      .s_axil_wstrb_i     (payload[3:0]),
      .s_axil_wvalid_i    (1'b0),
      .s_axil_wready_o    (axil_wready),
      .s_axil_bresp_o     (),
      .s_axil_bvalid_o    (axil_bvalid),
      .s_axil_bready_i    (ready),
      .s_axil_araddr_i    (payload[11:0]),
      .s_axil_arvalid_i   (1'b0),
      .s_axil_arready_o   (axil_arready),
      .s_axil_rdata_o     (),
      .s_axil_rresp_o     (),
      .s_axil_rvalid_o    (axil_rvalid),
      .s_axil_rready_i    (ready),
      .m_axi_rd0_arid_o   (),
      .m_axi_rd0_araddr_o (),
      .m_axi_rd0_arlen_o  (),
      .m_axi_rd0_arsize_o (),
      .m_axi_rd0_arburst_o(),
      .m_axi_rd0_arvalid_o(arvalid[0]),
      .m_axi_rd0_arready_i(ready),
      .m_axi_rd0_rid_i    (payload[5:0]),
      .m_axi_rd0_rdata_i  (payload),
      .m_axi_rd0_rresp_i  (payload[1:0]),
      .m_axi_rd0_rlast_i  (payload[0]),
      .m_axi_rd0_rvalid_i (1'b0),
      .m_axi_rd0_rready_o (rready[0]),
      .m_axi_rd1_arid_o   (),
      .m_axi_rd1_araddr_o (),
      .m_axi_rd1_arlen_o  (),
      .m_axi_rd1_arsize_o (),
      .m_axi_rd1_arburst_o(),
      .m_axi_rd1_arvalid_o(arvalid[1]),
      .m_axi_rd1_arready_i(ready),
      .m_axi_rd1_rid_i    (payload[5:0]),
      .m_axi_rd1_rdata_i  (payload),
      .m_axi_rd1_rresp_i  (payload[1:0]),
      .m_axi_rd1_rlast_i  (payload[0]),
      .m_axi_rd1_rvalid_i (1'b0),
      .m_axi_rd1_rready_o (rready[1]),
      .m_axi_wr_awid_o    (),
      .m_axi_wr_awaddr_o  (),
      .m_axi_wr_awlen_o   (),
      .m_axi_wr_awsize_o  (),
      .m_axi_wr_awburst_o (),
      .m_axi_wr_awvalid_o (awvalid),
      .m_axi_wr_awready_i (ready),
      .m_axi_wr_wdata_o   (),
      .m_axi_wr_wstrb_o   (),
      .m_axi_wr_wlast_o   (),
      .m_axi_wr_wvalid_o  (wvalid),
      .m_axi_wr_wready_i  (ready),
      .m_axi_wr_bid_i     (payload[5:0]),
      .m_axi_wr_bresp_i   (payload[1:0]),
      .m_axi_wr_bvalid_i  (1'b0),
      .m_axi_wr_bready_o  (bready),
      .irq_o              (irq)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check_bits(input string name, input logic [CheckWidth-1:0] value, input int width,
                            input bit low);
    checks++;
    for (int i = 0; i < width; i++) begin
      if (low ? value[i] !== 1'b0 : value[i] !== 1'b0 && value[i] !== 1'b1) begin
        errors++;
        $display("cycle %0d: %s bit %0d is %b, expected %s (%s)", cycle, name, i, value[i],
                 low ? "0" : "known", in_reset ? "in reset" : "after reset");
      end
    end
  endtask

  // A valid or strobe is low in reset and stays low with no request
  `define LOW(sig) check_bits(`"sig`", u_top.sig, $bits(u_top.sig), 1'b1)
  // A ready between units is known in reset and after it
  `define KNOWN(sig) check_bits(`"sig`", u_top.sig, $bits(u_top.sig), 1'b0)
  // A ready formed from its sender's unreset payload must be known only while
  // its valid is not low, because a stream puts no condition on it before
  `define KNOWN_WITH(sig, valid) \
    check_bits(`"sig`", u_top.valid !== 1'b0 ? u_top.sig : 1'b0, $bits(u_top.sig), 1'b0)
  // A statistics flag held in a payload register counts only with its handshake
  `define LOW_WITH(sig, qualifier) \
    check_bits(`"sig`", u_top.qualifier & u_top.sig, $bits(u_top.sig), 1'b1)

  task automatic check_ports;
    check_bits("AXI valid", {axil_bvalid, axil_rvalid, arvalid, awvalid, wvalid}, 7, 1'b1);
    check_bits("interrupt", irq, 1, 1'b1);
    check_bits("AXI ready", {axil_awready, axil_wready, axil_arready, rready, bready}, 6, in_reset);
  endtask

  task automatic check_units;
    `LOW(cl_req_valid);
    `LOW(cl_rsp_valid);
    `LOW(cmd_valid);
    `LOW(pass_valid);
    `LOW(hoist_valid);
    `LOW(susp_save_valid);
    `LOW(susp_rowst_valid);
    `LOW(restore_req_valid);
    `LOW(restore_valid);
    `LOW(restore_rowst_valid);
    `LOW(sched_job_valid);
    `LOW(walk_job_valid);
    `LOW(stage_wr_valid);
    `LOW(stage_done_valid);
    `LOW(stage_page_valid);
    `LOW(stage_free_valid);
    `LOW(key_valid);
    `LOW(val_valid);
    `LOW(score_valid);
    `LOW(prob_valid);
    `LOW(rowst_valid);
    `LOW(drain_valid);
    `LOW(q_valid);
    `LOW(wr_valid);
    `LOW(done_valid);
    `LOW(rec_valid);
    `LOW(rec_done);
    `LOW(app_start_valid);
    `LOW(app_claim_valid);
    `LOW(app_wr_valid);
    `LOW(app_ready_valid);
    `LOW(app_req_valid);

    `KNOWN(cl_req_ready);
    `KNOWN(cmd_ready);
    `KNOWN(pass_ready);
    `KNOWN(hoist_ready);
    `KNOWN(susp_save_ready);
    `KNOWN(susp_rowst_ready);
    `KNOWN(restore_req_ready);
    `KNOWN(restore_ready);
    `KNOWN(sched_job_ready);
    `KNOWN(walk_job_ready);
    `KNOWN(stage_page_ready);
    `KNOWN(key_ready);
    `KNOWN(val_ready);
    `KNOWN(score_ready);
    `KNOWN(prob_ready);
    `KNOWN_WITH(rowst_ready, rowst_valid);
    `KNOWN_WITH(drain_ready, drain_valid);
    `KNOWN_WITH(wr_ready, wr_valid);
    `KNOWN(done_ready);
    `KNOWN(rec_ready);
    `KNOWN(app_req_ready);

    // Abort, cut and completion strobes
    `LOW(abort_walk);
    `LOW(abort_fetch);
    `LOW(abort_scale);
    `LOW(abort_app);
    `LOW(abort_query);
    `LOW(abort_write);
    `LOW(drop);
    `LOW(walk_abort);
    `LOW(susp_req);
    `LOW(cut_clear);
    `LOW(marker_done);
    `LOW(marker_fail);
    `LOW(page_done);
    `LOW(save_done);
    `LOW(q_release);

    // Statistics strobes
    `LOW(stat_preempt);
    `LOW(stat_resume);
    `LOW(stat_busy);
    `LOW(stat_accept_high);
    `LOW(stat_retire);
    `LOW(stat_slot_free);
    `LOW(stat_snapshot);
    `LOW(stat_clear);
    `LOW_WITH(stat_ar_page, ar_handshake);
    `LOW_WITH(stat_ar_key, ar_handshake);
    `LOW(stat_trk_stall);
    `LOW(stat_stage_stall);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The engine starts from unknown state and runs a few cycles before reset.
  // Reset is asserted and released between edges and checked at once and
  // after every edge. The synchronizer holds the units in reset for two more
  // edges after the release.
  initial begin
    clk      = 1'b0;
    rst_n    = 1'b1;
    in_reset = 1'b0;
    errors   = 0;
    checks   = 0;
    cycle    = 0;
    repeat (RunCycles) @(posedge clk);

    @(negedge clk);
    rst_n    = 1'b0;
    in_reset = 1'b1;
    #1 check_ports();
    check_units();
    repeat (ResetCycles) begin
      @(posedge clk);
      #1 check_ports();
      check_units();
    end

    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    repeat (IdleCycles) begin
      @(posedge clk);
      #1 check_ports();
      check_units();
    end

    if (errors == 0) $display("gate reset: pass, %0d checks", checks);
    else $display("gate reset: FAIL, %0d unknown or wrong bits in %0d checks", errors, checks);
    $finish;
  end

endmodule
