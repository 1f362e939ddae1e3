// =============================================================================
// ew_stats.sv
// Statistics counters, snapshot copies and latency maximum
// =============================================================================

module ew_stats
  import ew_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Completion records
    input logic        retire_i,
    input logic        retire_high_i,
    input logic [ 7:0] retire_status_i,
    input logic [31:0] retire_sat_i,

    // Scheduler
    input logic preempt_i,
    input logic resume_i,

    // Port handshakes, [0] is m_axi_rd0
    input logic [1:0] rd_kv_burst_i,
    input logic [1:0] rd_beat_i,
    input logic       wr_beat_i,

    // Occupancy and stalls
    input logic busy_i,
    input logic stall_tracker_i,
    input logic stall_staging_i,
    input logic stall_output_i,

    // High-class first key reads
    input logic                              accept_high_i,
    input logic [EW_CMD_W-1:0]               accept_slot_i,
    input logic [         1:0]               key_issue_i,
    input logic [         1:0][EW_CMD_W-1:0] key_issue_slot_i,
    input logic                              slot_free_i,
    input logic [EW_CMD_W-1:0]               free_slot_i,

    // Snapshot, clear and read
    input  logic        snapshot_i,
    input  logic        clear_i,
    input  logic [11:2] rd_addr_i,
    output logic [31:0] rd_data_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int COUNTERS = EW_STAT_COUNTERS;
  localparam int COUNT_W = 64;
  localparam int AMOUNT_W = 32;
  localparam int TIMER_W = 32;
  localparam int SLOTS = 1 << EW_CMD_W;
  localparam int WORDS = 64;

  localparam logic [AMOUNT_W-1:0] BEAT_BYTES = 32'd64;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;

  // The check stage flags a descriptor three cycles after its last R beat at
  // the port, so a timer starts at 4 to count from that beat.
  localparam int ACCEPT_LAG = 3;
  localparam logic [TIMER_W-1:0] TIMER_START = TIMER_W'(ACCEPT_LAG + 1);

  // ===========================================================================
  // Events
  // ===========================================================================

  // Events are registered once, so port inputs see only a flop
  logic [COUNTERS-1:0] event_now;
  logic [COUNTERS-1:0] event_q;
  logic [AMOUNT_W-1:0] sat_q;

  function automatic logic retire_with(input logic [7:0] status, input ew_status_e code);
    return status == 8'(code);
  endfunction

  always_comb begin
    event_now                        = '0;
    event_now[EW_STAT_CPL_NORMAL]    = retire_i && !retire_high_i;
    event_now[EW_STAT_CPL_HIGH]      = retire_i && retire_high_i;
    event_now[EW_STAT_ERR_INVALID]   = retire_i && retire_with(retire_status_i, EW_ST_INVALID);
    event_now[EW_STAT_ERR_PAGEFAULT] = retire_i && retire_with(retire_status_i, EW_ST_PAGEFAULT);
    event_now[EW_STAT_ERR_RDERR]     = retire_i && retire_with(retire_status_i, EW_ST_RDERR);
    event_now[EW_STAT_ERR_WRERR]     = retire_i && retire_with(retire_status_i, EW_ST_WRERR);
    event_now[EW_STAT_PREEMPT]       = preempt_i;
    event_now[EW_STAT_RESUME]        = resume_i;
    event_now[EW_STAT_RD0_KV_BURSTS] = rd_kv_burst_i[0];
    event_now[EW_STAT_RD1_KV_BURSTS] = rd_kv_burst_i[1];
    event_now[EW_STAT_RD0_BYTES]     = rd_beat_i[0];
    event_now[EW_STAT_RD1_BYTES]     = rd_beat_i[1];
    event_now[EW_STAT_WR_BYTES]      = wr_beat_i;
    event_now[EW_STAT_SAT_ELEMS]     = retire_i && (retire_sat_i != '0);
    event_now[EW_STAT_BUSY]          = busy_i;
    event_now[EW_STAT_STALL_TRACKER] = stall_tracker_i;
    event_now[EW_STAT_STALL_STAGING] = stall_staging_i;
    event_now[EW_STAT_STALL_OUTPUT]  = stall_output_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      sat_q   <= '0;
    end else begin
      event_q <= event_now;
      sat_q   <= retire_sat_i;
    end
  end

  // ===========================================================================
  // Counters and copies
  // ===========================================================================

  logic [COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic [COUNTERS-1:0][COUNT_W-1:0] copy_q;

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [AMOUNT_W-1:0] amount;
    logic [ COUNT_W-1:0] step;
    logic [   COUNT_W:0] sum;

    if ((i == EW_STAT_RD0_BYTES) || (i == EW_STAT_RD1_BYTES) || (i == EW_STAT_WR_BYTES)) begin : g_bytes
      assign amount = BEAT_BYTES;
    end else if (i == EW_STAT_SAT_ELEMS) begin : g_sat
      assign amount = sat_q;
    end else begin : g_one
      assign amount = AMOUNT_W'(1);
    end

    assign step = event_q[i] ? COUNT_W'(amount) : '0;
    assign sum  = {1'b0, count_q[i]} + {1'b0, step};

    // A clear keeps this cycle's event, so nothing is lost across it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
        copy_q[i]  <= '0;
      end else begin
        if (clear_i) begin
          count_q[i] <= step;
        end else begin
          count_q[i] <= sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
        end
        if (snapshot_i) begin
          copy_q[i] <= count_q[i];
        end
      end
    end
  end

  // ===========================================================================
  // High-class first key read latency
  // ===========================================================================

  logic [  SLOTS-1:0]              run_q;
  logic [  SLOTS-1:0][TIMER_W-1:0] timer_q;
  logic [        1:0]              lat_valid_q;
  logic [        1:0][TIMER_W-1:0] lat_q;
  logic [TIMER_W-1:0]              lat_max_q;
  logic [TIMER_W-1:0]              lat_copy_q;

  for (genvar s = 0; s < SLOTS; s++) begin : g_timer
    logic start;
    logic hit;
    logic stop;

    assign start = accept_high_i && (accept_slot_i == EW_CMD_W'(s));
    assign hit   = (key_issue_i[0] && (key_issue_slot_i[0] == EW_CMD_W'(s)))
                   || (key_issue_i[1] && (key_issue_slot_i[1] == EW_CMD_W'(s)));
    assign stop = hit || (slot_free_i && (free_slot_i == EW_CMD_W'(s)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q[s]   <= 1'b0;
        timer_q[s] <= '0;
      end else begin
        if (start) begin
          run_q[s]   <= 1'b1;
          timer_q[s] <= TIMER_START;
        end else begin
          if (stop) begin
            run_q[s] <= 1'b0;
          end
          if (run_q[s] && (timer_q[s] != TIMER_MAX)) begin
            timer_q[s] <= timer_q[s] + 1'b1;
          end
        end
      end
    end
  end

  // Latency at the AR handshake, one per port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_valid_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        lat_valid_q[p] <= key_issue_i[p] && run_q[key_issue_slot_i[p]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      lat_q[p] <= timer_q[key_issue_slot_i[p]];
    end
  end

  // Larger of the two ports, then against the held maximum
  logic [TIMER_W-1:0] lat_pick;
  logic [TIMER_W-1:0] lat_base;
  logic               lat_more;

  assign lat_pick = (lat_valid_q[1] && (!lat_valid_q[0] || (lat_q[1] > lat_q[0]))) ? lat_q[1] :
      lat_q[0];
  assign lat_base = clear_i ? '0 : lat_max_q;
  assign lat_more = (|lat_valid_q) && (lat_pick > lat_base);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_max_q  <= '0;
      lat_copy_q <= '0;
    end else begin
      lat_max_q <= lat_more ? lat_pick : lat_base;
      if (snapshot_i) begin
        lat_copy_q <= lat_max_q;
      end
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  // Word i of the block is counter i / 2, LO word first, and the latency
  // maximum follows the last counter
  logic [WORDS-1:0][31:0] words;

  always_comb begin
    words = '0;
    for (int i = 0; i < COUNTERS; i++) begin
      words[2*i]   = copy_q[i][31:0];
      words[2*i+1] = copy_q[i][63:32];
    end
    words[2*COUNTERS] = lat_copy_q;
  end

  assign rd_data_o = (rd_addr_i[11:8] == EW_CSR_STAT_BASE[11:8]) ? words[rd_addr_i[7:2]] : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_latency_word :
  assert property (@(posedge clk_i) ((EW_CSR_STAT_HIGH_LAT_MAX - EW_CSR_STAT_BASE) == 12'(8 * COUNTERS)));
  a_copy_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !snapshot_i |=> $stable(
      copy_q
  ) && $stable(
      lat_copy_q
  ));
  a_max_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> lat_max_q >= $past(
      lat_max_q
  ));
  a_slot_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_high_i |-> !run_q[accept_slot_i]);
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter_checks
    a_count_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> count_q[i] >= $past(
        count_q[i]
    ));
  end
  for (genvar s = 0; s < SLOTS; s++) begin : g_timer_checks
    a_timer_started :
    assert property (@(posedge clk_i) disable iff (!rst_ni) run_q[s] |-> timer_q[s] >= TIMER_START);
  end
`endif

endmodule
