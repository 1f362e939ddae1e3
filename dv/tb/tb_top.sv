// =============================================================================
// tb_top.sv
// Top-level testbench of the attention engine
// =============================================================================

module tb_top;

  import ew_pkg::*;
  import ew_tb_pkg::*;

  `include "ew_tb_preempt_tests.svh"
  `include "ew_tb_append_tests.svh"
  `include "ew_tb_meas_tests.svh"
  `include "ew_tb_rule_tests.svh"
  `include "ew_tb_closure_tests.svh"
  `include "ew_tb_num_tests.svh"
  `include "ew_tb_verif_tests.svh"
  `include "ew_tb_ver_tests.svh"
  `include "ew_tb_err_tests.svh"
  `include "ew_tb_race_tests.svh"
  `include "ew_tb_wbp_tests.svh"
  `include "ew_tb_state_tests.svh"
  `include "ew_tb_small_tests.svh"
  `include "ew_tb_cover_tests.svh"

  logic            clk;
  longint unsigned cycle;

  ew_tb_axil_if axil_if (.clk(clk));

  ew_tb_axi_if rd0_if (
      .clk  (clk),
      .rst_n(axil_if.rst_n)
  );

  ew_tb_axi_if rd1_if (
      .clk  (clk),
      .rst_n(axil_if.rst_n)
  );

  ew_tb_axi_if wr_if (
      .clk  (clk),
      .rst_n(axil_if.rst_n)
  );

  // ===========================================================================
  // Clock, cycle count and watchdog
  // ===========================================================================

  initial begin
    clk   = 1'b0;
    cycle = 0;
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign axil_if.cycle = cycle;
  assign rd0_if.cycle  = cycle;
  assign rd1_if.cycle  = cycle;
  assign wr_if.cycle   = cycle;

  longint unsigned watchdog;

  initial begin
    if (!$value$plusargs("TIMEOUT=%d", watchdog)) watchdog = 3_000_000;
  end

  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "watchdog: no result after %0d cycles", watchdog);
  end

  // ===========================================================================
  // Engine
  // ===========================================================================

  ew_top u_dut (
      .clk_i              (clk),
      .rst_ni             (axil_if.rst_n),
      .s_axil_awaddr_i    (axil_if.awaddr),
      .s_axil_awvalid_i   (axil_if.awvalid),
      .s_axil_awready_o   (axil_if.awready),
      .s_axil_wdata_i     (axil_if.wdata),
      .s_axil_wstrb_i     (axil_if.wstrb),
      .s_axil_wvalid_i    (axil_if.wvalid),
      .s_axil_wready_o    (axil_if.wready),
      .s_axil_bresp_o     (axil_if.bresp),
      .s_axil_bvalid_o    (axil_if.bvalid),
      .s_axil_bready_i    (axil_if.bready),
      .s_axil_araddr_i    (axil_if.araddr),
      .s_axil_arvalid_i   (axil_if.arvalid),
      .s_axil_arready_o   (axil_if.arready),
      .s_axil_rdata_o     (axil_if.rdata),
      .s_axil_rresp_o     (axil_if.rresp),
      .s_axil_rvalid_o    (axil_if.rvalid),
      .s_axil_rready_i    (axil_if.rready),
      .m_axi_rd0_arid_o   (rd0_if.arid),
      .m_axi_rd0_araddr_o (rd0_if.araddr),
      .m_axi_rd0_arlen_o  (rd0_if.arlen),
      .m_axi_rd0_arsize_o (rd0_if.arsize),
      .m_axi_rd0_arburst_o(rd0_if.arburst),
      .m_axi_rd0_arvalid_o(rd0_if.arvalid),
      .m_axi_rd0_arready_i(rd0_if.arready),
      .m_axi_rd0_rid_i    (rd0_if.rid),
      .m_axi_rd0_rdata_i  (rd0_if.rdata),
      .m_axi_rd0_rresp_i  (rd0_if.rresp),
      .m_axi_rd0_rlast_i  (rd0_if.rlast),
      .m_axi_rd0_rvalid_i (rd0_if.rvalid),
      .m_axi_rd0_rready_o (rd0_if.rready),
      .m_axi_rd1_arid_o   (rd1_if.arid),
      .m_axi_rd1_araddr_o (rd1_if.araddr),
      .m_axi_rd1_arlen_o  (rd1_if.arlen),
      .m_axi_rd1_arsize_o (rd1_if.arsize),
      .m_axi_rd1_arburst_o(rd1_if.arburst),
      .m_axi_rd1_arvalid_o(rd1_if.arvalid),
      .m_axi_rd1_arready_i(rd1_if.arready),
      .m_axi_rd1_rid_i    (rd1_if.rid),
      .m_axi_rd1_rdata_i  (rd1_if.rdata),
      .m_axi_rd1_rresp_i  (rd1_if.rresp),
      .m_axi_rd1_rlast_i  (rd1_if.rlast),
      .m_axi_rd1_rvalid_i (rd1_if.rvalid),
      .m_axi_rd1_rready_o (rd1_if.rready),
      .m_axi_wr_awid_o    (wr_if.awid),
      .m_axi_wr_awaddr_o  (wr_if.awaddr),
      .m_axi_wr_awlen_o   (wr_if.awlen),
      .m_axi_wr_awsize_o  (wr_if.awsize),
      .m_axi_wr_awburst_o (wr_if.awburst),
      .m_axi_wr_awvalid_o (wr_if.awvalid),
      .m_axi_wr_awready_i (wr_if.awready),
      .m_axi_wr_wdata_o   (wr_if.wdata),
      .m_axi_wr_wstrb_o   (wr_if.wstrb),
      .m_axi_wr_wlast_o   (wr_if.wlast),
      .m_axi_wr_wvalid_o  (wr_if.wvalid),
      .m_axi_wr_wready_i  (wr_if.wready),
      .m_axi_wr_bid_i     (wr_if.bid),
      .m_axi_wr_bresp_i   (wr_if.bresp),
      .m_axi_wr_bvalid_i  (wr_if.bvalid),
      .m_axi_wr_bready_o  (wr_if.bready),
      .irq_o              (axil_if.irq)
  );

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    ew_tb_env                env;
    ew_tb_cover_tests        tests;
    string                   name;
    int unsigned             seed;
    int unsigned             latency;
    bit               [31:0] build;

    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=name given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    stim_seed(seed);
    $display("test: %s seed %0d", name, seed);

    // Assertions are held off for three clock edges in reset. The first edge
    // meets the falling reset in the same time step, and an internal reset net
    // that starts low sees no falling edge, so flops may keep their random
    // state through that edge. Verilator still checks a |=> attempt whose
    // antecedent it sampled while assertions were off, so the state must be
    // clean for a whole edge before they are turned on.
    $assertoff;
    axil_if.rst_n = 1'b1;
    #1 axil_if.rst_n = 1'b0;
    fork
      begin
        repeat (3) @(posedge clk);
        @(negedge clk);
        $asserton;
      end
    join_none
    env   = new(axil_if, rd0_if, rd1_if, wr_if);
    tests = new(env);
    if ($value$plusargs("READ_LATENCY=%d", latency)) env.set_latency(latency, env.wr.latency);
    if ($value$plusargs("WRITE_LATENCY=%d", latency)) env.set_latency(env.rd[0].latency, latency);
    env.start();
    env.reset_dut(10);
    env.wait_cycles(4);
    env.csr.expect_reg(EW_CSR_ID, EW_ID_VALUE);
    env.csr.expect_reg(EW_CSR_VERSION, EW_VERSION_VALUE);

    // The model validates descriptors against the options the engine reports
    env.csr.read(EW_CSR_BUILD, build);
    env.build_reg = build;

    // +APPEND_MODEL runs the model with append whatever BUILD says, so the
    // append tests' model-side checks can run before the engine offers it
    tb_model_set_build(int'(build[0]), int'(build[1]) | $test$plusargs("APPEND_MODEL"),
                       int'(build[2]));
    $display("build: BUILD reads %h", build);

    tests.run(name);
    $display("TEST PASSED");
    $finish;
  end

  // ===========================================================================
  // Handshake trace
  // ===========================================================================

  longint unsigned trace_from;
  longint unsigned trace_to;

  initial begin
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = 0;
  end

  always @(posedge clk) begin
    if (cycle >= trace_from && cycle < trace_to) begin
      $display("trace %0d csr aw %b%b w %b%b b %b%b ar %b%b r %b%b wr aw %b%b %h w %b%b%b b %b%b",
               cycle, axil_if.awvalid, axil_if.awready, axil_if.wvalid, axil_if.wready,
               axil_if.bvalid, axil_if.bready, axil_if.arvalid, axil_if.arready, axil_if.rvalid,
               axil_if.rready, wr_if.awvalid, wr_if.awready, wr_if.awaddr, wr_if.wvalid,
               wr_if.wready, wr_if.wlast, wr_if.bvalid, wr_if.bready);
    end
  end

  // ===========================================================================
  // Port rules
  // ===========================================================================

  logic [2:0] since_reset_q;
  logic       engine_live;

  // The engine leaves reset through its synchronizer, a few cycles after rst_ni
  always @(posedge clk or negedge axil_if.rst_n) begin
    if (!axil_if.rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 3'(RESET_GRACE)) begin
      since_reset_q <= since_reset_q + 3'd1;
    end
  end

  assign engine_live = axil_if.rst_n && since_reset_q == 3'(RESET_GRACE);

  a_reset_quiet :
  assert property (@(posedge clk) !axil_if.rst_n |->
                   !rd0_if.arvalid && !rd0_if.rready && !rd1_if.arvalid && !rd1_if.rready &&
                   !wr_if.awvalid && !wr_if.wvalid && !wr_if.bready &&
                   !axil_if.awready && !axil_if.wready && !axil_if.arready &&
                   !axil_if.bvalid && !axil_if.rvalid)
  else $fatal(1, "a port is active during reset");

  a_ready_live :
  assert property (@(posedge clk) engine_live |-> rd1_if.rready && wr_if.bready)
  else $fatal(1, "RREADY of read port 1 or BREADY low outside reset");

  // Read port 0 lowers RREADY only for a first-key replay, four cycles each
  a_rd0_replay_window :
  assert property (@(posedge clk) disable iff (!engine_live) $fell(
      rd0_if.rready
  ) |-> !rd0_if.rready [* 4] ##1 rd0_if.rready)
  else $fatal(1, "RREADY of read port 0 low for other than four cycles");

  a_ar0_hold :
  assert property (@(posedge clk) disable iff (!axil_if.rst_n)
                   rd0_if.arvalid && !rd0_if.arready |=> rd0_if.arvalid &&
                   $stable(
      {rd0_if.arid, rd0_if.araddr, rd0_if.arlen, rd0_if.arsize, rd0_if.arburst}
  ))
  else $fatal(1, "rd0: AR changed before it was taken");

  a_ar1_hold :
  assert property (@(posedge clk) disable iff (!axil_if.rst_n)
                   rd1_if.arvalid && !rd1_if.arready |=> rd1_if.arvalid &&
                   $stable(
      {rd1_if.arid, rd1_if.araddr, rd1_if.arlen, rd1_if.arsize, rd1_if.arburst}
  ))
  else $fatal(1, "rd1: AR changed before it was taken");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!axil_if.rst_n)
                   wr_if.awvalid && !wr_if.awready |=> wr_if.awvalid &&
                   $stable(
      {wr_if.awid, wr_if.awaddr, wr_if.awlen, wr_if.awsize, wr_if.awburst}
  ))
  else $fatal(1, "wr: AW changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!axil_if.rst_n)
                   wr_if.wvalid && !wr_if.wready |=> wr_if.wvalid &&
                   $stable(
      {wr_if.wdata, wr_if.wstrb, wr_if.wlast}
  ))
  else $fatal(1, "wr: W changed before it was taken");

  a_csr_b_hold :
  assert property (@(posedge clk) disable iff (!axil_if.rst_n)
                   axil_if.bvalid && !axil_if.bready |=> axil_if.bvalid &&
                   $stable(
      axil_if.bresp
  ))
  else $fatal(1, "csr: B changed before it was taken");

  a_csr_r_hold :
  assert property (@(posedge clk) disable iff (!axil_if.rst_n)
                   axil_if.rvalid && !axil_if.rready |=> axil_if.rvalid &&
                   $stable(
      {axil_if.rdata, axil_if.rresp}
  ))
  else $fatal(1, "csr: R changed before it was taken");

endmodule
