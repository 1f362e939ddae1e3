// =============================================================================
// ew_softmax_pkg.sv
// Online-softmax unit internal types
// =============================================================================

package ew_softmax_pkg;

  import ew_pkg::*;

  localparam int EW_TOK_W = $clog2(EW_TOKENS);
  localparam int EW_SHIFT_W = 8;  // page rescale, saturating at 255
  localparam int EW_MERGE_W = EW_WACC_EXP_W + 1;

  typedef logic [EW_ROWS-1:0][EW_SCORE_W-1:0] ew_score_row_t;

  // Page state handed from the write side to the read side
  typedef struct packed {
    ew_job_t                            job;
    logic [EW_ROWS-1:0][EW_M_W-1:0]     m;
    logic [EW_ROWS-1:0]                 m_valid;
    logic [EW_ROWS-1:0][EW_SHIFT_W-1:0] shift;
    logic [EW_ROWS-1:0]                 nan;
    logic [31:0]                        vscale;
  } ew_page_meta_t;

  // Merge of a finished partition into the bank, with the bank state after it
  typedef struct packed {
    logic [EW_ROWS-1:0]                 part_seen;
    logic [EW_ROWS-1:0]                 bank_seen;
    logic [EW_ROWS-1:0][EW_MERGE_W-1:0] bank_shift;
    logic [EW_ROWS-1:0][EW_MERGE_W-1:0] part_shift;
    logic                               merge_any;
    logic [EW_ROWS-1:0][EW_M_W-1:0]     bank_m;
    logic [EW_ROWS-1:0]                 bank_valid;
  } ew_merge_code_t;

endpackage
