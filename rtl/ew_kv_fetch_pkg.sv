// =============================================================================
// ew_kv_fetch_pkg.sv
// KV fetch engine internal types
// =============================================================================

package ew_kv_fetch_pkg;

  import ew_pkg::*;

  localparam int EW_CL_W = $clog2(EW_CLIENTS);
  localparam int EW_SLOTS = 1 << EW_CMD_W;
  localparam int EW_BURST_B = 256;  // bytes per page burst and staging unit

  // One K or V block queued for issue, split over both ports by address bit 8
  typedef struct packed {
    logic                  side;
    logic [EW_CMD_W-1:0]   cmd;
    logic                  high;
    logic                  stale;
    logic                  skip;        // first key burst already read ahead
    logic                  drop;        // after the cut, issues nothing
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
    logic [EW_ADDR_W-1:0]  addr;
    logic [EW_UNIT_W-1:0]  unit;
    logic [5:0]            unit_count;
  } ew_fetch_blk_t;

  // Landing place of one outstanding burst
  typedef struct packed {
    logic                  page;
    logic [EW_CL_W-1:0]    client;
    logic [EW_TAG_W-1:0]   tag;
    logic                  high;
    logic                  side;
    logic [EW_UNIT_W-1:0]  unit;
    logic [EW_CMD_W-1:0]   cmd;
    logic                  stale;
    logic                  drop;    // cut off by a suspend, beats and done discarded
    logic                  hoist;   // first key burst into the read-ahead buffer
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
    logic [1:0]            len;
    logic [1:0]            beat;
    logic [1:0]            resp;
  } ew_trk_entry_t;

  // Page data of a job after the cut
  function automatic logic cut_drop(
      input ew_cut_t cut, input logic high, input logic [EW_CMD_W-1:0] cmd,
      input logic [EW_PASS_W-1:0] pass, input logic [EW_LPAGE_W-1:0] lpage);
    ew_job_t job;
    job       = '0;
    job.high  = high;
    job.cmd   = cmd;
    job.pass  = pass;
    job.lpage = lpage;
    return job_stale(cut, job);
  endfunction

endpackage
