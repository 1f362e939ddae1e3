// =============================================================================
// tb_kv_fetch.sv
// KV fetch engine unit testbench
// =============================================================================

`ifndef TB_CFG
`define TB_CFG EW_CFG_DEFAULT
`endif

module tb_kv_fetch;

  import ew_pkg::*;
  import tb_kv_pkg::*;

  localparam ew_cfg_t CFG = `TB_CFG;
  localparam int unsigned RING = CFG.stage_bytes / 256;
  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned CLIENT_OUT = 4;

  // ===========================================================================
  // Clock, reset and run settings
  // ===========================================================================

  logic        clk;
  logic        rst_n;
  longint      cycle;

  string       test_name;
  int unsigned seed;
  int unsigned n_jobs;
  int unsigned max_cycles;
  int unsigned gap_pct;
  int unsigned err_job_pct;
  int unsigned client_pct;
  int unsigned rec_ready_pct;
  int unsigned free_delay_max;
  int          dcode_fixed;
  int unsigned cmd_jobs_max;
  bit          strict_order;
  bit          reset_mid;
  bit          preempt;
  int unsigned episodes;
  int unsigned app_pct;
  int unsigned drop_permille;
  int unsigned passes_fixed;
  bit          serial_cmds;
  bit          pass_err;
  bit          queued_drop;
  bit          chain;
  longint      reset_at;
  longint      reset_release;

  initial begin
    cut         = '0;
    hoist_valid = 1'b0;
    hoist       = '0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "main";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    n_jobs         = 200;
    gap_pct        = 0;
    err_job_pct    = 0;
    client_pct     = 0;
    rec_ready_pct  = 100;
    free_delay_max = 2;
    dcode_fixed    = 1;
    cmd_jobs_max   = 0;
    strict_order   = 1'b1;
    reset_mid      = 1'b0;
    preempt        = 1'b0;
    episodes       = 0;
    app_pct        = 0;
    drop_permille  = 0;
    passes_fixed   = 0;
    serial_cmds    = 1'b0;
    pass_err       = 1'b0;
    queued_drop    = 1'b0;
    chain          = 1'b0;
    max_cycles     = 1000000;
    case (test_name)
      "main": begin
        lat_min = 200;
        lat_max = 200;
      end
      "random", "error", "reset", "skip", "drop": begin
        lat_min        = 1;
        lat_max        = 60;
        ar_ready_pct   = 70;
        r_valid_pct    = 80;
        n_jobs         = 400;
        gap_pct        = 30;
        err_job_pct    = 8;
        client_pct     = 30;
        rec_ready_pct  = 70;
        free_delay_max = 40;
        dcode_fixed    = -1;
        cmd_jobs_max   = 12;
        strict_order   = 1'b0;
        if (test_name == "error") begin
          err_permille = 10;
          err_salt     = seed;
        end
        if (test_name == "reset") begin
          err_permille = 20;
          err_salt     = seed;
          reset_mid    = 1'b1;
          n_jobs       = 300;
        end
        // Aborts from the other units, of a whole command or from a pass on,
        // among failing page bursts. Commands run several passes.
        if (test_name == "drop") begin
          err_permille  = 4;
          err_salt      = seed;
          err_job_pct   = 0;
          drop_permille = 15;
          cmd_jobs_max  = 16;
        end
        // Pages with appended rows, whose bursts within them are not read
        if (test_name == "skip") begin
          err_permille = 10;
          err_salt     = seed;
          app_pct      = 50;
        end
      end
      // Commands of two passes and four pages, one at a time. Every command
      // has one failing key burst, on the first page of its second pass or
      // on its second page, while the value block of the page before it is
      // still being read.
      "pass_err": begin
        lat_min      = 200;
        lat_max      = 200;
        n_jobs       = 24;
        cmd_jobs_max = 0;
        passes_fixed = 2;
        serial_cmds  = 1'b1;
        pass_err     = 1'b1;
        strict_order = 1'b0;
      end
      // Commands one at a time, every second one aborted by another unit
      // after its acceptance and before its first job is presented
      "queued": begin
        lat_min      = 1;
        lat_max      = 60;
        ar_ready_pct = 70;
        r_valid_pct  = 80;
        n_jobs       = 28;
        cmd_jobs_max = 0;
        passes_fixed = 2;
        serial_cmds  = 1'b1;
        queued_drop  = 1'b1;
        strict_order = 1'b0;
        dcode_fixed  = -1;
      end
      // Suspend cuts with reads outstanding, then a high command whose first
      // key burst is read ahead. In hoist_chain two high commands follow each
      // other with no cut, the first one's read-ahead burst fails, and the
      // second one's request waits for the buffer, so it is taken in the cycle
      // of the first one's abort.
      "preempt", "preempt_rand", "preempt_skip", "replay", "hoist_chain": begin
        preempt      = 1'b1;
        chain        = (test_name == "hoist_chain");
        episodes     = chain ? 12 : 24;
        strict_order = 1'b0;
        n_jobs     = 1000000;
        held_limit = CFG.trk_entries;
        if (test_name == "preempt_skip") app_pct = 50;
        // Client reads keep port 0 busy around every replay
        if (test_name == "replay") client_pct = 60;
        if (test_name == "preempt_rand" || test_name == "preempt_skip") begin
          lat_min        = 1;
          lat_max        = 60;
          ar_ready_pct   = 70;
          r_valid_pct    = 80;
          client_pct     = 30;
          rec_ready_pct  = 70;
          free_delay_max = 40;
        end else begin
          lat_min = 200;
          lat_max = 200;
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("test %s seed %0d trk_entries %0d trk_normal %0d ring %0d units", test_name, seed,
             CFG.trk_entries, CFG.trk_normal, RING);
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                           job_valid;
  logic                                           job_ready;
  ew_job_t                                        job;
  logic           [EW_CLIENTS-1:0]                cl_req_valid;
  logic           [EW_CLIENTS-1:0]                cl_req_ready;
  ew_rd_req_t     [EW_CLIENTS-1:0]                cl_req;
  logic           [EW_CLIENTS-1:0][          1:0] cl_rsp_valid;
  ew_rd_rsp_t     [           1:0]                cl_rsp;
  logic           [           1:0][  EW_ID_W-1:0] arid;
  logic           [           1:0][EW_ADDR_W-1:0] araddr;
  logic           [           1:0][          7:0] arlen;
  logic           [           1:0][          2:0] arsize;
  logic           [           1:0][          1:0] arburst;
  logic           [           1:0]                arvalid;
  logic           [           1:0]                arready;
  logic           [           1:0][  EW_ID_W-1:0] rid;
  logic           [           1:0][EW_DATA_W-1:0] rdata;
  logic           [           1:0][          1:0] rresp;
  logic           [           1:0]                rlast;
  logic           [           1:0]                rvalid;
  logic           [           1:0]                rready;
  logic           [           1:0]                stage_wr_valid;
  ew_stage_wr_t   [           1:0]                stage_wr;
  logic           [           1:0]                stage_done_valid;
  ew_stage_done_t [           1:0]                stage_done;
  logic                                           stage_page_valid;
  logic                                           stage_page_ready;
  ew_stage_page_t                                 stage_page;
  logic           [           1:0]                stage_free_valid;
  logic           [           1:0][          5:0] stage_free_units;
  logic           [     SLOTS-1:0]                abort;
  logic           [     SLOTS-1:0]                accept;
  logic           [     SLOTS-1:0]                drop;
  logic           [     SLOTS-1:0][EW_PASS_W-1:0] drop_pass;
  logic           [     SLOTS-1:0][          1:0] drop_resp;
  ew_cut_t                                        cut;
  logic                                           hoist_valid;
  logic                                           hoist_ready;
  ew_hoist_t                                      hoist;
  int unsigned                                    mem_outstanding  [2];
  longint                                         mem_beats        [2];

  ew_kv_fetch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .cut_i             (cut),
      .accept_i          (accept),
      .hoist_valid_i     (hoist_valid),
      .hoist_ready_o     (hoist_ready),
      .hoist_i           (hoist),
      .cl_req_valid_i    (cl_req_valid),
      .cl_req_ready_o    (cl_req_ready),
      .cl_req_i          (cl_req),
      .cl_rsp_valid_o    (cl_rsp_valid),
      .cl_rsp_o          (cl_rsp),
      .arid_o            (arid),
      .araddr_o          (araddr),
      .arlen_o           (arlen),
      .arsize_o          (arsize),
      .arburst_o         (arburst),
      .arvalid_o         (arvalid),
      .arready_i         (arready),
      .rid_i             (rid),
      .rdata_i           (rdata),
      .rresp_i           (rresp),
      .rlast_i           (rlast),
      .rvalid_i          (rvalid),
      .rready_o          (rready),
      .stage_wr_valid_o  (stage_wr_valid),
      .stage_wr_o        (stage_wr),
      .stage_done_valid_o(stage_done_valid),
      .stage_done_o      (stage_done),
      .stage_page_valid_o(stage_page_valid),
      .stage_page_ready_i(stage_page_ready),
      .stage_page_o      (stage_page),
      .stage_free_valid_i(stage_free_valid),
      .stage_free_units_i(stage_free_units),
      .abort_o           (abort),
      .drop_i            (drop),
      .drop_pass_i       (drop_pass),
      .drop_resp_i       (drop_resp)
  );

  for (genvar p = 0; p < 2; p++) begin : g_mem
    tb_axi_mem #(
        .PORT   (p),
        .ENTRIES(CFG.trk_entries),
        .NORMAL (CFG.trk_normal)
    ) u_mem (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .cycle_i      (cycle),
        .arid_i       (arid[p]),
        .araddr_i     (araddr[p]),
        .arlen_i      (arlen[p]),
        .arsize_i     (arsize[p]),
        .arburst_i    (arburst[p]),
        .arvalid_i    (arvalid[p]),
        .arready_o    (arready[p]),
        .rid_o        (rid[p]),
        .rdata_o      (rdata[p]),
        .rresp_o      (rresp[p]),
        .rlast_o      (rlast[p]),
        .rvalid_o     (rvalid[p]),
        .rready_i     (rready[p]),
        .outstanding_o(mem_outstanding[p]),
        .beats_o      (mem_beats[p])
    );
  end

  function automatic void fail(input string msg);
    $display("[%0d] FAIL: %s", cycle, msg);
    $fatal(1, "check failed");
  endfunction

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  typedef struct {
    ew_job_t     job;
    int          cmd_seq;
    longint      taken;
    int unsigned unit_count;   // units of each block if issued
    logic [47:0] kaddr;
    logic [47:0] vaddr;
    bit          recorded;
    bit          issued;       // record carried units
    int          sides_freed;
    bit          complete;
    bit          stale;        // after the cut page, or the marker
    int          k_unit;
    int          v_unit;
  } tjob_t;

  typedef struct {
    int     slot;
    int     first_job;
    int     n_jobs;
    longint abort_cycle;
    bit     seen_aborted;
    longint      drop_cycle;  // abort from another unit, for passes from drop_pass on
    int          drop_pass;
    logic [1:0]  drop_resp;
    int          passes;
    int          dcode;
    bit          fp8;
    int          shift;
    logic [47:0] kbase;
    logic [47:0] vbase;
    bit          high;
  } tcmd_t;

  typedef struct {
    int          job_idx;
    int unsigned unit;
    int unsigned unit_count;
  } tblk_t;

  typedef struct {
    longint     cycle;
    int         slot;
    logic [3:0] resps;    // response codes of error dones in that cycle
    bit         matched;
    longint     pos;      // failing page in job order, pass then page
  } tabort_t;

  tjob_t           jobs                  [    $];
  tcmd_t           cmds                  [    $];
  tblk_t           blocks                [    2] [   $];
  tabort_t         aborts                [    $];
  int              slot_cmd              [SLOTS];

  // Landed beats and dones per staging unit, since the unit was last freed
  int              w_count               [    2] [RING] [4];
  longint          w_cycle               [    2] [RING] [4];
  logic    [511:0] w_data                [    2] [RING] [4];
  int              d_count               [    2] [RING];
  longint          d_cycle               [    2] [RING];
  logic    [  1:0] d_resp                [    2] [RING];
  bit              d_stale               [    2] [RING];

  // The fetch engine counts a free two cycles after the testbench pops the
  // block, so the next job is still short of units for it two cycles later
  localparam int FREE_LAG = 2;

  // First AR of each block per port, for the order checks
  longint          first_ar              [int]   [   2] [2];

  // Value blocks sent ahead of the next page's key block while that job
  // waited for staging units, by job
  int              v_waiting             [    $];
  bit              v_early_ok            [int];
  int              short_job;
  longint          short_last;

  int              rec_idx;
  int              k_head;
  int              v_head;
  longint          beats_window          [    2];
  longint          window_start;
  longint          window_end;
  longint          first_ar_latency;
  int              epoch_jobs;
  int              total_jobs_done;
  bit              reset_done;
  int              n_stale;
  int              n_rec_aborted;
  int              n_rec_dropped;
  int              n_drop_before;
  int              n_drops;
  int              n_err_done;
  int              n_skipped;
  longint          first_cl_after_reset;
  longint          first_job_after_reset;

  // ===========================================================================
  // Reset and cycle count
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Mid-traffic reset, released at a clock edge's far side
  initial begin
    reset_done = 1'b0;
    #1;
    reset_at = 0;
    wait (cycle > 10);
    if (reset_mid) begin
      reset_at = 3000 + $urandom_range(3000);
      wait (cycle == reset_at);
      @(negedge clk);
      #2 rst_n = 1'b0;
      $display("[%0d] reset asserted with %0d + %0d bursts outstanding", cycle, mem_outstanding[0],
               mem_outstanding[1]);
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      reset_release = cycle;
      reset_done = 1'b1;
    end
  end

  // ===========================================================================
  // Outputs in reset
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (arvalid != '0 || rready != '0 || stage_wr_valid != '0 || stage_done_valid != '0 ||
          stage_page_valid || job_ready || cl_req_ready != '0 || cl_rsp_valid != '0 ||
          abort != '0) begin
        fail("valid or ready output high in reset");
      end
    end
  end

  // ===========================================================================
  // Job driver
  // ===========================================================================

  int          drv_idx;
  int          drv_cmd_left;
  int          drv_dcode;
  bit          drv_fp8;
  int          fp8_records;
  int          drv_shift;
  logic [47:0] drv_kbase;
  logic [47:0] drv_vbase;
  int          jobs_presented;
  longint      hold_until;
  longint      early_drop_at;
  int          early_drop_cmd;
  int          n_early_drops;
  int          n_kept_after;

  function automatic bit slot_idle(input int slot);
    int c;
    c = slot_cmd[slot];
    if (c < 0) return 1'b1;
    for (int j = cmds[c].first_job; j < cmds[c].first_job + cmds[c].n_jobs; j++) begin
      if (j >= jobs.size() || !jobs[j].complete) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A burst is skipped when every token it holds is appended
  function automatic bit unit_skipped(input ew_job_t j, input int u);
    int tok_bytes;
    int first_tok;
    int last_tok;
    if (!CFG.append_en || !j.app_here) return 1'b0;
    tok_bytes = ((CFG.fp8_en && j.fp8) ? 64 : 128) << j.dcode;
    first_tok = (u * 256) / tok_bytes;
    last_tok  = (u * 256 + 255) / tok_bytes;
    return (first_tok >= int'(j.app_tok)) && (last_tok <= int'(j.tok_hi));
  endfunction

  // At most eight appended tokens, ending at the page's last valid token
  function automatic void set_append(inout ew_job_t j);
    j.app_here = 1'b1;
    j.app_tok  = 4'($urandom_range(j.tok_hi, (j.tok_hi > 4'd7) ? j.tok_hi - 4'd7 : 4'd0));
    j.app_row  = 3'($urandom_range(7 - (j.tok_hi - j.app_tok)));
  endfunction

  function automatic void new_job();
    tjob_t t;
    ew_job_t j;
    int c;
    if (drv_cmd_left == 0) begin
      tcmd_t nc;
      nc.slot         = cmds.size() % SLOTS;
      nc.first_job    = jobs.size();
      nc.n_jobs       = (cmd_jobs_max == 0) ? int'(n_jobs) : 1 + $urandom_range(cmd_jobs_max - 1);
      nc.abort_cycle  = -1;
      nc.seen_aborted = 1'b0;
      nc.drop_cycle   = -1;
      nc.drop_pass    = 0;
      nc.drop_resp    = EW_RESP_OKAY;
      if (nc.n_jobs > int'(n_jobs) - int'(jobs.size())) nc.n_jobs = int'(n_jobs) - jobs.size();
      nc.passes = (passes_fixed != 0) ? int'(passes_fixed) :
                  (drop_permille != 0) ? 1 + $urandom_range(3) : 1;
      if (serial_cmds) nc.n_jobs = 4;
      if (nc.passes > nc.n_jobs) nc.passes = nc.n_jobs;
      cmds.push_back(nc);
      slot_cmd[nc.slot] = cmds.size() - 1;
      drv_cmd_left = nc.n_jobs;
      drv_dcode = (dcode_fixed >= 0) ? dcode_fixed : $urandom_range(2);
      drv_fp8   = ($urandom_range(99) < 40);
      drv_shift = 13 + $urandom_range(1);
      drv_kbase = K_REGION + (48'(cmds.size() % 16) << 36) + (48'($urandom_range(24'hffffff)) << 9);
      drv_vbase = V_REGION + (48'(cmds.size() % 16) << 36) + (48'($urandom_range(24'hffffff)) << 9);
    end
    c             = cmds.size() - 1;
    j             = '0;
    j.cmd         = EW_CMD_W'(cmds[c].slot);
    j.lpage       = EW_LPAGE_W'(cmds[c].n_jobs - drv_cmd_left);
    j.lpage_end   = EW_LPAGE_W'(cmds[c].n_jobs - 1);
    // Odd multiplier keeps physical pages unique within the run
    j.ppage       = ((32'(jobs.size()) * 32'd40503) + 32'(seed) * 32'd7) & 32'hf_ffff;
    j.ppage_ok    = 1'b1;
    j.tok_lo      = 4'($urandom_range(15));
    j.tok_hi      = 4'($urandom_range(15));
    j.cmd_first   = (drv_cmd_left == cmds[c].n_jobs);
    j.part_first  = j.cmd_first;
    j.cmd_last    = (drv_cmd_left == 1);
    j.part_last   = j.cmd_last;
    j.pass_last   = j.cmd_last;
    // Passes of equal length, in job order
    j.pass        = EW_PASS_W'(((cmds[c].n_jobs - drv_cmd_left) * cmds[c].passes) / cmds[c].n_jobs);
    j.dcode       = 2'(drv_dcode);
    j.fp8         = drv_fp8;
    j.rows        = 4'(1 + $urandom_range(7));
    j.bt_base     = 48'($urandom());
    j.k_base      = drv_kbase;
    j.v_base      = drv_vbase;
    j.scale_base  = 48'($urandom());
    j.page_shift  = 6'(drv_shift);
    j.scale_shift = 6'($urandom_range(63));
    j.o_addr      = 48'($urandom());
    j.lse_addr    = 48'($urandom());
    j.err         = EW_ST_OK;
    if ($urandom_range(99) < app_pct) set_append(j);
    if ($urandom_range(99) < err_job_pct) begin
      case ($urandom_range(
          2
      ))
        0: begin
          j.err        = EW_ST_PAGEFAULT;
          j.err_detail = 32'(j.lpage);
        end
        1: begin
          j.err        = EW_ST_RDERR;
          j.err_detail = 32'd2;
        end
        default: j.ppage_ok = 1'b0;
      endcase
    end
    t.job         = j;
    t.cmd_seq     = c;
    t.taken       = -1;
    // FP8 blocks are half the size, in the same 256-byte bursts
    t.unit_count  = (drv_fp8 ? 4 : 8) << drv_dcode;
    t.kaddr       = j.k_base + (48'(j.ppage) << j.page_shift);
    t.vaddr       = j.v_base + (48'(j.ppage) << j.page_shift);
    t.recorded    = 1'b0;
    t.issued      = 1'b0;
    t.sides_freed = 0;
    t.complete    = 1'b0;
    t.stale       = 1'b0;
    t.k_unit      = -1;
    t.v_unit      = -1;
    if (pass_err && int'(j.lpage) == ((c % 2 == 0) ? 2 : 1)) err_addr = t.kaddr;
    jobs.push_back(t);
    drv_cmd_left--;
  endfunction

  // ===========================================================================
  // Preemption episodes
  // ===========================================================================

  // Command X runs, the cut comes with its reads outstanding, a few of its
  // jobs are still in flight, then the marker, high command H with its first
  // key burst read ahead, and X resumed after the cut is cleared.
  typedef enum int {
    EP_START,
    EP_VICTIM,
    EP_CUT,
    EP_HIGH,
    EP_CLEAR,
    EP_RESUME,
    EP_CHAIN,
    EP_END
  } ep_state_e;

  typedef enum int {
    HOIST_NORMAL,
    HOIST_WRONG,
    HOIST_LATE,
    HOIST_ERROR,
    HOIST_NONE
  } hoist_mode_e;

  ep_state_e   ep_state;
  hoist_mode_e ep_hoist;
  int          ep_count;
  int          ep_x;
  int          ep_h;
  int          ep_pages;
  int          ep_before;
  int          ep_flight;
  int          ep_cut_page;
  int          ep_next;
  int          ep_wait;
  int          ep_h0;
  int          ep_marker;
  bit          ep_marked;
  longint      cut_cycle;
  logic [47:0] hoist_addr;
  bit          hoist_pending;
  bit          hoist_sent;
  longint      hoist_accept;
  int          hoist_ars;
  int          hoist_lat_max;
  int          n_hoists;
  int          n_hoist_replays;
  int          n_stale_recs;
  int          n_stale_units;
  int          n_stale_late;
  int          n_stale_reused;
  bit          hoist_ar_seen;
  logic [47:0] first_kaddr;
  int          first_kaddr_ars;
  logic [ 5:0] hoist_rid;
  longint      hoist_last_beat;
  longint      hoist_other_ar;
  int          replay_windows;
  int          replay_wait_max;
  int          replay_busy;

  // Second high command of a hoist_chain episode
  int          chain_h;
  int          chain_h0;
  logic [47:0] chain_addr;
  bit          chain_pending;
  bit          chain_out;
  bit          chain_first;  // the first command's burst is still tracked
  longint      chain_accept;
  int          n_chain_met;

  function automatic bit all_complete();
    foreach (jobs[j]) if (!jobs[j].complete) return 1'b0;
    return (rec_idx == jobs.size()) && (blocks[0].size() == 0) && (blocks[1].size() == 0);
  endfunction

  function automatic int new_cmd(input int slot, input bit high, input int pages);
    tcmd_t nc;
    nc.slot         = slot;
    nc.first_job    = jobs.size();
    nc.n_jobs       = pages;
    nc.abort_cycle  = -1;
    nc.seen_aborted = 1'b0;
    nc.drop_cycle   = -1;
    nc.drop_pass    = 0;
    nc.drop_resp    = EW_RESP_OKAY;
    nc.passes       = 1;
    nc.dcode        = $urandom_range(2);
    nc.fp8          = ($urandom_range(99) < 40);
    nc.shift        = 13 + $urandom_range(1);
    nc.kbase = K_REGION + (48'(cmds.size() % 16) << 36) + (48'($urandom_range(24'hffffff)) << 9);
    nc.vbase = V_REGION + (48'(cmds.size() % 16) << 36) + (48'($urandom_range(24'hffffff)) << 9);
    nc.high         = high;
    cmds.push_back(nc);
    slot_cmd[slot] = cmds.size() - 1;
    return cmds.size() - 1;
  endfunction

  function automatic void push_job(input int c, input int lpage, input bit first, input bit last,
                                   input bit marker, input bit resume);
    tjob_t   t;
    ew_job_t j;
    j             = '0;
    j.cmd         = EW_CMD_W'(cmds[c].slot);
    j.lpage       = EW_LPAGE_W'(lpage);
    j.lpage_end   = EW_LPAGE_W'(cmds[c].n_jobs - 1);
    j.ppage       = ((32'(jobs.size()) * 32'd40503) + 32'(seed) * 32'd7) & 32'hf_ffff;
    j.ppage_ok    = !marker;
    j.tok_lo      = 4'($urandom_range(15));
    j.tok_hi      = 4'($urandom_range(15));
    j.cmd_first   = first;
    j.part_first  = first;
    j.cmd_last    = last;
    j.part_last   = last;
    j.pass_last   = last || (marker && ($urandom_range(1) == 1));
    j.high        = cmds[c].high;
    j.dcode       = marker ? 2'd0 : 2'(cmds[c].dcode);
    j.fp8         = !marker && cmds[c].fp8;
    j.rows        = 4'(1 + $urandom_range(7));
    j.k_base      = cmds[c].kbase;
    j.v_base      = cmds[c].vbase;
    j.scale_base  = 48'($urandom());
    j.page_shift  = 6'(cmds[c].shift);
    j.scale_shift = 6'($urandom_range(63));
    j.err         = EW_ST_OK;
    j.susp        = marker;
    j.resume      = resume;
    if (!marker && $urandom_range(99) < app_pct) set_append(j);

    // The high command's first page: its first key burst appended, or only
    // later bursts
    if (!marker && app_pct != 0 && first && cmds[c].high) begin
      case (ep_count % 3)
        0: begin
          j.app_here = 1'b1;
          j.app_tok  = 4'd0;
          j.tok_hi   = 4'd7;
          j.app_row  = 3'd0;
        end
        1: begin
          j.app_here = 1'b1;
          j.app_tok  = 4'd8;
          j.tok_hi   = 4'd15;
          j.app_row  = 3'd0;
        end
        default: ;
      endcase
    end
    t.job         = j;
    t.cmd_seq     = c;
    t.taken       = -1;
    t.unit_count  = marker ? 0 : (cmds[c].fp8 ? 4 : 8) << cmds[c].dcode;
    t.kaddr       = j.k_base + (48'(j.ppage) << j.page_shift);
    t.vaddr       = j.v_base + (48'(j.ppage) << j.page_shift);
    t.recorded    = 1'b0;
    t.issued      = 1'b0;
    t.sides_freed = 0;
    t.complete    = 1'b0;
    t.stale       = marker;
    t.k_unit      = -1;
    t.v_unit      = -1;
    jobs.push_back(t);
  endfunction

  function automatic bit replay_expected();
    return (ep_hoist == HOIST_NORMAL || ep_hoist == HOIST_ERROR) && ep_h0 >= 0
           && ep_h0 < jobs.size() && !unit_skipped(jobs[ep_h0].job, 0);
  endfunction

  // Checks of one read-ahead burst, then its tracking is cleared
  function automatic void end_hoist();
    int reads_expected;
    reads_expected = (!unit_skipped(jobs[ep_h0].job, 0) ||
                      (hoist_ar_seen && ep_hoist != HOIST_WRONG)) ? 1 : 0;
    if (first_kaddr_ars != reads_expected)
      fail($sformatf("episode %0d: first key burst read %0d times", ep_count, first_kaddr_ars));
    if (ep_hoist == HOIST_NORMAL || ep_hoist == HOIST_ERROR) begin
      if (!hoist_ar_seen) fail($sformatf("episode %0d: first key burst not read ahead", ep_count));
    end
    if (replay_windows != (replay_expected() ? 1 : 0))
      fail($sformatf("episode %0d: %0d RREADY-low windows", ep_count, replay_windows));
    if (replay_windows == 1) n_hoist_replays++;
    replay_windows = 0;
    hoist_last_beat = -1;
    hoist_other_ar  = -1;
    hoist_ar_seen   = 1'b0;
    if ((ep_hoist == HOIST_LATE || ep_hoist == HOIST_NONE) && hoist_ar_seen)
      fail("read-ahead burst for a late request");
  endfunction

  function automatic void end_episode();
    end_hoist();
    if (chain && cmds[ep_h].abort_cycle >= 0 && cmds[ep_h].abort_cycle == chain_accept)
      n_chain_met++;
    err_addr = '1;
    ep_h0    = -1;
  endfunction

  function automatic logic [47:0] first_key_addr(input int c, input int j);
    logic [31:0] ppage;
    ppage = ((32'(j) * 32'd40503) + 32'(seed) * 32'd7) & 32'hf_ffff;
    return cmds[c].kbase + (48'(ppage) << cmds[c].shift);
  endfunction

  // The first command's replay window has opened, so the burst tracked from
  // here on is the second command's
  function automatic void chain_switch();
    end_hoist();
    chain_first     = 1'b0;
    ep_h0           = chain_h0;
    ep_hoist        = HOIST_NORMAL;
    hoist_addr      = chain_addr;
    first_kaddr     = chain_addr;
    first_kaddr_ars = 0;
    hoist_accept    = chain_accept;
    hoist_sent      = 1'b1;
  endfunction

  // Two high commands, the first one's read-ahead burst failing. The second
  // one's request is shown once the first one's is taken, and its jobs wait
  // until its request is taken.
  function automatic void start_chain();
    ep_h            = new_cmd((2 * ep_count) % SLOTS, 1'b1, 1 + $urandom_range(3));
    ep_h0           = jobs.size();
    hoist_addr      = first_key_addr(ep_h, ep_h0);
    first_kaddr     = hoist_addr;
    first_kaddr_ars = 0;
    hoist_ar_seen   = 1'b0;
    hoist_accept    = -1;
    ep_hoist        = HOIST_ERROR;
    err_addr        = hoist_addr;
    hoist_pending   = 1'b1;
    hoist_sent      = 1'b0;
    chain_h         = -1;
    chain_pending   = 1'b0;
    chain_first     = 1'b1;
    chain_accept    = -1;
    ep_next         = 0;
    ep_wait         = $urandom_range(400);
    ep_state        = EP_CHAIN;
  endfunction

  function automatic void chain_step();
    int n_first;
    n_first = cmds[ep_h].n_jobs;
    if (chain_h < 0) begin
      chain_h                = new_cmd((2 * ep_count + 1) % SLOTS, 1'b1, 1 + $urandom_range(3));
      chain_h0               = ep_h0 + n_first;
      cmds[chain_h].first_job = chain_h0;
      chain_addr             = first_key_addr(chain_h, chain_h0);
      chain_pending          = 1'b1;
    end else if (ep_next < n_first) begin
      if (ep_wait > 0) begin
        ep_wait--;
      end else if (hoist_accept >= 0) begin
        push_job(ep_h, ep_next, ep_next == 0, ep_next == n_first - 1, 1'b0, 1'b0);
        if (ep_next == 0 && jobs[ep_h0].kaddr != hoist_addr)
          fail("first key address of the high command mispredicted");
        ep_next++;
      end
    end else if (chain_accept >= 0) begin
      int k;
      k = ep_next - n_first;
      push_job(chain_h, k, k == 0, k == cmds[chain_h].n_jobs - 1, 1'b0, 1'b0);
      if (k == 0 && jobs[chain_h0].kaddr != chain_addr)
        fail("first key address of the second high command mispredicted");
      ep_next++;
      if (k == cmds[chain_h].n_jobs - 1) begin
        ep_count++;
        ep_state = EP_START;
      end
    end
  endfunction

  function automatic void raise_cut();
    ew_cut_t c;
    c       = '0;
    c.valid = 1'b1;
    c.cmd   = EW_CMD_W'(cmds[ep_x].slot);
    c.none  = (ep_cut_page < 0);
    c.lpage = EW_LPAGE_W'((ep_cut_page < 0) ? 0 : ep_cut_page);
    foreach (jobs[j]) begin
      if (jobs[j].cmd_seq == ep_x && job_stale(c, jobs[j].job)) jobs[j].stale = 1'b1;
    end
    cut       <= c;
    cut_cycle = cycle;
  endfunction

  // One step of the episode: at most one job pushed
  function automatic void preempt_step();
    case (ep_state)
      EP_START: begin
        if (ep_count > 0 && all_complete() && ep_h0 >= 0) begin
          end_episode();
        end
        if (ep_count == int'(episodes) && ep_h0 < 0) begin
          ep_state = EP_END;
          n_jobs   = jobs.size();
        end else if (chain && all_complete() && !hoist_pending && ep_h0 < 0) begin
          start_chain();
        end else if (all_complete() && !hoist_pending && ep_h0 < 0) begin
          ep_x        = new_cmd((2 * ep_count) % SLOTS, 1'b0, 4 + $urandom_range(16));
          ep_pages    = cmds[ep_x].n_jobs;
          ep_before   = 1 + $urandom_range(ep_pages - 2);
          ep_flight   = $urandom_range(2);
          if (ep_before + ep_flight > ep_pages - 1) ep_flight = ep_pages - 1 - ep_before;
          ep_cut_page = int'($urandom_range(ep_before)) - 1;
          ep_next     = 0;
          ep_hoist    = hoist_mode_e'(ep_count % 4);
          ep_state    = EP_VICTIM;
        end
      end
      EP_VICTIM: begin
        push_job(ep_x, ep_next, ep_next == 0, 1'b0, 1'b0, 1'b0);
        ep_next++;
        if (ep_next == ep_before) begin
          ep_wait  = $urandom_range(300);
          ep_state = EP_CUT;
        end
      end
      EP_CUT: begin
        if (ep_wait > 0) begin
          ep_wait--;
        end else begin
          logic [31:0] ppage;
          raise_cut();
          ep_h   = new_cmd((2 * ep_count + 1) % SLOTS, 1'b1, 1 + $urandom_range(3));
          ep_h0  = jobs.size() + (ep_before + ep_flight - ep_next) + 1;
          ppage  = ((32'(ep_h0) * 32'd40503) + 32'(seed) * 32'd7) & 32'hf_ffff;
          hoist_addr = cmds[ep_h].kbase + (48'(ppage) << cmds[ep_h].shift);
          first_kaddr     = hoist_addr;
          first_kaddr_ars = 0;
          hoist_ar_seen   = 1'b0;
          hoist_accept    = -1;
          if (ep_hoist == HOIST_ERROR) err_addr = hoist_addr;
          if (ep_hoist == HOIST_WRONG) hoist_addr = hoist_addr ^ (48'd1 << 24);
          hoist_pending = (ep_hoist != HOIST_NONE);
          hoist_sent    = 1'b0;
          ep_marked     = 1'b0;
          ep_state      = EP_HIGH;
        end
      end
      EP_HIGH: begin
        if (ep_next < ep_before + ep_flight) begin
          push_job(ep_x, ep_next, 1'b0, 1'b0, 1'b0, 1'b0);
          jobs[jobs.size()-1].stale = 1'b1;
          ep_next++;
        end else if (!ep_marked) begin
          push_job(ep_x, 0, 1'b0, 1'b0, 1'b1, 1'b0);
          ep_marker = jobs.size() - 1;
          ep_marked = 1'b1;
        end else begin
          int k;
          k = jobs.size() - ep_h0;
          if (k == 0) cmds[ep_h].first_job = ep_h0;
          push_job(ep_h, k, k == 0, k == cmds[ep_h].n_jobs - 1, 1'b0, 1'b0);
          if (k == 0 && jobs[ep_h0].kaddr != ((ep_hoist == HOIST_WRONG) ?
                                              (hoist_addr ^ (48'd1 << 24)) : hoist_addr)) begin
            fail("first key address of the high command mispredicted");
          end
          if (k == cmds[ep_h].n_jobs - 1) ep_state = EP_CLEAR;
        end
      end
      EP_CLEAR: begin
        bit stale_held;
        stale_held = 1'b0;
        for (int s = 0; s < 2; s++) begin
          foreach (blocks[s][i]) if (jobs[blocks[s][i].job_idx].stale) stale_held = 1'b1;
        end
        if (rec_idx > ep_marker && !stale_held) begin
          cut       <= '0;
          ep_next   = ep_cut_page + 1;
          ep_state  = EP_RESUME;
        end
      end
      EP_CHAIN: chain_step();
      EP_RESUME: begin
        push_job(ep_x, ep_next, 1'b0, ep_next == ep_pages - 1, 1'b0, ep_next == ep_cut_page + 1);
        ep_next++;
        if (ep_next == ep_pages) begin
          ep_count++;
          ep_state = EP_START;
        end
      end
      default: ;
    endcase
  endfunction

  // First key request at the high command's acceptance, or after its first
  // job has gone by
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hoist_valid <= 1'b0;
    end else begin
      if (hoist_valid && hoist_ready) begin
        hoist_valid <= 1'b0;
        if (chain_out) begin
          chain_accept = cycle;
          chain_out    = 1'b0;
          if (!chain_first) hoist_accept = cycle;
        end else begin
          hoist_accept = cycle;
        end
        n_hoists++;
      end
      if (hoist_pending && !hoist_sent &&
          (ep_hoist != HOIST_LATE || (ep_h0 < jobs.size() && jobs[ep_h0].recorded))) begin
        hoist_valid    <= 1'b1;
        hoist.cmd      <= EW_CMD_W'(cmds[ep_h].slot);
        hoist.addr     <= hoist_addr;
        hoist_sent     = 1'b1;
        hoist_pending  = 1'b0;
      end else if (chain_pending && hoist_accept >= 0 && hoist_accept < cycle) begin
        hoist_valid   <= 1'b1;
        hoist.cmd     <= EW_CMD_W'(cmds[chain_h].slot);
        hoist.addr    <= chain_addr;
        chain_pending = 1'b0;
        chain_out     = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // A fresh sequence starts with every reset, its first job shown in reset
      jobs.delete();
      cmds.delete();
      for (int s = 0; s < SLOTS; s++) slot_cmd[s] = -1;
      drv_idx        = 0;
      drv_cmd_left   = 0;
      jobs_presented = 0;
      hold_until     = 0;
      early_drop_at  = -1;
      accept         <= '0;
      ep_state       = EP_START;
      ep_count       = 0;
      ep_marker      = -1;
      hoist_pending  = 1'b0;
      chain_pending  = 1'b0;
      chain_out      = 1'b0;
      if (preempt) begin
        job_valid <= 1'b0;
      end else begin
        new_job();
        job       <= jobs[0].job;
        job_valid <= 1'b1;
      end
    end else begin
      int cmds_before;
      cmds_before = cmds.size();
      if (job_valid && job_ready) begin
        if (reset_done && first_job_after_reset < 0 && drv_idx == 0) begin
          first_job_after_reset = cycle - reset_release;
        end
        jobs[drv_idx].taken = cycle;
        drv_idx++;
        job_valid <= 1'b0;
      end
      if (preempt && (!job_valid || job_ready) && drv_idx == jobs.size()) begin
        preempt_step();
      end
      if (!preempt && (!job_valid || job_ready) && drv_idx == jobs.size() && jobs.size() < n_jobs &&
          $urandom_range(
              99
          ) >= gap_pct) begin
        if (drv_cmd_left > 0 || (slot_idle(cmds.size() % SLOTS) && (!serial_cmds || all_complete())))
        begin
          new_job();
        end
      end

      // Acceptance of each new command, and in the queued test a drop of every
      // second command while its first job is held back
      accept <= '0;
      if (cmds.size() != cmds_before) begin
        accept[cmds[cmds.size()-1].slot] <= 1'b1;
        if (queued_drop && (cmds.size() % 2 == 1)) begin
          hold_until     = cycle + 30 + $urandom_range(30);
          early_drop_at  = cycle + 2 + $urandom_range(20);
          early_drop_cmd = cmds.size() - 1;
        end
      end
      if ((!job_valid || job_ready) && drv_idx < jobs.size() && cycle >= hold_until) begin
        job       <= jobs[drv_idx].job;
        job_valid <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Drops from the other units
  // ===========================================================================

  // A drop goes to the command being driven once its first record is out,
  // so that the planner holds it open, and while its last job is still to
  // come. Its pass is any of the command's passes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop      <= '0;
      drop_pass <= '0;
      drop_resp <= '0;
    end else begin
      drop <= '0;
      if (cycle == early_drop_at) begin
        int c;
        int unsigned pick;
        c                  = early_drop_cmd;
        pick               = $urandom_range(2);
        cmds[c].drop_cycle = cycle;
        cmds[c].drop_pass  = 0;
        cmds[c].drop_resp  = (pick == 0) ? EW_RESP_OKAY :
                             (pick == 1) ? EW_RESP_SLVERR : EW_RESP_DECERR;
        drop[cmds[c].slot]      <= 1'b1;
        drop_pass[cmds[c].slot] <= '0;
        drop_resp[cmds[c].slot] <= cmds[c].drop_resp;
        n_early_drops++;
      end
      if (drop_permille != 0 && cmds.size() > 0 && $urandom_range(999) < drop_permille) begin
        int c;
        int first;
        int last;
        c     = cmds.size() - 1;
        first = cmds[c].first_job;
        last  = first + cmds[c].n_jobs - 1;
        if (cmds[c].drop_cycle < 0 && cmds[c].n_jobs > 1 && jobs.size() > first
            && jobs[first].recorded && (last >= jobs.size() || jobs[last].taken < 0)) begin
          int unsigned pick;
          cmds[c].drop_cycle = cycle;
          cmds[c].drop_pass  = $urandom_range(cmds[c].passes - 1);
          pick               = $urandom_range(2);
          cmds[c].drop_resp  = (pick == 0) ? EW_RESP_OKAY :
                               (pick == 1) ? EW_RESP_SLVERR : EW_RESP_DECERR;
          drop[cmds[c].slot]      <= 1'b1;
          drop_pass[cmds[c].slot] <= EW_PASS_W'(cmds[c].drop_pass);
          drop_resp[cmds[c].slot] <= cmds[c].drop_resp;
          n_drops++;
        end
      end
    end
  end

  // ===========================================================================
  // Client drivers
  // ===========================================================================

  typedef struct {
    logic [47:0] addr;
    int unsigned len;
    int unsigned next_beat;
    bit          busy;
  } tcl_t;

  tcl_t         cl_out    [EW_CLIENTS] [256];
  int           cl_count  [EW_CLIENTS];
  logic   [7:0] cl_tag    [EW_CLIENTS];
  longint       cl_done;
  longint       cl_issued;

  function automatic ew_rd_req_t new_client_req(input int c);
    ew_rd_req_t  r;
    int unsigned len;
    len    = $urandom_range(3);
    r.len  = 2'(len);
    r.tag  = cl_tag[c];
    r.addr = CL_REGION + (48'(c) << 32) + (48'($urandom()) << 8);
    case (len)
      0: r.addr[7:6] = 2'($urandom_range(3));
      1: r.addr[7:6] = {1'($urandom_range(1)), 1'b0};
      default: r.addr[7:6] = 2'b00;
    endcase
    return r;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < EW_CLIENTS; c++) begin
        cl_count[c] = 0;
        cl_tag[c]   = 8'(c * 40);
        for (int t = 0; t < 256; t++) cl_out[c][t].busy = 1'b0;
      end
      cl_done   = 0;
      cl_issued = 0;
      // The reset test shows a read to client 0 in reset and after it
      cl_req_valid <= '0;
      cl_req       <= '0;
      if (reset_mid) begin
        cl_req_valid[0] <= 1'b1;
        cl_req[0]       <= new_client_req(0);
      end
    end else begin
      // Responses
      for (int c = 0; c < EW_CLIENTS; c++) begin
        for (int p = 0; p < 2; p++) begin
          if (cl_rsp_valid[c][p]) begin
            ew_rd_rsp_t r;
            logic [47:0] a;
            r = cl_rsp[p];
            if (!cl_out[c][r.tag].busy) fail($sformatf("client %0d: unknown tag %0d", c, r.tag));
            a = cl_out[c][r.tag].addr;
            if (a[8] != p[0]) fail($sformatf("client %0d: response on wrong port", c));
            if (r.beat != 2'(cl_out[c][r.tag].next_beat))
              fail($sformatf("client %0d: beat order", c));
            if (r.last != (cl_out[c][r.tag].next_beat == cl_out[c][r.tag].len)) begin
              fail($sformatf("client %0d: last flag", c));
            end
            if (r.data != beat_data(a + 48'(r.beat) * 64)) fail($sformatf("client %0d: data", c));
            if (r.resp != beat_resp(a, cl_out[c][r.tag].len, r.beat)) begin
              fail($sformatf("client %0d: response code", c));
            end
            cl_out[c][r.tag].next_beat++;
            if (r.last) begin
              cl_out[c][r.tag].busy = 1'b0;
              cl_count[c]--;
              cl_done++;
            end
          end
        end
      end

      // Fixed priority among waiting clients of one port
      for (int c = 0; c < EW_CLIENTS; c++) begin
        if (cl_req_valid[c] && cl_req_ready[c]) begin
          for (int d = 0; d < c; d++) begin
            if (cl_req_valid[d] && !cl_req_ready[d] && cl_req[d].addr[8] == cl_req[c].addr[8]) begin
              fail($sformatf("client %0d taken ahead of client %0d", c, d));
            end
          end
        end
      end

      // Requests
      for (int c = 0; c < EW_CLIENTS; c++) begin
        if (cl_req_valid[c] && cl_req_ready[c]) begin
          if (reset_done && c == 0 && first_cl_after_reset < 0) begin
            first_cl_after_reset = cycle - reset_release;
          end
          cl_out[c][cl_req[c].tag].addr      = cl_req[c].addr;
          cl_out[c][cl_req[c].tag].len       = cl_req[c].len;
          cl_out[c][cl_req[c].tag].next_beat = 0;
          cl_out[c][cl_req[c].tag].busy      = 1'b1;
          cl_count[c]++;
          cl_issued++;
          cl_tag[c] = cl_tag[c] + 8'd1;
          cl_req_valid[c] <= 1'b0;
        end
        if ((!cl_req_valid[c] || cl_req_ready[c]) && cl_count[c] < int'(CLIENT_OUT) &&
            !cl_out[c][cl_tag[c]].busy && $urandom_range(
                99
            ) < client_pct && rec_idx < int'(n_jobs)) begin
          cl_req_valid[c] <= 1'b1;
          cl_req[c]       <= new_client_req(c);
        end
      end
    end
  end

  // Client wins over normal page data: a waiting client's port loads no
  // normal page AR. High page data may take an entry the client may not.
  logic [1:0] cl_wait_q;
  logic [1:0] ar_free_q;

  function automatic bit high_page_addr(input logic [47:0] a);
    for (int j = drv_idx - 1; j >= 0 && j >= drv_idx - 64; j--) begin
      if (jobs[j].job.high && ((a >= jobs[j].kaddr && a < jobs[j].kaddr + 48'(jobs[j].unit_count * 256)) ||
          (a >= jobs[j].vaddr && a < jobs[j].vaddr + 48'(jobs[j].unit_count * 256)))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst_n && cycle > 2 && cl_wait_q[p] && ar_free_q[p] && arvalid[p] &&
          ((araddr[p] & CL_REGION) == 0) && !(hoist_sent && araddr[p] == hoist_addr) &&
          !high_page_addr(araddr[p])) begin
        fail($sformatf("port %0d loaded a page AR while a client waited", p));
      end
      ar_free_q[p] <= !arvalid[p] || arready[p];
      cl_wait_q[p] <= 1'b0;
      for (int c = 0; c < EW_CLIENTS; c++) begin
        if (cl_req_valid[c] && !cl_req_ready[c] && cl_req[c].addr[8] == p[0]) cl_wait_q[p] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // AR monitor
  // ===========================================================================

  // Page ARs by ID, for the stale landings
  logic   [47:0] ar_addr_of    [2] [64];
  int            ar_job_of     [2] [64];
  longint        ar_load_cycle [2];
  logic   [ 1:0] ar_taken_q;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (arvalid[p] && (ar_taken_q[p] || cycle < 3)) ar_load_cycle[p] = cycle;
        ar_taken_q[p] <= !arvalid[p] || arready[p];
      end
      for (int p = 0; p < 2; p++) begin
        if (arvalid[p] && arready[p]) ar_job_of[p][arid[p]] = -1;
        if (arvalid[p] && arready[p] && ((araddr[p] & CL_REGION) == 0)) begin
          ar_addr_of[p][arid[p]] = araddr[p];
          if (preempt && ep_h0 >= 0 && araddr[p] == first_kaddr) first_kaddr_ars++;
        end
        if (arvalid[p] && arready[p] && ((araddr[p] & CL_REGION) == 0) && hoist_sent &&
            !hoist_ar_seen && p == 0 && araddr[p] == hoist_addr &&
            (ep_hoist == HOIST_NORMAL || ep_hoist == HOIST_WRONG || ep_hoist == HOIST_ERROR)) begin
          // The read-ahead burst, ahead of its job
          hoist_ar_seen = 1'b1;
          hoist_rid     = arid[p];
          if (hoist_accept < 0) fail("read-ahead AR before its request was taken");
          if (cycle - hoist_accept > hoist_lat_max) hoist_lat_max = int'(cycle - hoist_accept);
          $display("[%0d] episode %0d: first key request mode %0d, AR %0d cycles after it was taken, %0d bursts out on port 0",
                   cycle, ep_count, ep_hoist, cycle - hoist_accept, mem_outstanding[0]);
        end else if (arvalid[p] && arready[p] && ((araddr[p] & CL_REGION) == 0)) begin
          int side;
          int hit;
          side = ((araddr[p] & V_REGION) != 0) ? 1 : 0;
          hit  = -1;
          for (int j = drv_idx - 1; j >= 0 && j >= drv_idx - 64; j--) begin
            logic [47:0] base;
            base = side ? jobs[j].vaddr : jobs[j].kaddr;
            if (araddr[p] >= base && araddr[p] < base + 48'(jobs[j].unit_count * 256)) begin
              hit = j;
              break;
            end
          end
          if (hit < 0) fail($sformatf("AR %h matches no recent job", araddr[p]));
          if (unit_skipped(jobs[hit].job, int'((araddr[p] - (side ? jobs[hit].vaddr : jobs[hit].kaddr)) >> 8)))
            fail($sformatf("job %0d read burst %h within appended rows", hit, araddr[p]));
          if (preempt && hit == ep_h0 && side == 0 && hoist_other_ar < 0) hoist_other_ar = cycle;
          if (jobs[hit].stale && cut.valid && ar_load_cycle[p] > cut_cycle + 1)
            fail($sformatf("job %0d after the cut issued a read", hit));
          ar_job_of[p][arid[p]] = hit;
          if (!first_ar.exists(hit)) begin
            first_ar[hit][0][0] = -1;
            first_ar[hit][0][1] = -1;
            first_ar[hit][1][0] = -1;
            first_ar[hit][1][1] = -1;
          end
          if (first_ar[hit][side][p] < 0) first_ar[hit][side][p] = cycle;
          if (first_ar_latency < 0) first_ar_latency = cycle - jobs[hit].taken;
        end
      end
    end
  end

  // RREADY of port 0 is low for the four cycles of each replay, opening in
  // cycle max(t + 2, b + 1), no later than max(t + 2, A - 1)
  logic rready0_q;
  int   live_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready0_q   <= 1'b0;
      live_cycles = 0;
    end else begin
      live_cycles++;
      rready0_q <= rready[0] || (live_cycles < 3);
      if (rready[1] !== 1'b1 && live_cycles > 2) fail("RREADY of port 1 low");
      if (preempt && hoist_ar_seen && hoist_last_beat < 0 && rvalid[0] && rready[0] && rlast[0]
          && rid[0] == hoist_rid) begin
        hoist_last_beat = cycle;
      end
      if (!rready[0] && rready0_q) begin
        longint latest;
        if (!preempt || hoist_last_beat < 0) fail("RREADY low before the first key burst landed");
        if (cycle < hoist_last_beat + 2) fail("RREADY low within two cycles of the last beat");
        latest = hoist_last_beat + 2;
        if (hoist_other_ar >= 0 && hoist_other_ar - 1 > latest) latest = hoist_other_ar - 1;
        if (hoist_other_ar >= 0 && cycle > latest)
          fail($sformatf("replay window at %0d, bound %0d", cycle, latest));
        if (cycle - (hoist_last_beat + 2) > replay_wait_max)
          replay_wait_max = int'(cycle - (hoist_last_beat + 2));
        if (rvalid[0]) replay_busy++;
        replay_windows++;
        if (chain && chain_first) chain_switch();
      end
      if (preempt && replay_expected() && replay_windows == 0 && hoist_last_beat >= 0
          && hoist_other_ar >= 0 && cycle > hoist_last_beat + 2 && cycle > hoist_other_ar - 1
          && rready[0]) begin
        fail($sformatf("first-key replay window missed its bound (last beat %0d, other AR %0d, mode %0d, app %0d %0d-%0d)",
                       hoist_last_beat, hoist_other_ar, ep_hoist, jobs[ep_h0].job.app_here,
                       jobs[ep_h0].job.app_tok, jobs[ep_h0].job.tok_hi));
      end
    end
  end

  // A beat of a stale burst looked up after the cut lands nowhere
  logic [1:0] drop_expect_q;
  int         drop_job_q   [2];

  always @(posedge clk) begin
    if (rst_n && preempt) begin
      for (int p = 0; p < 2; p++) begin
        if (drop_expect_q[p] && (stage_wr_valid[p] || stage_done_valid[p]))
          fail($sformatf("port %0d: beat of job %0d, cut off by the suspend at cycle %0d, landed",
                         p, drop_job_q[p], cut_cycle));
        drop_job_q[p] = ar_job_of[p][rid[p]];
        drop_expect_q[p] <= rvalid[p] && rready[p] && ar_job_of[p][rid[p]] >= 0 &&
                            jobs[ar_job_of[p][rid[p]]].stale && cycle >= cut_cycle + 1;
        if (rvalid[p] && rready[p] && rlast[p] && ar_job_of[p][rid[p]] >= 0) begin
          int j;
          j = ar_job_of[p][rid[p]];
          if (jobs[j].stale && cycle > cut_cycle + 1) begin
            n_stale_late++;
            if (jobs[j].sides_freed > 0) n_stale_reused++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Staging sink
  // ===========================================================================


  int free_wait[2];
  int free_pending[2];

  function automatic void clear_unit(input int s, input int u);
    for (int b = 0; b < 4; b++) w_count[s][u][b] = 0;
    d_count[s][u] = 0;
  endfunction

  // A page burst error marks the bursts of its own page and of later pages
  // of the command, in pass and page order
  function automatic longint job_pos(input ew_job_t j);
    return longint'(j.pass) * (longint'(1) << EW_LPAGE_W) + longint'(j.lpage);
  endfunction

  function automatic bit abort_between(input int slot, input longint lo, input longint hi,
                                       input longint pos);
    foreach (aborts[i]) begin
      if (aborts[i].slot == slot && aborts[i].cycle > lo && aborts[i].cycle < hi &&
          aborts[i].pos <= pos) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Job whose block holds a unit of one side, among the blocks not yet freed
  function automatic int unit_job(input int s, input int u);
    foreach (blocks[s][i]) begin
      if (((u - int'(blocks[s][i].unit) + int'(RING)) % int'(RING)) < int'(blocks[s][i].unit_count))
        return blocks[s][i].job_idx;
    end
    return -1;
  endfunction

  function automatic void check_record(input ew_stage_page_t r);
    tjob_t   t;
    ew_job_t e;
    bit      aborted_ok;
    bit      aborted_must;
    bit      drop_ok;
    bit      drop_must;
    tcmd_t   c;
    if (rec_idx >= jobs.size()) fail("record with no job");
    t = jobs[rec_idx];
    c = cmds[t.cmd_seq];
    e = t.job;

    // A stale job keeps its record in order. Its units are reserved only if
    // its key block went out before the cut.
    if (t.stale) begin
      n_stale_recs++;
      if (r.job != t.job) fail($sformatf("stale record %0d job fields differ", rec_idx));
      if (r.unit_count != 0) begin
        if (t.job.susp) fail("marker record with units");
        if (t.taken < 0 || t.taken > cut_cycle + 1)
          fail($sformatf("job %0d taken after the cut reserved units", rec_idx));
        if (32'(r.unit_count) != t.unit_count) fail("stale record units");
        if (32'(r.k_unit) != k_head || 32'(r.v_unit) != v_head) fail("stale record unit heads");
        blocks[0].push_back('{job_idx: rec_idx, unit: k_head, unit_count: t.unit_count});
        blocks[1].push_back('{job_idx: rec_idx, unit: v_head, unit_count: t.unit_count});
        k_head = (k_head + t.unit_count) % RING;
        v_head = (v_head + t.unit_count) % RING;
        jobs[rec_idx].issued = 1'b1;
      end
      jobs[rec_idx].recorded = 1'b1;
      if (!jobs[rec_idx].issued) jobs[rec_idx].complete = 1'b1;
      rec_idx++;
      return;
    end
    // A drop from another unit applies from its pass on, to jobs not yet
    // given units when it arrives
    drop_ok   = (t.job.err == EW_ST_OK) && (c.drop_cycle >= 0) && (int'(t.job.pass) >= c.drop_pass);
    drop_must = drop_ok && (c.drop_cycle < t.taken);
    aborted_must = (t.job.err == EW_ST_OK) &&
                   ((c.abort_cycle >= 0 && c.abort_cycle < t.taken) || c.seen_aborted || drop_must);
    aborted_ok = (t.job.err == EW_ST_OK) && (c.abort_cycle >= 0);
    if (r.job.err == EW_ST_RDERR && t.job.err == EW_ST_OK && (aborted_ok || drop_ok)) begin
      bit by_drop;
      e.err        = EW_ST_RDERR;
      e.err_detail = r.job.err_detail;
      by_drop = drop_ok && (r.job.err_detail == 32'(c.drop_resp));
      if (!by_drop) begin
        if (!aborted_ok) fail("dropped job with the wrong detail");
        if (r.job.err_detail != 32'd2 && r.job.err_detail != 32'd3)
          fail("abort detail not SLVERR or DECERR");
        foreach (aborts[i]) begin
          if (aborts[i].cycle == c.abort_cycle && aborts[i].slot == c.slot &&
              !aborts[i].resps[r.job.err_detail[1:0]]) begin
            fail("abort detail differs from the burst response");
          end
        end
      end
      if (r.unit_count != 0) fail("aborted job with units");
      cmds[t.cmd_seq].seen_aborted = 1'b1;
      if (by_drop) n_rec_dropped++;
      else n_rec_aborted++;
    end else begin
      if (aborted_must) fail($sformatf("job %0d after abort was not discarded", rec_idx));
      if (c.drop_cycle >= 0 && c.drop_cycle < t.taken && t.job.err == EW_ST_OK && t.job.ppage_ok)
        n_drop_before++;
      if (t.job.err != EW_ST_OK || !t.job.ppage_ok) begin
        if (r.unit_count != 0) fail("error job with units");
      end else begin
        if (r.job.fp8) fp8_records++;
        if (32'(r.unit_count) != t.unit_count)
          fail($sformatf("units %0d, expected %0d", r.unit_count, t.unit_count));
        if (32'(r.k_unit) != k_head || 32'(r.v_unit) != v_head) begin
          fail($sformatf("units at %0d/%0d, expected %0d/%0d", r.k_unit, r.v_unit, k_head, v_head));
        end
        blocks[0].push_back('{job_idx: rec_idx, unit: k_head, unit_count: t.unit_count});
        blocks[1].push_back('{job_idx: rec_idx, unit: v_head, unit_count: t.unit_count});
        k_head = (k_head + t.unit_count) % RING;
        v_head = (v_head + t.unit_count) % RING;
        jobs[rec_idx].issued = 1'b1;
        if (strict_order) v_waiting.push_back(rec_idx);
      end
    end
    if (r.job != e) fail($sformatf("record %0d job fields differ", rec_idx));
    jobs[rec_idx].recorded = 1'b1;
    if (!jobs[rec_idx].issued) jobs[rec_idx].complete = 1'b1;
    rec_idx++;
  endfunction

  function automatic void check_block(input int s, input tblk_t b);
    tjob_t t;
    t = jobs[b.job_idx];
    if (t.stale) begin
      for (int i = 0; i < int'(b.unit_count); i++) begin
        int u;
        u = (b.unit + i) % RING;
        for (int bt = 0; bt < 4; bt++) begin
          if (w_count[s][u][bt] != 0 && w_cycle[s][u][bt] > cut_cycle + 1)
            fail($sformatf("job %0d side %0d unit %0d: beat landed after the cut", b.job_idx, s, u));
        end
        if (d_count[s][u] != 0 && d_cycle[s][u] > cut_cycle + 1)
          fail($sformatf("job %0d side %0d unit %0d: done after the cut", b.job_idx, s, u));
        clear_unit(s, u);
      end
      n_stale_units++;
      jobs[b.job_idx].sides_freed++;
      if (jobs[b.job_idx].sides_freed == 2) jobs[b.job_idx].complete = 1'b1;
      return;
    end
    for (int i = 0; i < int'(b.unit_count); i++) begin
      int            u;
      logic   [47:0] a;
      longint        last_w;
      u = (b.unit + i) % RING;
      a = (s ? t.vaddr : t.kaddr) + 48'(i * 256);
      last_w = -1;
      if (unit_skipped(t.job, i)) begin
        for (int bt = 0; bt < 4; bt++) begin
          if (w_count[s][u][bt] != 0)
            fail($sformatf("job %0d side %0d unit %0d: skipped unit written", b.job_idx, s, u));
        end
        if (d_count[s][u] != 0)
          fail($sformatf("job %0d side %0d unit %0d: done for a skipped unit", b.job_idx, s, u));
        n_skipped++;
        clear_unit(s, u);
        continue;
      end
      for (int bt = 0; bt < 4; bt++) begin
        if (w_count[s][u][bt] == 1) begin
          if (w_data[s][u][bt] != beat_data(a + 48'(bt * 64))) begin
            fail($sformatf("job %0d side %0d unit %0d beat %0d data", b.job_idx, s, u, bt));
          end
          if (w_cycle[s][u][bt] > last_w) last_w = w_cycle[s][u][bt];
          if (abort_between(t.job.cmd, t.taken, w_cycle[s][u][bt], job_pos(t.job))) begin
            fail($sformatf("job %0d beat written after its command's abort", b.job_idx));
          end
        end
      end
      if (d_stale[s][u]) begin
        n_stale++;
        if (!abort_between(t.job.cmd, t.taken, d_cycle[s][u] + 1, job_pos(t.job))) begin
          fail($sformatf("job %0d side %0d unit %0d stale without abort", b.job_idx, s, u));
        end
      end else begin
        for (int bt = 0; bt < 4; bt++) begin
          if (w_count[s][u][bt] != 1)
            fail($sformatf("job %0d side %0d unit %0d beat %0d lost", b.job_idx, s, u, bt));
        end
        if (abort_between(t.job.cmd, t.taken, d_cycle[s][u] + 1, longint'(1) << 62)) n_kept_after++;
        if (last_w != d_cycle[s][u]) fail("stage_done not with the last beat");
        if (d_resp[s][u] != burst_resp(a, 3)) begin
          fail($sformatf(
               "job %0d side %0d unit %0d resp %0d expected %0d",
               b.job_idx,
               s,
               u,
               d_resp[s][u],
               burst_resp(
                   a, 3
               )
               ));
        end
        if (d_resp[s][u][1]) begin
          bit found;
          n_err_done++;
          found = 1'b0;
          foreach (aborts[k]) begin
            if (aborts[k].cycle == d_cycle[s][u] && aborts[k].slot == int'(t.job.cmd)) begin
              aborts[k].matched = 1'b1;
              found = 1'b1;
            end
          end
          if (!found) fail("error burst without abort pulse");
        end
      end
      clear_unit(s, u);
    end
    jobs[b.job_idx].sides_freed++;
    if (jobs[b.job_idx].sides_freed == 2) begin
      jobs[b.job_idx].complete = 1'b1;
      total_jobs_done++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks[0].delete();
      blocks[1].delete();
      aborts.delete();
      first_ar.delete();
      for (int s = 0; s < 2; s++) begin
        for (int u = 0; u < int'(RING); u++) clear_unit(s, u);
        free_wait[s]    = -1;
        free_pending[s] = 0;
      end
      rec_idx = 0;
      k_head  = 0;
      v_head  = 0;
      v_waiting.delete();
      v_early_ok.delete();
      short_job  = -1;
      short_last = 0;
      stage_page_ready <= 1'b0;
      stage_free_valid <= '0;
      stage_free_units <= '0;
      first_ar_latency = -1;
      total_jobs_done  = 0;
      n_stale          = 0;
      n_rec_aborted    = 0;
      n_rec_dropped    = 0;
      n_drop_before    = 0;
      n_drops          = 0;
      n_err_done       = 0;
    end else begin
      // Aborts, with the error dones of the same cycle
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (abort[s]) begin
          tabort_t a;
          int c;
          a.cycle   = cycle;
          a.slot    = s;
          a.resps   = '0;
          a.matched = 1'b0;
          a.pos     = longint'(1) << 62;
          for (int p = 0; p < 2; p++) begin
            if (stage_done_valid[p] && !stage_done[p].stale && stage_done[p].resp[1]) begin
              int jdx;
              a.resps[stage_done[p].resp] = 1'b1;
              jdx = unit_job(stage_done[p].side, stage_done[p].unit);
              if (jdx < 0) fail("error done in no block");
              if (int'(jobs[jdx].job.cmd) == s && job_pos(jobs[jdx].job) < a.pos)
                a.pos = job_pos(jobs[jdx].job);
            end
          end
          aborts.push_back(a);
          c = slot_cmd[s];
          if (c >= 0 && cmds[c].abort_cycle < 0) cmds[c].abort_cycle = cycle;
        end
      end

      // Every failing burst aborts its command in the cycle of its done
      for (int p = 0; p < 2; p++) begin
        if (stage_done_valid[p] && !stage_done[p].stale && stage_done[p].resp[1] && abort == '0) begin
          fail("error done without an abort");
        end
      end

      // Landed beats
      for (int p = 0; p < 2; p++) begin
        if (stage_wr_valid[p]) begin
          int s;
          int u;
          int bt;
          s  = stage_wr[p].side;
          u  = 32'(stage_wr[p].offset) >> 8;
          bt = 32'(stage_wr[p].offset[7:6]);
          if (stage_wr[p].offset[5:0] != 0) fail("unaligned landing offset");
          if (u >= int'(RING)) fail("landing offset past the ring");
          if (stage_wr[p].offset[8] != p[0]) fail("beat landed on the other port's half");
          if (w_count[s][u][bt] != 0)
            fail($sformatf("side %0d unit %0d beat %0d written twice", s, u, bt));

          w_count[s][u][bt]++;
          w_cycle[s][u][bt] = cycle;
          w_data[s][u][bt]  = stage_wr[p].data;
          if (window_end < 0) beats_window[p]++;
        end
        if (stage_done_valid[p]) begin
          int s;
          int u;
          s = stage_done[p].side;
          u = stage_done[p].unit;
          if (u >= int'(RING)) fail("done unit past the ring");
          if (stage_done[p].unit[0] != p[0]) fail("done on the other port");
          if (d_count[s][u] != 0) fail($sformatf("side %0d unit %0d done twice", s, u));

          if (stage_done[p].stale && stage_wr_valid[p] && (32'(stage_wr[p].offset) >> 8) == u) begin
            fail("stale done with a written beat");
          end
          d_count[s][u]++;
          d_cycle[s][u] = cycle;
          d_resp[s][u]  = stage_done[p].resp;
          d_stale[s][u] = stage_done[p].stale;
        end
      end

      // Records
      if (stage_page_valid && stage_page_ready) check_record(stage_page);
      stage_page_ready <= ($urandom_range(99) < rec_ready_pct);

      // Frees, in allocation order, after a random delay
      stage_free_valid <= '0;
      for (int s = 0; s < 2; s++) begin
        if (blocks[s].size() > 0) begin
          bit all_done;
          tblk_t b;
          b = blocks[s][0];
          all_done = 1'b1;
          for (int i = 0; i < int'(b.unit_count); i++) begin
            if (d_count[s][(b.unit+i)%RING] == 0 && !unit_skipped(jobs[b.job_idx].job, i))
              all_done = 1'b0;
          end
          // A stale page is freed without its data, as the staging buffer does
          if (jobs[b.job_idx].stale && cut.valid && cycle > cut_cycle + 1) all_done = 1'b1;
          if (all_done && free_wait[s] < 0) free_wait[s] = $urandom_range(free_delay_max);
          if (all_done && free_wait[s] == 0) begin
            check_block(s, b);
            void'(blocks[s].pop_front());
            stage_free_valid[s] <= 1'b1;
            stage_free_units[s] <= 6'(b.unit_count);
            free_wait[s] = -1;
          end else if (free_wait[s] > 0) begin
            free_wait[s]--;
          end
        end
      end

      // Next job short of staging units, and value blocks sent before it
      if (strict_order) begin
        if (rec_idx < jobs.size()) begin
          int unsigned held[2];
          foreach (blocks[s]) begin
            held[s] = 0;
            foreach (blocks[s][b]) held[s] += blocks[s][b].unit_count;
          end
          if (RING - held[0] < jobs[rec_idx].unit_count ||
              RING - held[1] < jobs[rec_idx].unit_count) begin
            short_job  = rec_idx;
            short_last = cycle;
          end
        end
        if (u_dut.blk_valid && (&u_dut.blk_ready) && u_dut.blk.side && v_waiting.size() > 0) begin
          int j;
          j = v_waiting.pop_front();
          v_early_ok[j] = (rec_idx == j + 1) && (short_job == j + 1) &&
                          (short_last + longint'(FREE_LAG) >= cycle);
        end
      end
    end
  end

  // ===========================================================================
  // End of run
  // ===========================================================================

  function automatic void check_order();
    int need[$];
    for (int j = 0; j < rec_idx; j++) begin
      if (jobs[j].issued && first_ar.exists(j)) need.push_back(j);
    end
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < need.size(); i++) begin
        longint k0;
        longint v0;
        k0 = first_ar[need[i]][0][p];
        v0 = first_ar[need[i]][1][p];
        if (k0 >= 0 && v0 >= 0 && v0 < k0) fail($sformatf("job %0d: V before K", need[i]));
        if (i + 1 < need.size()) begin
          longint k1;
          longint v1;
          k1 = first_ar[need[i+1]][0][p];
          v1 = first_ar[need[i+1]][1][p];
          if (k0 >= 0 && k1 >= 0 && k1 < k0) fail("K blocks out of job order");
          if (v0 >= 0 && v1 >= 0 && v1 < v0) fail("V blocks out of job order");
          if (strict_order && k1 >= 0 && v0 >= 0 && v0 < k1 &&
              !(v_early_ok.exists(need[i]) && v_early_ok[need[i]])) begin
            fail($sformatf("job %0d: V issued before the next page's K", need[i]));
          end
        end
        if (i + 2 < need.size()) begin
          longint k2;
          k2 = first_ar[need[i+2]][0][p];
          if (v0 >= 0 && k2 >= 0 && k2 < v0)
            fail($sformatf("job %0d: K ran two pages ahead", need[i]));
        end
      end
    end
  endfunction

  longint last_progress;
  int     last_rec;
  longint last_freed;

  always @(posedge clk) begin
    if (rst_n && cycle > 0) begin
      if (rec_idx != last_rec || total_jobs_done != last_freed) begin
        last_progress = cycle;
        last_rec      = rec_idx;
        last_freed    = total_jobs_done;
      end
      if (cycle - last_progress > 20000) fail("no progress for 20000 cycles");
      if (cycle > max_cycles) fail("cycle limit");

      // Throughput window, page 8 to page n - 8 of the main run
      if (test_name == "main") begin
        if (window_start < 0 && rec_idx > 8 && jobs[8].taken >= 0 && first_ar.exists(8)) begin
          window_start    = cycle;
          beats_window[0] = 0;
          beats_window[1] = 0;
        end
        if (window_end < 0 && total_jobs_done >= int'(n_jobs) - 8) window_end = cycle;
      end

      if (drv_idx == int'(n_jobs) && rec_idx == int'(n_jobs) && blocks[0].size() == 0 &&
          blocks[1].size() == 0 && cl_issued == cl_done && (!reset_mid || reset_done) &&
          mem_outstanding[0] == 0 && mem_outstanding[1] == 0) begin
        for (int s = 0; s < 2; s++) begin
          for (int u = 0; u < int'(RING); u++) begin
            if (d_count[s][u] != 0) fail("stray stage_done");
            for (int bt = 0; bt < 4; bt++) if (w_count[s][u][bt] != 0) fail("stray beat");
          end
        end
        foreach (aborts[i]) if (!aborts[i].matched) fail("abort pulse without an error burst");
        check_order();
        if (test_name == "main") begin
          $display("throughput: port 0 %.3f, port 1 %.3f beats per cycle over %0d cycles",
                   real'(beats_window[0]) / real'(window_end - window_start),
                   real'(beats_window[1]) / real'(window_end - window_start),
                   window_end - window_start);
        end
        $display("first job to first AR: %0d cycles", first_ar_latency);
        $display("jobs %0d, commands %0d, aborts %0d, client reads %0d, cycles %0d", rec_idx,
                 cmds.size(), aborts.size(), cl_done, cycle);
        $display("error bursts %0d, stale bursts %0d, jobs discarded after abort %0d", n_err_done,
                 n_stale, n_rec_aborted);
        $display("FP8 pages issued %0d, bursts skipped as appended rows %0d", fp8_records, n_skipped);
        if (drop_permille != 0) begin
          $display("drops %0d, jobs dropped %0d, jobs of an earlier pass read after a drop %0d",
                   n_drops, n_rec_dropped, n_drop_before);
          if (n_drops < 10 || n_rec_dropped == 0 || n_drop_before == 0) fail("too few drops");
        end
        if (app_pct != 0 && n_skipped == 0) fail("no burst was skipped");
        $display("bursts used after an abort of a later page %0d, drops before the first job %0d",
                 n_kept_after, n_early_drops);
        if (pass_err && (aborts.size() < cmds.size() || n_kept_after < cmds.size()))
          fail("too few earlier pages read after a later page failed");
        if (queued_drop && (n_early_drops < cmds.size() / 2 || n_rec_dropped < 4 * n_early_drops))
          fail("too few jobs dropped before their first job");
        if (test_name == "replay" && replay_busy == 0) fail("no replay met an R beat");
        if (preempt) begin
          $display("cuts %0d: stale records %0d, stale blocks freed %0d, stale bursts landing after the cut %0d, after their units were freed %0d",
                   ep_count, n_stale_recs, n_stale_units, n_stale_late, n_stale_reused);
          $display("first key requests %0d, replays %0d, request to AR at most %0d cycles",
                   n_hoists, n_hoist_replays, hoist_lat_max);
          $display("replay windows opened at most %0d cycles after t + 2, %0d with an R beat waiting",
                   replay_wait_max, replay_busy);
          if (ep_count != int'(episodes)) fail("episodes not all run");
          if (chain) begin
            $display("second first key requests taken in the cycle of the first one's abort %0d",
                     n_chain_met);
            if (n_chain_met != ep_count) fail("a second request missed the first one's abort");
          end else if (n_stale_units == 0 || n_stale_late == 0) begin
            fail("no cut with reads outstanding");
          end
          if (n_hoist_replays == 0) fail("no first key burst replayed");
          if (ar_ready_pct == 100 && hoist_lat_max > 4) fail("first key AR later than 4 cycles");
        end
        if (cmds.size() >= 8 && fp8_records == 0) fail("no FP8 page was issued");
        if (reset_mid) begin
          $display(
              "after reset: first job taken %0d, first client read taken %0d cycles after release",
              first_job_after_reset, first_cl_after_reset);
          if (first_job_after_reset < 0 || first_cl_after_reset < 0)
            fail("no access right after reset");
        end
        $display("TEST PASSED");
        $finish;
      end
    end
  end

  initial begin
    fp8_records           = 0;
    n_hoists              = 0;
    n_hoist_replays       = 0;
    hoist_lat_max         = 0;
    n_stale_recs          = 0;
    n_skipped             = 0;
    replay_windows        = 0;
    replay_wait_max       = 0;
    replay_busy           = 0;
    hoist_last_beat       = -1;
    hoist_other_ar        = -1;
    n_stale_units         = 0;
    n_stale_late          = 0;
    n_stale_reused        = 0;
    ep_h0                 = -1;
    hoist_sent            = 1'b0;
    hoist_addr            = '1;
    first_kaddr           = '1;
    cut_cycle             = 0;
    first_cl_after_reset  = -1;
    first_job_after_reset = -1;
    window_start          = -1;
    window_end            = -1;
    last_progress         = 0;
    last_rec              = 0;
    last_freed            = 0;
    total_jobs_done       = 0;
    beats_window[0]       = 0;
    beats_window[1]       = 0;
    n_early_drops         = 0;
    n_kept_after          = 0;
    n_chain_met           = 0;
    chain_h               = -1;
    chain_first           = 1'b0;
    chain_accept          = -1;
  end

endmodule
