// =============================================================================
// ew_kv_fetch_pkg.sv
// KV fetch engine internal types
// =============================================================================

package ew_kv_fetch_pkg;

  import ew_pkg::*;

  localparam int EW_CL_W = $clog2(EW_CLIENTS);
  localparam int EW_SLOTS = 1 << EW_CMD_W;
  localparam int EW_BURST_B = 256;  // bytes per page burst and staging unit
  localparam int EW_POS_W = EW_PASS_W + EW_LPAGE_W;  // page position in job order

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
    logic [5:0]            skip_lo;     // units skip_lo to skip_hi - 1 are appended rows
    logic [5:0]            skip_hi;
  } ew_fetch_blk_t;

  // Landing place of one outstanding burst. A client read keeps its client
  // and tag in the lpage bits, which only page bursts use.
  typedef struct packed {
    logic                  page;
    logic                  high;
    logic                  side;
    logic [EW_UNIT_W-1:0]  unit;
    logic [EW_CMD_W-1:0]   cmd;
    logic                  stale;
    logic                  drop;    // cut off by a suspend, beats and done discarded
    logic                  hoist;   // first key burst into the read-ahead buffer
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] lpage;
    logic [1:0]            beat;
    logic [1:0]            resp;
  } ew_trk_entry_t;

  localparam int EW_TRK_CLIENT_W = EW_CL_W + EW_TAG_W;

  function automatic logic [EW_LPAGE_W-1:0] trk_client_bits(input logic [EW_CL_W-1:0] client,
                                                            input logic [EW_TAG_W-1:0] tag);
    return EW_LPAGE_W'({client, tag});
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EW_CL_W-1:0] trk_client(input ew_trk_entry_t entry);
    return entry.lpage[EW_TAG_W+:EW_CL_W];
  endfunction

  function automatic logic [EW_TAG_W-1:0] trk_tag(input ew_trk_entry_t entry);
    return entry.lpage[EW_TAG_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Page data at or after the failing page of an abort, in job order. Pages
  // before it, in an earlier pass or earlier in the same pass, stay in use.
  function automatic logic abort_hit(
      input logic [EW_SLOTS-1:0] abort, input logic [EW_SLOTS-1:0][EW_POS_W-1:0] abort_pos,
      input logic [EW_CMD_W-1:0] cmd, input logic [EW_PASS_W-1:0] pass,
      input logic [EW_LPAGE_W-1:0] lpage);
    return abort[cmd] && ({pass, lpage} >= abort_pos[cmd]);
  endfunction

  // The same test against the two ports' failing pages. Only two pages can
  // fail in one cycle, so a burst compares with one of them, chosen by its
  // command, instead of with one position per command.
  function automatic logic kill_hit(
      input logic [EW_SLOTS-1:0] abort, input logic [EW_SLOTS-1:0] abort_port,
      input logic [1:0][EW_POS_W-1:0] kill_pos, input logic [EW_CMD_W-1:0] cmd,
      input logic [EW_PASS_W-1:0] pass, input logic [EW_LPAGE_W-1:0] lpage);
    return abort[cmd] && ({pass, lpage} >= kill_pos[abort_port[cmd]]);
  endfunction

  // ===========================================================================
  // Bursts wholly within appended rows
  // ===========================================================================

  // A token is 2^(7 + dcode - fp8) bytes. The skipped units start at the
  // first appended byte rounded up to a unit and end at the last appended
  // byte rounded down, so an empty range has skip_lo >= skip_hi.
  function automatic logic [5:0] app_skip_lo(input logic app_here, input logic [3:0] app_tok,
                                             input logic [1:0] dcode, input logic fp8);
    logic [13:0] first_byte;
    first_byte = 14'(app_tok) << (4'd7 + 4'(dcode) - 4'(fp8));
    return app_here ? 6'((first_byte + 14'd255) >> 8) : 6'd0;
  endfunction

  function automatic logic [5:0] app_skip_hi(input logic app_here, input logic [3:0] tok_hi,
                                             input logic [1:0] dcode, input logic fp8);
    logic [13:0] end_byte;
    end_byte = (14'(tok_hi) + 14'd1) << (4'd7 + 4'(dcode) - 4'(fp8));
    return app_here ? 6'(end_byte >> 8) : 6'd0;
  endfunction

endpackage
