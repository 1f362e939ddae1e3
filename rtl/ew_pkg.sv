// =============================================================================
// ew_pkg.sv
// Shared configuration, descriptor, job and stream types
// =============================================================================

package ew_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned rows;         // query rows per pass
    int unsigned lanes;        // elements per chunk
    int unsigned page_tokens;  // tokens per page
    int unsigned cmd_slots;    // commands in flight
    int unsigned desc_queue;   // descriptor queue depth per class
    int unsigned trk_entries;  // tracker entries per read port
    int unsigned trk_normal;   // entries the normal class may hold per port
    int unsigned stage_bytes;  // staging bytes per side (keys, values)
    int unsigned bt_lines;     // block-table cache lines
    int unsigned susp_slots;   // suspend store slots
    int unsigned job_depth;    // page-job FIFO depth between units
    int unsigned cpl_queue;    // completion records held while the ring is full
    bit          fp8_en;
    bit          append_en;
    bit          tree_en;
  } ew_cfg_t;

  localparam ew_cfg_t EW_CFG_DEFAULT = '{
      rows: 8,
      lanes: 64,
      page_tokens: 16,
      cmd_slots: 4,
      desc_queue: 4,
      trk_entries: 64,
      trk_normal: 60,
      stage_bytes: 32768,
      bt_lines: 8,
      susp_slots: 3,
      job_depth: 8,
      cpl_queue: 4,
      fp8_en: 1'b1,
      append_en: 1'b1,
      tree_en: 1'b1
  };

  localparam ew_cfg_t EW_CFG_MINIMAL = '{
      rows: 8,
      lanes: 64,
      page_tokens: 16,
      cmd_slots: 4,
      desc_queue: 4,
      trk_entries: 64,
      trk_normal: 60,
      stage_bytes: 32768,
      bt_lines: 8,
      susp_slots: 3,
      job_depth: 8,
      cpl_queue: 4,
      fp8_en: 1'b0,
      append_en: 1'b0,
      tree_en: 1'b0
  };

  // Reduced size for proofs and layout trials. Lanes stay at 64 because the
  // chunk width is tied to the 512-bit data path.
  localparam ew_cfg_t EW_CFG_SMALL = '{
      rows: 8,
      lanes: 64,
      page_tokens: 16,
      cmd_slots: 2,
      desc_queue: 2,
      trk_entries: 8,
      trk_normal: 6,
      stage_bytes: 16384,
      bt_lines: 2,
      susp_slots: 3,
      job_depth: 2,
      cpl_queue: 2,
      fp8_en: 1'b0,
      append_en: 1'b0,
      tree_en: 1'b0
  };

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  localparam int EW_ADDR_W = 48;
  localparam int EW_DATA_W = 512;
  localparam int EW_STRB_W = EW_DATA_W / 8;
  localparam int EW_ID_W = 6;
  localparam int EW_CMD_W = 2;  // command slot index
  localparam int EW_PASS_W = 3;  // up to 8 passes of 8 rows
  localparam int EW_LPAGE_W = 13;  // 131,072 tokens in 16-token pages
  localparam int EW_LEN_W = 18;  // context length 1 to 131,072
  localparam int EW_TAG_W = 8;  // read client tag
  localparam int EW_ROWS = 8;  // rows per pass, fixed by the stream types
  localparam int EW_LANES = 64;
  localparam int EW_TOKENS = 16;
  localparam int EW_SCORE_W = 48;  // 16 integer and 32 fraction bits
  localparam int EW_SCORE_FRAC = 32;
  localparam int EW_SUM_W = 47;  // exact aligned product sum S of one score
  localparam int EW_CS_W = 33;  // signed significand of the combined scale cs
  localparam int EW_CS_EXP_W = 10;  // signed exponent of the cs significand LSB
  localparam int EW_PROD_W = EW_CS_W + EW_SUM_W - 1;  // cs x S, signed
  localparam int EW_X40_W = 40;  // q' and p: sign, 8-bit exponent, 31-bit fraction
  localparam int EW_X40_SIG = 32;  // significand bits, hidden bit included
  localparam int EW_WACC_MAN_W = 48;  // wide accumulator: two's complement mantissa
  localparam int EW_WACC_EXP_W = 12;  // wide accumulator: signed exponent of the mantissa LSB
  localparam int EW_M_W = 18;  // integer running maximum
  localparam int EW_STAGE_OFS_W = 15;  // byte offset in one staging side
  localparam int EW_UNIT_W = 7;  // 256-byte units in one staging side

  // ===========================================================================
  // Wide accumulator image
  // ===========================================================================

  // Value man * 2^exp, or NaN when nan is set. Output accumulators, the merge
  // bank and suspend images all hold this format.
  typedef struct packed {
    logic                            nan;
    logic signed [EW_WACC_EXP_W-1:0] exp;
    logic signed [EW_WACC_MAN_W-1:0] man;
  } ew_wacc_t;

  localparam int EW_WACC_W = $bits(ew_wacc_t);
  localparam logic signed [EW_WACC_EXP_W-1:0] EW_WACC_EXP_MIN = {
    1'b1, {(EW_WACC_EXP_W - 1) {1'b0}}
  };

  // ===========================================================================
  // Codes
  // ===========================================================================

  localparam logic [7:0] EW_OP_ATTEND = 8'h01;

  typedef enum logic [1:0] {
    EW_MASK_NONE   = 2'd0,
    EW_MASK_CAUSAL = 2'd1,
    EW_MASK_TREE   = 2'd2
  } ew_mask_mode_e;

  typedef enum logic [2:0] {
    EW_ST_OK        = 3'd0,
    EW_ST_INVALID   = 3'd1,
    EW_ST_PAGEFAULT = 3'd2,
    EW_ST_RDERR     = 3'd3,
    EW_ST_WRERR     = 3'd4
  } ew_status_e;

  // Completion record flag bits
  localparam int EW_CF_NONFINITE = 0;
  localparam int EW_CF_SATURATED = 1;

  // Read clients of the fetch engine (page data is internal to it)
  localparam int EW_CL_DESC = 0;
  localparam int EW_CL_BT = 1;
  localparam int EW_CL_QUERY = 2;
  localparam int EW_CL_SCALE = 3;
  localparam int EW_CL_APPEND = 4;
  localparam int EW_CLIENTS = 5;

  localparam logic [1:0] EW_RESP_OKAY = 2'b00;
  localparam logic [1:0] EW_RESP_SLVERR = 2'b10;
  localparam logic [1:0] EW_RESP_DECERR = 2'b11;

  // ===========================================================================
  // CSR map (byte addresses on the 12-bit AXI4-Lite port)
  // ===========================================================================

  localparam logic [11:0] EW_CSR_ID = 12'h000;
  localparam logic [11:0] EW_CSR_VERSION = 12'h004;
  localparam logic [11:0] EW_CSR_BUILD = 12'h008;
  localparam logic [11:0] EW_CSR_CTRL = 12'h010;
  localparam logic [11:0] EW_CSR_STATUS = 12'h014;
  localparam logic [11:0] EW_CSR_RESUME = 12'h018;
  localparam logic [11:0] EW_CSR_NRING_BASE_LO = 12'h020;
  localparam logic [11:0] EW_CSR_NRING_BASE_HI = 12'h024;
  localparam logic [11:0] EW_CSR_NRING_SIZE = 12'h028;
  localparam logic [11:0] EW_CSR_NRING_HEAD = 12'h02C;
  localparam logic [11:0] EW_CSR_NRING_TAIL = 12'h030;
  localparam logic [11:0] EW_CSR_HRING_BASE_LO = 12'h040;
  localparam logic [11:0] EW_CSR_HRING_BASE_HI = 12'h044;
  localparam logic [11:0] EW_CSR_HRING_SIZE = 12'h048;
  localparam logic [11:0] EW_CSR_HRING_HEAD = 12'h04C;
  localparam logic [11:0] EW_CSR_HRING_TAIL = 12'h050;
  localparam logic [11:0] EW_CSR_CRING_BASE_LO = 12'h060;
  localparam logic [11:0] EW_CSR_CRING_BASE_HI = 12'h064;
  localparam logic [11:0] EW_CSR_CRING_SIZE = 12'h068;
  localparam logic [11:0] EW_CSR_CRING_HEAD = 12'h06C;
  localparam logic [11:0] EW_CSR_CRING_TAIL = 12'h070;
  localparam logic [11:0] EW_CSR_IRQ_STATUS = 12'h080;
  localparam logic [11:0] EW_CSR_IRQ_ENABLE = 12'h084;
  localparam logic [11:0] EW_CSR_ERR_CODE = 12'h090;
  localparam logic [11:0] EW_CSR_ERR_ADDR_LO = 12'h094;
  localparam logic [11:0] EW_CSR_ERR_ADDR_HI = 12'h098;
  localparam logic [11:0] EW_CSR_PART_DEFAULT = 12'h0A0;
  localparam logic [11:0] EW_CSR_STARVE_LIMIT = 12'h0A4;
  localparam logic [11:0] EW_CSR_STARVE_PAGES = 12'h0A8;
  localparam logic [11:0] EW_CSR_STAT_DONE = 12'h0C0;
  localparam logic [11:0] EW_CSR_STAT_ERR = 12'h0C4;
  localparam logic [11:0] EW_CSR_STAT_SAT = 12'h0C8;
  localparam logic [11:0] EW_CSR_STAT_CTRL = 12'h0D0;

  // Statistics copies, LO word of each 64-bit counter (HI at LO + 4)
  localparam logic [11:0] EW_CSR_STAT_BASE = 12'h100;
  localparam logic [11:0] EW_CSR_STAT_CPL_NORMAL = 12'h100;
  localparam logic [11:0] EW_CSR_STAT_CPL_HIGH = 12'h108;
  localparam logic [11:0] EW_CSR_STAT_ERR_INVALID = 12'h110;
  localparam logic [11:0] EW_CSR_STAT_ERR_PAGEFAULT = 12'h118;
  localparam logic [11:0] EW_CSR_STAT_ERR_RDERR = 12'h120;
  localparam logic [11:0] EW_CSR_STAT_ERR_WRERR = 12'h128;
  localparam logic [11:0] EW_CSR_STAT_PREEMPT = 12'h130;
  localparam logic [11:0] EW_CSR_STAT_RESUME = 12'h138;
  localparam logic [11:0] EW_CSR_STAT_RD0_KV_BURSTS = 12'h140;
  localparam logic [11:0] EW_CSR_STAT_RD1_KV_BURSTS = 12'h148;
  localparam logic [11:0] EW_CSR_STAT_RD0_BYTES = 12'h150;
  localparam logic [11:0] EW_CSR_STAT_RD1_BYTES = 12'h158;
  localparam logic [11:0] EW_CSR_STAT_WR_BYTES = 12'h160;
  localparam logic [11:0] EW_CSR_STAT_SAT_ELEMS = 12'h168;
  localparam logic [11:0] EW_CSR_STAT_BUSY = 12'h170;
  localparam logic [11:0] EW_CSR_STAT_STALL_TRACKER = 12'h178;
  localparam logic [11:0] EW_CSR_STAT_STALL_STAGING = 12'h180;
  localparam logic [11:0] EW_CSR_STAT_STALL_OUTPUT = 12'h188;
  localparam logic [11:0] EW_CSR_STAT_HIGH_LAT_MAX = 12'h190;

  // Statistics counter indices, in address order from EW_CSR_STAT_BASE
  localparam int EW_STAT_CPL_NORMAL = 0;
  localparam int EW_STAT_CPL_HIGH = 1;
  localparam int EW_STAT_ERR_INVALID = 2;
  localparam int EW_STAT_ERR_PAGEFAULT = 3;
  localparam int EW_STAT_ERR_RDERR = 4;
  localparam int EW_STAT_ERR_WRERR = 5;
  localparam int EW_STAT_PREEMPT = 6;
  localparam int EW_STAT_RESUME = 7;
  localparam int EW_STAT_RD0_KV_BURSTS = 8;
  localparam int EW_STAT_RD1_KV_BURSTS = 9;
  localparam int EW_STAT_RD0_BYTES = 10;
  localparam int EW_STAT_RD1_BYTES = 11;
  localparam int EW_STAT_WR_BYTES = 12;
  localparam int EW_STAT_SAT_ELEMS = 13;
  localparam int EW_STAT_BUSY = 14;
  localparam int EW_STAT_STALL_TRACKER = 15;
  localparam int EW_STAT_STALL_STAGING = 16;
  localparam int EW_STAT_STALL_OUTPUT = 17;
  localparam int EW_STAT_COUNTERS = 18;

  localparam int EW_STAT_CTRL_SNAPSHOT = 0;
  localparam int EW_STAT_CTRL_CLEAR = 1;

  localparam logic [31:0] EW_ID_VALUE = 32'h4557_5041;
  localparam logic [31:0] EW_VERSION_VALUE = 32'h0001_0001;

  // Options the RTL implements. BUILD and the descriptor check AND these with
  // the configuration's option bits, so an unbuilt path is never advertised.
  localparam bit EW_HAS_FP8 = 1'b1;
  localparam bit EW_HAS_APPEND = 1'b1;
  localparam bit EW_HAS_TREE = 1'b1;

  localparam int EW_IRQ_CPL = 0;  // a completion record was written
  localparam int EW_IRQ_HALT = 1;  // a command ring halted on a read error
  localparam int EW_IRQ_CPL_ERR = 2;  // a completion write failed

  // ===========================================================================
  // Descriptor (decoded from the 128-byte memory image)
  // ===========================================================================

  typedef struct packed {
    logic [15:0]          tag;
    logic [7:0]           opcode;
    logic                 fp8;
    ew_mask_mode_e        mask_mode;
    logic                 window_en;
    logic                 append;
    logic [1:0]           dcode;        // head dimension 64 << dcode
    logic [3:0]           groups;       // G, 1 to 8
    logic [3:0]           tokens;       // T, 1 to 8
    logic [31:0]          len;          // L as written, checked to 131,072
    logic [15:0]          first_page;
    logic [15:0]          part_pages;   // 0 selects the CSR default
    logic [3:0][31:0]     inline_page;
    logic [EW_ADDR_W-1:0] bt_base;
    logic [EW_ADDR_W-1:0] k_base;
    logic [EW_ADDR_W-1:0] v_base;
    logic [EW_ADDR_W-1:0] scale_base;
    logic [EW_ADDR_W-1:0] q_addr;
    logic [EW_ADDR_W-1:0] o_addr;
    logic [EW_ADDR_W-1:0] lse_addr;
    logic [EW_ADDR_W-1:0] app_addr;
    logic [5:0]           page_shift;
    logic [5:0]           scale_shift;
    logic [31:0]          scale_c;      // FP32, already times log2(e)
    logic [31:0]          window;
    logic [7:0][7:0]      tree;         // tree[i][j]: token i sees new token j
    logic [1:0][31:0]     k_inv;        // FP32, [0] first page touched, [1] second
    logic [1:0][31:0]     v_inv;
  } ew_desc_t;

  // Descriptor word indices in the 128-byte image (32-bit little-endian words)
  localparam int EW_DW_HDR = 0;  // tag[15:0] flags[23:16] opcode[31:24]
  localparam int EW_DW_SHAPE = 1;  // G[3:0] T[7:4] dcode[9:8] page_shift[21:16] scale_shift[29:24]
  localparam int EW_DW_LEN = 2;
  localparam int EW_DW_PAGES = 3;  // first_page[15:0] part_pages[31:16]
  localparam int EW_DW_INLINE = 4;  // 4 words
  localparam int EW_DW_BT = 8;  // 64-bit addresses, low word first
  localparam int EW_DW_KBASE = 10;
  localparam int EW_DW_VBASE = 12;
  localparam int EW_DW_SBASE = 14;
  localparam int EW_DW_QADDR = 16;
  localparam int EW_DW_OADDR = 18;
  localparam int EW_DW_LSEADDR = 20;
  localparam int EW_DW_APPADDR = 22;
  localparam int EW_DW_SCALE = 24;
  localparam int EW_DW_WINDOW = 25;
  localparam int EW_DW_TREE = 26;  // 2 words, byte i is row i of the tree mask
  localparam int EW_DW_KINV0 = 28;
  localparam int EW_DW_VINV0 = 29;
  localparam int EW_DW_KINV1 = 30;
  localparam int EW_DW_VINV1 = 31;

  // Flag bits in header byte 2
  localparam int EW_FL_FP8 = 0;
  localparam int EW_FL_MASK = 1;  // two bits
  localparam int EW_FL_WINDOW = 3;
  localparam int EW_FL_APPEND = 4;

  // Command handed from the command processor to the scheduler
  typedef struct packed {
    logic [EW_CMD_W-1:0] slot;
    logic                high;
    ew_desc_t            desc;
  } ew_cmd_t;

  // ===========================================================================
  // Pass request (scheduler to query loader)
  // ===========================================================================

  typedef struct packed {
    logic [EW_CMD_W-1:0]  cmd;
    logic [EW_PASS_W-1:0] pass;
    logic [3:0]           rows;       // rows in this pass, 1 to 8
    logic [2:0]           tok0;       // query token of the pass's first row
    logic [2:0]           head0;      // head of the pass's first row
    logic [3:0]           groups;
    logic [3:0]           tokens;
    logic [1:0]           dcode;
    logic [EW_LEN_W-1:0]  len;
    ew_mask_mode_e        mask_mode;
    logic                 window_en;
    logic [EW_LEN_W-1:0]  window;     // clamped to 2^17
    logic [7:0][7:0]      tree;
    logic [31:0]          scale_c;
    logic [EW_ADDR_W-1:0] q_addr;     // already offset to the pass's first row
  } ew_pass_t;

  // Pass held in the query store (query loader to score array)
  typedef struct packed {
    logic [EW_CMD_W-1:0]  cmd;
    logic [EW_PASS_W-1:0] pass;
    logic [3:0]           rows;
    ew_status_e           err;         // read error on the query
    logic [31:0]          err_detail;
    logic [31:0]          scale_c;     // FP32 softmax scale c
  } ew_qinfo_t;

  // Combined scale cs of one page (score array)
  typedef struct packed {
    logic signed [EW_CS_W-1:0]     mult;       // sign and significand, zero when zero or nonfinite
    logic signed [EW_CS_EXP_W-1:0] exp;        // weight of the significand LSB
    logic                          nonfinite;  // c or the page's K scale is NaN or infinity
  } ew_cscale_t;

  // ===========================================================================
  // Page job (scheduler, walker, fetch, staging, compute)
  // ===========================================================================

  typedef struct packed {
    logic [EW_CMD_W-1:0]   cmd;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] part;
    logic [EW_LPAGE_W-1:0] lpage;
    logic [EW_LPAGE_W-1:0] lpage_end;       // last page of the pass
    logic [31:0]           ppage;
    logic                  ppage_ok;        // translated (inline page or walker)
    logic [3:0]            tok_lo;          // first token any row can see
    logic [3:0]            tok_hi;          // last token below L
    logic                  cmd_first;       // first job of the command
    logic                  part_first;
    logic                  part_last;
    logic                  pass_last;       // last job of the pass
    logic                  cmd_last;        // last job of the command
    logic                  high;
    logic [1:0]            dcode;
    logic                  fp8;
    logic [3:0]            rows;            // rows in this pass
    logic [EW_ADDR_W-1:0]  bt_base;
    logic [EW_ADDR_W-1:0]  k_base;
    logic [EW_ADDR_W-1:0]  v_base;
    logic [EW_ADDR_W-1:0]  scale_base;
    logic [5:0]            page_shift;
    logic [5:0]            scale_shift;
    logic [EW_ADDR_W-1:0]  o_addr;          // already offset to the pass's first row
    logic [EW_ADDR_W-1:0]  lse_addr;        // already offset to the pass's first row
    ew_status_e            err;             // first error seen on this command
    logic [31:0]           err_detail;
    logic                  susp;            // suspend marker, carries no page
    logic                  resume;          // first job of a resumed task
    logic [1:0]            susp_slot;       // store slot of the accumulator image
    logic                  susp_bank;       // a merge bank image is stored too
    logic [1:0]            susp_bank_slot;
    logic                  app_here;        // page holds appended tokens
    logic [3:0]            app_tok;         // first appended token of the page
    logic [2:0]            app_row;         // append row of app_tok
  } ew_job_t;

  // ===========================================================================
  // Preemption
  // ===========================================================================

  // Suspend point of the running normal task, fixed by the output array
  typedef struct packed {
    logic                  valid;
    logic                  none;       // no page of cmd reached the output array
    logic                  kept;       // the store already holds this cut's images
    logic [EW_CMD_W-1:0]   cmd;
    logic [EW_PASS_W-1:0]  pass;
    logic [EW_LPAGE_W-1:0] part;
    logic [EW_LPAGE_W-1:0] lpage;
    logic                  part_last;
    logic                  pass_last;
    logic                  cmd_last;
  } ew_cut_t;

  // First key burst of a high command, read ahead of its page job
  typedef struct packed {
    logic [EW_CMD_W-1:0]  cmd;
    logic [EW_ADDR_W-1:0] addr;
  } ew_hoist_t;

  // A job after the cut, or the marker, of the suspended command
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_stale(input ew_cut_t cut, input ew_job_t job);
    logic after;
    after = (job.pass > cut.pass) || ((job.pass == cut.pass) && (job.lpage > cut.lpage));
    return cut.valid && !job.high && (job.cmd == cut.cmd) && (job.susp || cut.none || after);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Read client port of the fetch engine
  // ===========================================================================

  typedef struct packed {
    logic [EW_ADDR_W-1:0] addr;
    logic [1:0]           len;   // beats - 1, at most four beats
    logic [EW_TAG_W-1:0]  tag;
  } ew_rd_req_t;

  typedef struct packed {
    logic [EW_TAG_W-1:0]  tag;
    logic [1:0]           beat;
    logic                 last;
    logic [1:0]           resp;
    logic [EW_DATA_W-1:0] data;
  } ew_rd_rsp_t;

  // ===========================================================================
  // Fetch engine to staging buffer
  // ===========================================================================

  // One landed beat (one per read port per cycle)
  typedef struct packed {
    logic                      side;    // 0 keys, 1 values
    logic [EW_STAGE_OFS_W-1:0] offset;  // byte offset, 64-byte aligned
    logic [EW_DATA_W-1:0]      data;
  } ew_stage_wr_t;

  // One finished page burst (one per read port per cycle)
  typedef struct packed {
    logic                 side;
    logic [EW_UNIT_W-1:0] unit;   // 256-byte unit index
    logic [1:0]           resp;
    logic                 stale;  // beats were dropped, the unit holds no data
  } ew_stage_done_t;

  // A page whose reads have been issued, in page-job order
  typedef struct packed {
    ew_job_t              job;
    logic [EW_UNIT_W-1:0] k_unit;      // first 256-byte unit of the key block
    logic [EW_UNIT_W-1:0] v_unit;
    logic [5:0]           unit_count;  // 256-byte units per block, 0 when nothing was read
  } ew_stage_page_t;

  // ===========================================================================
  // Compute streams
  // ===========================================================================

  typedef logic [EW_LANES-1:0][15:0] ew_chunk_t;  // 64 BF16 elements

  typedef struct packed {
    ew_job_t    job;
    logic [3:0] tok;
    logic [1:0] chunk;
    logic       tok_end;  // last chunk of the token
    logic       nodata;   // data is zero and every row treats the token as masked
    logic [7:0] kexp;     // largest key exponent field of the token
    ew_chunk_t  data;
  } ew_kchunk_t;

  typedef struct packed {
    ew_job_t    job;
    logic [3:0] tok;
    logic [1:0] chunk;
    logic       tok_end;
    logic       nodata;
    ew_chunk_t  data;
  } ew_vchunk_t;

  typedef struct packed {
    ew_job_t                            job;
    logic [3:0]                         tok;
    logic [EW_ROWS-1:0][EW_SCORE_W-1:0] score;      // signed, 32 fraction bits
    logic [EW_ROWS-1:0]                 vis;        // row sees this token
    logic [EW_ROWS-1:0]                 nonfinite;  // nonfinite key or query in this row
  } ew_score_t;

  typedef struct packed {
    ew_job_t                          job;
    logic [3:0]                       tok;
    logic [EW_ROWS-1:0][EW_X40_W-1:0] p;        // X40, zero for masked or flushed tokens
    logic [EW_ROWS-1:0]               vis;
    logic [EW_ROWS-1:0][7:0]          rescale;  // right shift of the exponent, 255 clears
  } ew_prob_t;

  typedef struct packed {
    ew_job_t                        job;
    logic [EW_ROWS-1:0][EW_M_W-1:0] m;        // signed integer running maximum
    logic [EW_ROWS-1:0]             m_valid;  // row saw at least one token
    logic [EW_ROWS-1:0][31:0]       l;        // FP32 running sum
    logic [EW_ROWS-1:0]             nan;      // row output is NaN
  } ew_rowstate_t;

  typedef struct packed {
    ew_job_t                 job;
    logic [2:0]              row;
    logic [1:0]              acc;
    logic                    last;  // last beat of the pass
    ew_wacc_t [EW_LANES-1:0] data;
  } ew_drain_t;

  // ===========================================================================
  // Write path
  // ===========================================================================

  typedef enum logic [1:0] {
    EW_WR_DATA = 2'd0,  // one beat of output or LSE data
    EW_WR_END = 2'd1,  // the command has no further writes
    EW_WR_APP_END = 2'd2  // the append has no further writes
  } ew_wr_kind_e;

  typedef struct packed {
    ew_wr_kind_e          kind;
    logic [EW_CMD_W-1:0]  cmd;
    logic [EW_ADDR_W-1:0] addr;       // address of this beat, 64-byte aligned
    logic                 first;      // first beat of a burst
    logic                 last;       // last beat of a burst
    logic [1:0]           len;        // beats - 1 of the burst
    logic [EW_STRB_W-1:0] strb;
    logic [EW_DATA_W-1:0] data;
    ew_status_e           status;     // on EW_WR_END
    logic [31:0]          detail;     // on EW_WR_END, or row order of an append beat
    logic [7:0]           flags;
    logic [31:0]          sat_count;  // on EW_WR_APP_END
  } ew_wr_req_t;

  // ===========================================================================
  // Append writer
  // ===========================================================================

  // Quantized append row data for the staging buffer's append store. Byte k of
  // data is byte 64 x beat + k of the quantized row.
  typedef struct packed {
    logic                 side;  // 0 keys, 1 values
    logic                 high;  // store of the command's class
    logic [2:0]           row;   // append row, 0 to T - 1
    logic [2:0]           beat;  // 64-byte beat of the quantized row
    logic [1:0]           half;  // 32-byte halves written
    logic [EW_DATA_W-1:0] data;
  } ew_app_wr_t;

  // The class's append store holds every row of cmd, or the append failed
  typedef struct packed {
    logic                high;
    logic [EW_CMD_W-1:0] cmd;
    logic                fail;
  } ew_app_ready_t;

  // Command finished, all B responses in (write path to command processor)
  typedef struct packed {
    logic [EW_CMD_W-1:0] cmd;
    ew_status_e          status;
    logic [31:0]         detail;
    logic [7:0]          flags;
    logic [31:0]         sat_count;
  } ew_done_t;

  // Completion record write (command processor to write path)
  typedef struct packed {
    logic [EW_ADDR_W-1:0] addr;    // 32-byte aligned
    logic [255:0]         record;
  } ew_rec_t;

  // ===========================================================================
  // FP helpers
  // ===========================================================================

  // These look at the exponent field only, so the other bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bf16_nonfinite(input logic [15:0] x);
    return &x[14:7];
  endfunction

  function automatic logic fp32_nonfinite(input logic [31:0] x);
    return &x[30:23];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Head dimension in elements and in 64-element chunks
  function automatic int unsigned dim_of(input logic [1:0] dcode);
    return 64 << dcode;
  endfunction

  function automatic logic [2:0] chunks_of(input logic [1:0] dcode);
    return 3'd1 << dcode;
  endfunction

  // Sum of two wide accumulator images, rounded down to the coarser operand.
  // An operand with three unequal top bits is shifted at least once, so the
  // sum never overflows. An operand at zero leaves the exponent to the other
  // one, so a partial that cancelled exactly does not floor a small partial
  // beside it.
  function automatic ew_wacc_t wacc_add(input ew_wacc_t x, input ew_wacc_t y);
    localparam int DiffW = EW_WACC_EXP_W + 2;
    logic signed [DiffW-1:0] distance;
    logic signed [DiffW-1:0] x_step;
    logic signed [DiffW-1:0] y_step;
    logic signed [DiffW-1:0] x_shift;
    logic signed [DiffW-1:0] y_shift;
    logic        [      5:0] x_clamped;
    logic        [      5:0] y_clamped;
    logic                    x_big;
    logic                    y_big;
    logic                    x_wins;
    ew_wacc_t                sum;
    x_big    = (x.man[EW_WACC_MAN_W-1-:3] != 3'b000) && (x.man[EW_WACC_MAN_W-1-:3] != 3'b111);
    y_big    = (y.man[EW_WACC_MAN_W-1-:3] != 3'b000) && (y.man[EW_WACC_MAN_W-1-:3] != 3'b111);
    x_step   = $signed(DiffW'(x_big));
    y_step   = $signed(DiffW'(y_big));
    distance = DiffW'($signed(x.exp)) - DiffW'($signed(y.exp));
    if ((x.man == '0) != (y.man == '0)) begin
      x_wins = (y.man == '0);
    end else begin
      x_wins = (distance + x_step - y_step) >= 0;
    end
    sum     = '0;
    sum.nan = x.nan || y.nan;
    if (x_wins) begin
      x_shift = x_step;
      y_shift = distance + x_step;
      sum.exp = x.exp + EW_WACC_EXP_W'(x_big);
    end else begin
      x_shift = y_step - distance;
      y_shift = y_step;
      sum.exp = y.exp + EW_WACC_EXP_W'(y_big);
    end
    x_clamped = (x_shift > 63) ? 6'd63 : x_shift[5:0];
    y_clamped = (y_shift > 63) ? 6'd63 : y_shift[5:0];
    sum.man   = ($signed(x.man) >>> x_clamped) + ($signed(y.man) >>> y_clamped);
    return sum;
  endfunction

endpackage
