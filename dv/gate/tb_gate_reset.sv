// =============================================================================
// tb_gate_reset.sv
// Reset from unknown state of the control unit netlists
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_reset;

  localparam int HalfPeriod = 5;
  localparam int RunCycles = 4;
  localparam int ResetCycles = 8;
  localparam int IdleCycles = 32;

  // Payloads are driven unknown, and each netlist takes only the bits its
  // port holds. Readies from outside are unknown in reset.
  localparam int PayloadWidth = 8192;

  logic                    clk;
  logic                    rst_n;
  logic                    in_reset;
  logic                    ready;
  logic [PayloadWidth-1:0] payload;
  int                      errors;
  int                      checks;
  int                      cycle;

  assign payload = 'x;
  assign ready   = in_reset ? 1'bx : 1'b1;

  // ===========================================================================
  // Command processor
  // ===========================================================================

  wire       axil_awready;
  wire       axil_wready;
  wire       axil_bvalid;
  wire       axil_arready;
  wire       axil_rvalid;
  wire       rd_req_valid;
  wire       cmd_valid;
  wire       done_ready;
  wire       rec_valid;
  wire       irq;
  wire [4:0] cmd_proc_stat;

  ew_cmd_proc u_cmd_proc (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axil_awaddr_i     (payload[11:0]),
      .s_axil_awvalid_i    (1'b0),
      .s_axil_awready_o    (axil_awready),
      .s_axil_wdata_i      (payload[31:0]),
      .s_axil_wstrb_i      (payload[3:0]),
      .s_axil_wvalid_i     (1'b0),
      .s_axil_wready_o     (axil_wready),
      .s_axil_bresp_o      (),
      .s_axil_bvalid_o     (axil_bvalid),
      .s_axil_bready_i     (ready),
      .s_axil_araddr_i     (payload[11:0]),
      .s_axil_arvalid_i    (1'b0),
      .s_axil_arready_o    (axil_arready),
      .s_axil_rdata_o      (),
      .s_axil_rresp_o      (),
      .s_axil_rvalid_o     (axil_rvalid),
      .s_axil_rready_i     (ready),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_ready_i      (ready),
      .rd_req_o            (),
      .rd_rsp_valid_i      (2'b00),
      .rd_rsp_i            (payload),
      .cmd_valid_o         (cmd_valid),
      .cmd_ready_i         (ready),
      .cmd_o               (),
      .part_default_o      (),
      .starve_limit_o      (),
      .starve_pages_o      (),
      .done_valid_i        (1'b0),
      .done_ready_o        (done_ready),
      .done_i              (payload),
      .rec_valid_o         (rec_valid),
      .rec_ready_i         (ready),
      .rec_o               (),
      .rec_done_i          (1'b0),
      .rec_resp_i          (payload[1:0]),
      .irq_o               (irq),
      .stat_busy_o         (cmd_proc_stat[0]),
      .stat_accept_high_o  (),
      .stat_accept_slot_o  (),
      .stat_retire_o       (cmd_proc_stat[1]),
      .stat_retire_high_o  (),
      .stat_retire_status_o(),
      .stat_retire_sat_o   (),
      .stat_slot_free_o    (cmd_proc_stat[2]),
      .stat_free_slot_o    (),
      .stat_snapshot_o     (cmd_proc_stat[3]),
      .stat_clear_o        (cmd_proc_stat[4]),
      .stat_addr_o         (),
      .stat_data_i         (payload[31:0])
  );

  // ===========================================================================
  // KV fetch engine
  // ===========================================================================

  wire       job_ready;
  wire       hoist_ready;
  wire [4:0] cl_req_ready;
  wire [9:0] cl_rsp_valid;
  wire [1:0] arvalid;
  wire [1:0] rready;
  wire [1:0] stage_wr_valid;
  wire [1:0] stage_done_valid;
  wire       stage_page_valid;
  wire [3:0] abort;

  ew_kv_fetch u_kv_fetch (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_valid_i       (1'b0),
      .job_ready_o       (job_ready),
      .job_i             (payload),
      .cut_i             ('0),
      .hoist_valid_i     (1'b0),
      .hoist_ready_o     (hoist_ready),
      .hoist_i           (payload),
      .cl_req_valid_i    (5'b0),
      .cl_req_ready_o    (cl_req_ready),
      .cl_req_i          (payload),
      .cl_rsp_valid_o    (cl_rsp_valid),
      .cl_rsp_o          (),
      .arid_o            (),
      .araddr_o          (),
      .arlen_o           (),
      .arsize_o          (),
      .arburst_o         (),
      .arvalid_o         (arvalid),
      .arready_i         ({2{ready}}),
      .rid_i             (payload),
      .rdata_i           (payload),
      .rresp_i           (payload[3:0]),
      .rlast_i           (payload[1:0]),
      .rvalid_i          (2'b00),
      .rready_o          (rready),
      .stage_wr_valid_o  (stage_wr_valid),
      .stage_wr_o        (),
      .stage_done_valid_o(stage_done_valid),
      .stage_done_o      (),
      .stage_page_valid_o(stage_page_valid),
      .stage_page_ready_i(ready),
      .stage_page_o      (),
      .stage_free_valid_i(2'b00),
      .stage_free_units_i(payload[11:0]),
      .abort_o           (abort),
      .drop_i            (4'b0),
      .drop_pass_i       (payload[11:0]),
      .drop_resp_i       (payload[7:0]),
      .stat_ar_page_o    (),
      .stat_ar_key_o     (),
      .stat_ar_cmd_o     (),
      .stat_trk_stall_o  (),
      .stat_stage_stall_o()
  );

  // ===========================================================================
  // Write path
  // ===========================================================================

  wire wr_ready;
  wire app_ready;
  wire rec_ready;
  wire rec_done;
  wire done_valid;
  wire awvalid;
  wire wvalid;
  wire bready;

  ew_write_path u_write_path (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .wr_valid_i       (1'b0),
      .wr_ready_o       (wr_ready),
      .wr_i             (payload),
      .app_start_valid_i(1'b0),
      .app_start_cmd_i  (payload[1:0]),
      .app_valid_i      (1'b0),
      .app_ready_o      (app_ready),
      .app_i            (payload),
      .rec_valid_i      (1'b0),
      .rec_ready_o      (rec_ready),
      .rec_i            (payload),
      .rec_done_o       (rec_done),
      .rec_resp_o       (),
      .done_valid_o     (done_valid),
      .done_ready_i     (ready),
      .done_o           (),
      .awid_o           (),
      .awaddr_o         (),
      .awlen_o          (),
      .awsize_o         (),
      .awburst_o        (),
      .awvalid_o        (awvalid),
      .awready_i        (ready),
      .wdata_o          (),
      .wstrb_o          (),
      .wlast_o          (),
      .wvalid_o         (wvalid),
      .wready_i         (ready),
      .bid_i            (payload[5:0]),
      .bresp_i          (payload[1:0]),
      .bvalid_i         (1'b0),
      .bready_o         (bready)
  );

  // ===========================================================================
  // Output groups
  // ===========================================================================

  // AXI valids, the interrupt and the valids between units are low in reset
  // and stay low with no request. AXI readies are low in reset and known
  // after it. A ready between units may look at its payload, which is not
  // reset, so those and the abort lines are checked in reset only.
  wire [ 6:0] axi_valid = {axil_bvalid, axil_rvalid, arvalid, awvalid, wvalid};
  wire [ 5:0] axi_ready = {axil_awready, axil_wready, axil_arready, rready, bready};
  wire [22:0] unit_valid = {
    rd_req_valid,
    cmd_valid,
    rec_valid,
    cl_rsp_valid,
    stage_wr_valid,
    stage_done_valid,
    stage_page_valid,
    rec_done,
    done_valid,
    cmd_proc_stat
  };
  wire [14:0] unit_known = {done_ready, job_ready, hoist_ready, cl_req_ready, wr_ready, app_ready,
                            rec_ready, abort};

  task automatic check_low(input string name, input logic [63:0] value, input int width);
    checks++;
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0) begin
        errors++;
        $display("cycle %0d: %s bit %0d is %b, expected 0 (%s)", cycle, name, i, value[i],
                 in_reset ? "in reset" : "after reset");
      end
    end
  endtask

  task automatic check_known(input string name, input logic [63:0] value, input int width);
    checks++;
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        errors++;
        $display("cycle %0d: %s bit %0d is %b (%s)", cycle, name, i, value[i],
                 in_reset ? "in reset" : "after reset");
      end
    end
  endtask

  task automatic check_outputs;
    check_low("AXI valid", axi_valid, $bits(axi_valid));
    check_low("interrupt", irq, 1);
    check_low("unit valid", unit_valid, $bits(unit_valid));
    if (in_reset) begin
      check_low("AXI ready", axi_ready, $bits(axi_ready));
      check_known("unit ready", unit_known, $bits(unit_known));
    end else begin
      check_known("AXI ready", axi_ready, $bits(axi_ready));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The netlists start from unknown state and run a few cycles before reset.
  // Reset is asserted between edges, as the synchronizer asserts it, and is
  // checked at once and after every edge. It is released between edges too.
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
    #1 check_outputs();
    repeat (ResetCycles) begin
      @(posedge clk);
      #1 check_outputs();
    end

    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    repeat (IdleCycles) begin
      @(posedge clk);
      #1 check_outputs();
    end

    if (errors == 0) $display("gate reset: pass, %0d checks", checks);
    else $display("gate reset: FAIL, %0d unknown or wrong output bits in %0d checks", errors, checks);
    $finish;
  end

endmodule
