// =============================================================================
// tb_out_array.sv
// Unit testbench of the output array with merge and finalize
// =============================================================================

module tb_out_array;
  import ew_pkg::*;

  // ===========================================================================
  // Model glue
  // ===========================================================================

  import "DPI-C" function void oa_reset();
  import "DPI-C" function void oa_pass_begin(
    input int cmd,
    input int dcode,
    input int rows,
    input longint o_addr,
    input longint lse_addr,
    input int cmd_last
  );
  import "DPI-C" function void oa_page_shift(
    input int row,
    input int shift
  );
  import "DPI-C" function void oa_page_begin();
  import "DPI-C" function void oa_stage_p(
    input int row,
    input longint p,
    input int vis
  );
  import "DPI-C" function void oa_stage_v(
    input int e,
    input int v
  );
  import "DPI-C" function void oa_token(input int tok);
  import "DPI-C" function void oa_row_state(
    input int row,
    input int unsigned l,
    input int m,
    input int m_valid,
    input int nan
  );
  import "DPI-C" function void oa_pass_end(
    input int err,
    input int detail
  );
  import "DPI-C" function int oa_check(
    input int kind,
    input int cmd,
    input longint addr,
    input int first,
    input int last,
    input int len,
    input bit [63:0] strb,
    input bit [511:0] data,
    input int status,
    input int detail,
    input int flags
  );
  import "DPI-C" function int oa_check_drain(
    input int row,
    input int acc,
    input bit [EW_LANES*EW_WACC_W-1:0] data
  );
  import "DPI-C" function void oa_part_code(
    input int row,
    input int part_seen,
    input int bank_seen,
    input int bank_shift,
    input int part_shift
  );
  import "DPI-C" function void oa_part_end(input int pass_last);
  import "DPI-C" function int oa_bank_written(input int row);
  import "DPI-C" function void oa_merge_counts();
  import "DPI-C" function int oa_pending();
  import "DPI-C" function int oa_drains_pending();
  import "DPI-C" function int oa_limits();
  import "DPI-C" function int oa_merge_limits();

  localparam int ROWS = EW_ROWS;
  localparam int TOKENS = EW_TOKENS;
  localparam int LANES = EW_LANES;
  localparam longint WATCHDOG = 300000;

  logic         clk;
  logic         rst_n;

  logic         prob_valid;
  logic         prob_ready;
  ew_prob_t     prob;
  logic         val_valid;
  logic         val_ready;
  ew_vchunk_t   val;
  logic         drain_valid;
  logic         drain_ready;
  ew_drain_t    drain;
  logic         rowst_valid;
  logic         rowst_ready;
  ew_rowstate_t rowst;
  logic         wr_valid;
  logic         wr_ready;
  ew_wr_req_t   wr;

  // Partition merge terms, held with the probabilities
  typedef struct packed {
    logic [ROWS-1:0]                  part_seen;
    logic [ROWS-1:0]                  bank_seen;
    logic [ROWS-1:0][EW_WACC_EXP_W:0] bank_shift;
    logic [ROWS-1:0][EW_WACC_EXP_W:0] part_shift;
  } side_t;

  side_t                                   side;

  // Suspend point and the suspend store
  logic                                    susp_req;
  logic         [EW_CMD_W-1:0]             susp_cmd;
  logic                                    cut_clear;
  ew_cut_t                                 cut;
  logic                                    marker_done;
  logic                                    page_done;
  ew_job_t                                 page_done_job;
  logic                                    restore_req_valid;
  logic                                    restore_req_ready;
  ew_job_t                                 restore_req;
  logic                                    restore_valid;
  logic                                    restore_ready;
  logic                                    restore_bank;
  logic                                    restore_last;
  logic         [         2:0]             restore_row;
  logic         [         1:0]             restore_acc;
  ew_wacc_t     [   LANES-1:0]             restore_data;
  ew_status_e                              restore_err;
  logic         [        31:0]             restore_detail;
  logic                                    marker_fail;
  logic                                    susp_valid;
  logic                                    susp_ready;
  ew_drain_t                               susp_beat;
  logic                                    susp_rowst_valid;
  logic                                    susp_rowst_ready;
  ew_rowstate_t                            susp_rowst;
  logic         [    ROWS-1:0][EW_M_W-1:0] susp_bank_m;
  logic         [    ROWS-1:0][      31:0] susp_bank_l;
  logic         [    ROWS-1:0]             susp_bank_seen;
  logic                                    save_done;
  logic         [         1:0]             save_slot;
  logic                                    save_bank;
  logic         [         1:0]             save_bank_slot;
  logic                                    held_valid;
  ew_rowstate_t                            held_rowst;
  logic         [    ROWS-1:0][EW_M_W-1:0] held_bank_m;
  logic         [    ROWS-1:0][      31:0] held_bank_l;
  logic         [    ROWS-1:0]             held_bank_seen;

  ew_out_array #(
      .CFG     (EW_CFG_DEFAULT),
      .prob_t  (ew_prob_t),
      .vchunk_t(ew_vchunk_t),
      .drain_t (ew_drain_t)
  ) u_out_array (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .prob_valid_i       (prob_valid),
      .prob_ready_o       (prob_ready),
      .prob_i             (prob),
      .val_valid_i        (val_valid),
      .val_ready_o        (val_ready),
      .val_i              (val),
      .drain_valid_o      (drain_valid),
      .drain_ready_i      (drain_ready),
      .drain_o            (drain),
      .part_seen_i        (side.part_seen),
      .bank_seen_i        (side.bank_seen),
      .bank_shift_i       (side.bank_shift),
      .part_shift_i       (side.part_shift),
      .restore_req_valid_o(restore_req_valid),
      .restore_req_ready_i(restore_req_ready),
      .restore_req_o      (restore_req),
      .restore_valid_i    (restore_valid),
      .restore_ready_o    (restore_ready),
      .restore_bank_i     (restore_bank),
      .restore_last_i     (restore_last),
      .restore_row_i      (restore_row),
      .restore_acc_i      (restore_acc),
      .restore_data_i     (restore_data),
      .restore_err_i      (restore_err),
      .restore_detail_i   (restore_detail),
      .susp_req_i         (susp_req),
      .susp_cmd_i         (susp_cmd),
      .cut_clear_i        (cut_clear),
      .cut_o              (cut),
      .marker_done_o      (marker_done),
      .marker_fail_o      (marker_fail),
      .page_done_o        (page_done),
      .page_done_job_o    (page_done_job)
  );

  ew_merge_fin #(
      .CFG       (EW_CFG_DEFAULT),
      .drain_t   (ew_drain_t),
      .rowstate_t(ew_rowstate_t),
      .wr_req_t  (ew_wr_req_t)
  ) u_merge_fin (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cut_i             (cut),
      .drain_valid_i     (drain_valid),
      .drain_ready_o     (drain_ready),
      .drain_i           (drain),
      .rowst_valid_i     (rowst_valid),
      .rowst_ready_o     (rowst_ready),
      .rowst_i           (rowst),
      .rowst_bank_m_i    ('0),
      .rowst_bank_l_i    ('0),
      .rowst_bank_seen_i ('0),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_o              (wr),
      .susp_valid_o      (susp_valid),
      .susp_ready_i      (susp_ready),
      .susp_o            (susp_beat),
      .susp_rowst_valid_o(susp_rowst_valid),
      .susp_rowst_ready_i(susp_rowst_ready),
      .susp_rowst_o      (susp_rowst),
      .susp_bank_m_o     (susp_bank_m),
      .susp_bank_l_o     (susp_bank_l),
      .susp_bank_seen_o  (susp_bank_seen)
  );

  ew_susp_store #(
      .CFG       (EW_CFG_DEFAULT),
      .drain_t   (ew_drain_t),
      .rowstate_t(ew_rowstate_t)
  ) u_store (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cut_i              (cut),
      .save_valid_i       (susp_valid),
      .save_ready_o       (susp_ready),
      .save_i             (susp_beat),
      .rowst_valid_i      (susp_rowst_valid),
      .rowst_ready_o      (susp_rowst_ready),
      .rowst_i            (susp_rowst),
      .bank_m_i           (susp_bank_m),
      .bank_l_i           (susp_bank_l),
      .bank_seen_i        (susp_bank_seen),
      .save_done_o        (save_done),
      .save_slot_o        (save_slot),
      .save_bank_o        (save_bank),
      .save_bank_slot_o   (save_bank_slot),
      .page_done_i        (page_done),
      .page_done_job_i    (page_done_job),
      .restore_req_valid_i(restore_req_valid),
      .restore_req_ready_o(restore_req_ready),
      .restore_req_i      (restore_req),
      .restore_valid_o    (restore_valid),
      .restore_ready_i    (restore_ready),
      .restore_bank_o     (restore_bank),
      .restore_last_o     (restore_last),
      .restore_row_o      (restore_row),
      .restore_acc_o      (restore_acc),
      .restore_data_o     (restore_data),
      .restore_err_o      (restore_err),
      .restore_detail_o   (restore_detail),
      .rowst_valid_o      (held_valid),
      .rowst_o            (held_rowst),
      .bank_m_o           (held_bank_m),
      .bank_l_o           (held_bank_l),
      .bank_seen_o        (held_bank_seen)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    CASE_RANDOM,
    CASE_EXTREME,
    CASE_CANCEL,
    CASE_BIG,
    CASE_FLOOR,
    CASE_TIE
  } case_e;

  ew_prob_t     prob_q           [$];
  side_t        side_q           [$];
  ew_vchunk_t   val_q            [$];
  ew_rowstate_t rowst_q          [$];

  // A pass generated ahead of its turn, for the suspend cases
  bit           defer;
  ew_prob_t     d_prob_q         [$];
  side_t        d_side_q         [$];
  ew_vchunk_t   d_val_q          [$];
  ew_rowstate_t d_rowst_q        [$];
  int           gap_pct;
  int           wr_ready_pct;
  int           pass_count;
  int           errors;
  int           beats_checked;
  int           drains_checked;
  bit           nonfinite_mode;
  longint       cycle;
  int           susp_cases;
  int           susp_none;
  int           susp_kept;
  int           susp_part_end;
  int           susp_bank;
  int           susp_late;
  int           susp_req_end;
  int           susp_fail;
  int           susp_err_restore;

  // Merge plan: wide merge distances, a NaN page per pass, a value chunk
  // every other cycle, and cuts a few cycles after a partition's last chunk
  bit           merge_plan;
  bit           alt_gap;
  bit           sparse_nan;
  int           cut_delay;
  int           cut_on_end;
  int           cut_on_next;
  int           resets_in_merge;

  // One step of the test plan, which a single loop runs
  typedef enum int {
    STEP_PASSES,
    STEP_IDLE,
    STEP_PROBE,
    STEP_PROBE_REPORT,
    STEP_MERGE_REPORT,
    STEP_HOLD_CLEAR,
    STEP_HOLD_REPORT,
    STEP_CUT_REPORT,
    STEP_SUSPEND,
    STEP_SUSPEND_REPORT,
    STEP_RESET,
    STEP_RELEASE
  } step_e;

  typedef struct {
    step_e kind;
    int    count;
    int    dcode;
    case_e pass_kind;
    bit    allow_err;
    int    pages_min;
    int    pages_max;
    int    part_min;
    int    part_max;
    int    cmd;
    bit    cmd_last;
    bit    none;
    bit    twice;
    int    err_from;
    bit    late;
    int    gap;
    int    wr_ready;
    bit    nonfinite;
    bit    alternate;
    bit    sparse_nan;
    int    cut_delay;
  } step_t;

  function automatic logic [15:0] rand_value(case_e kind);
    logic [15:0] v;
    v = 16'($urandom());
    if (kind == CASE_EXTREME) begin
      case ($urandom_range(
          3
      ))
        0: v[14:7] = 8'(1 + $urandom_range(1));
        1: v[14:7] = 8'(253 + $urandom_range(1));
        default: v[14:7] = 8'(110 + $urandom_range(30));
      endcase
      return v;
    end
    case ($urandom_range(
        15
    ))
      0: v[14:7] = 8'd0;
      1: v[14:7] = nonfinite_mode ? 8'hFF : 8'd120;
      2: v[14:7] = 8'(1 + $urandom_range(20));
      3: v[14:7] = 8'(250 + $urandom_range(4));
      default: v[14:7] = 8'(110 + $urandom_range(30));
    endcase
    return v;
  endfunction

  function automatic logic [EW_X40_W-1:0] rand_p(case_e kind);
    logic [EW_X40_W-1:0] p;
    p                = {8'($urandom()), 32'($urandom())};
    p[EW_X40_W-1]    = ($urandom_range(7) == 0);
    p[EW_X40_W-2-:8] = 8'(60 + $urandom_range(67));
    if (kind == CASE_EXTREME) begin
      p[EW_X40_W-2-:8] = ($urandom_range(1) != 0) ? 8'(1 + $urandom_range(1)) :
          8'(253 + $urandom_range(1));
      return p;
    end
    case ($urandom_range(
        19
    ))
      0: p[EW_X40_W-2-:8] = 8'd0;
      1: p = {1'b0, 8'd127, 31'd0};
      2: p[EW_X40_W-2-:8] = nonfinite_mode ? 8'hFF : 8'd126;
      3: p[EW_X40_W-2-:8] = 8'(1 + $urandom_range(3));
      4: p[EW_X40_W-2-:8] = 8'(251 + $urandom_range(3));
      default: ;
    endcase
    return p;
  endfunction

  function automatic logic [7:0] rand_shift();
    case ($urandom_range(
        7
    ))
      0: return 8'd255;
      1: return 8'd254;
      2: return 8'($urandom_range(1, 12));
      3: return 8'($urandom_range(100, 140));
      default: return 8'd0;
    endcase
  endfunction

  // Distance between the bank's and the partition's maxima
  function automatic int rand_merge_distance();
    if (merge_plan) begin
      case ($urandom_range(
          9
      ))
        0: return 4096;
        1: return 2048 + int'($urandom_range(100));
        2: return 2047;
        3: return 4095;
        4: return int'($urandom_range(2040, 2060));
        5, 6: return int'($urandom_range(4, 60));
        default: return int'($urandom_range(3));
      endcase
    end
    case ($urandom_range(
        9
    ))
      0: return 4096;
      1: return 2000 + int'($urandom_range(100));
      2, 3: return int'($urandom_range(4, 60));
      default: return int'($urandom_range(3));
    endcase
  endfunction

  task automatic gen_pass(int force_dcode = -1, case_e kind = CASE_RANDOM, bit allow_err = 1'b1,
                          int force_pages = 0, int part_size = 0, int force_cmd = -1,
                          bit high = 1'b0, bit force_cmd_last = 1'b0, int err_from = -1);
    ew_job_t                                     job;
    int                                          pages;
    int                                          dcode;
    int                                          rows;
    int                                          chunks;
    bit                                          err_pass;
    int                                          err_page;
    logic         [ROWS-1:0]                     row_on;
    ew_rowstate_t                                rs;
    logic         [ROWS-1:0][EW_X40_W-1:0]       base_p;
    logic         [     3:0][   LANES-1:0][15:0] base_v;
    logic         [ROWS-1:0]                     seen_part;
    logic         [ROWS-1:0]                     seen_bank;
    int                                          nan_page;

    pages = int'($urandom_range(1, 3));
    dcode = (force_dcode < 0) ? int'($urandom_range(2)) : force_dcode;
    rows = ($urandom_range(2) == 0) ? int'($urandom_range(1, ROWS)) : ROWS;
    err_pass = allow_err && ($urandom_range(7) == 0);
    row_on = ROWS'($urandom()) | ROWS'($urandom());
    case (kind)
      CASE_CANCEL: begin
        pages    = 1;
        dcode    = 0;
        rows     = ROWS;
        err_pass = 1'b0;
        row_on   = '1;
      end
      CASE_BIG: begin
        rows     = ROWS;
        err_pass = 1'b0;
        row_on   = '1;
      end
      CASE_TIE: begin
        pages    = 1;
        rows     = ROWS;
        err_pass = 1'b0;
        row_on   = '1;
      end
      CASE_FLOOR: begin
        pages    = 12;
        rows     = ROWS;
        err_pass = 1'b0;
        row_on   = '1;
      end
      default: ;
    endcase
    if (force_pages > 0) pages = force_pages;
    if (sparse_nan) nan_page = int'($urandom_range(pages - 1));
    chunks   = 1 << dcode;
    err_page = int'($urandom_range(pages - 1));
    if (err_from >= 0) begin
      err_pass = 1'b1;
      err_page = (err_from < pages) ? err_from : pages - 1;
    end
    seen_part = '0;
    seen_bank = '0;

    for (int r = 0; r < ROWS; r++) begin
      base_p[r]                = rand_p(CASE_RANDOM);
      base_p[r][EW_X40_W-2-:8] = 8'(100 + $urandom_range(27));
      base_p[r][EW_X40_W-1]    = 1'b0;
      if (kind == CASE_BIG) base_p[r] = {1'b0, 8'd126, {(EW_X40_SIG - 1) {1'b1}}};
    end
    for (int t = 0; t < 4; t++) begin
      for (int n = 0; n < LANES; n++) begin
        base_v[t][n]       = 16'($urandom());
        base_v[t][n][14:7] = 8'(110 + $urandom_range(30));
        if (kind == CASE_BIG) base_v[t][n] = {(n % 2 == 1), 8'(125 + t), 7'h7F};
      end
    end

    job          = '0;
    job.cmd      = (force_cmd < 0) ? EW_CMD_W'($urandom()) : EW_CMD_W'(force_cmd);
    job.high     = high;
    job.pass     = EW_PASS_W'(pass_count);
    job.dcode    = 2'(dcode);
    job.rows     = 4'(rows);
    job.o_addr   = {EW_ADDR_W'($urandom()) << 6} + EW_ADDR_W'({$urandom(), 6'd0});
    job.lse_addr = EW_ADDR_W'({$urandom(), 5'd0});
    job.cmd_last = force_cmd_last || ($urandom_range(2) != 0);
    pass_count++;
    oa_pass_begin(int'(job.cmd), dcode, rows, longint'(job.o_addr), longint'(job.lse_addr),
                  int'(job.cmd_last));

    for (int page = 0; page < pages; page++) begin
      logic [ROWS-1:0][7:0] shift;
      if (sparse_nan) nonfinite_mode = (page == nan_page);
      job.lpage = EW_LPAGE_W'(pass_count * 16 + page);
      job.part_first = (part_size == 0) ? (page == 0) : (page % part_size == 0);
      job.part_last  = (page == pages - 1) || ((part_size != 0) && (page % part_size == part_size - 1));
      job.part = (part_size == 0) ? '0 : EW_LPAGE_W'(page / part_size);
      job.pass_last = (page == pages - 1);
      if (err_pass && (page >= err_page)) begin
        job.err        = EW_ST_RDERR;
        job.err_detail = 32'd2;
      end
      for (int r = 0; r < ROWS; r++) begin
        shift[r] = rand_shift();
        // Rows 0 to 5 sink towards the exponent floor, row 6 is cleared once
        if (kind == CASE_FLOOR) begin
          shift[r] = (r < 6) ? 8'd254 : ((r == 6) && (page == 5)) ? 8'd255 : 8'(r);
        end
        if (page == 0) shift[r] = 8'd0;
        oa_page_shift(r, int'(shift[r]));
      end
      oa_page_begin();

      for (int tok = 0; tok < TOKENS; tok++) begin
        ew_prob_t item;
        side_t    terms;
        item         = '0;
        terms        = '0;
        item.job     = job;
        item.tok     = 4'(tok);
        item.rescale = shift;
        for (int r = 0; r < ROWS; r++) begin
          item.vis[r] = row_on[r] && ($urandom_range(4) != 0);
          item.p[r]   = rand_p(kind);
          case (kind)
            CASE_CANCEL: begin
              item.vis[r] = 1'b1;
              if (tok >= 8) item.p[r][EW_X40_W-2-:8] = 8'(1 + $urandom_range(40));
              else item.p[r] = base_p[r];
              // Half the rows of a page end their partition at exactly zero
              if (merge_plan && (tok >= 8) && (((r + page) % 2) == 0)) item.vis[r] = 1'b0;
            end
            CASE_TIE: begin
              item.vis[r] = (tok < 2);
              item.p[r]   = {1'b0, 8'd127, 31'd0};
            end
            CASE_BIG: begin
              item.vis[r] = ($urandom_range(3) != 0);
              item.p[r]   = base_p[r];
            end
            CASE_FLOOR: begin
              if (page > 0) begin
                item.vis[r] = (r >= 4) && ($urandom_range(3) == 0);
                if (r < 6) item.p[r][EW_X40_W-2-:8] = 8'(1 + $urandom_range(2));
              end
            end
            default: ;
          endcase
          if (!item.vis[r]) item.p[r] = '0;
          oa_stage_p(r, longint'(item.p[r]), int'(item.vis[r]));
        end
        seen_part |= item.vis;

        // Merge terms of the partition ride on its last token
        if (job.part_last && (tok == TOKENS - 1)) begin
          terms.part_seen = seen_part;
          terms.bank_seen = seen_bank;
          for (int r = 0; r < ROWS; r++) begin
            int distance;
            distance = rand_merge_distance();
            if (seen_part[r] && seen_bank[r]) begin
              if ($urandom_range(1) == 0) terms.bank_shift[r] = (EW_WACC_EXP_W + 1)'(distance);
              else terms.part_shift[r] = (EW_WACC_EXP_W + 1)'(distance);
            end
            oa_part_code(r, int'(terms.part_seen[r]), int'(terms.bank_seen[r]),
                         int'(terms.bank_shift[r]), int'(terms.part_shift[r]));
          end
        end
        if (defer) begin
          d_prob_q.push_back(item);
          d_side_q.push_back(terms);
        end else begin
          prob_q.push_back(item);
          side_q.push_back(terms);
        end
        for (int c = 0; c < chunks; c++) begin
          ew_vchunk_t chunk;
          chunk         = '0;
          chunk.job     = job;
          chunk.tok     = 4'(tok);
          chunk.chunk   = 2'(c);
          chunk.tok_end = (c == chunks - 1);
          for (int n = 0; n < LANES; n++) begin
            chunk.data[n] = rand_value(kind);
            case (kind)
              CASE_CANCEL: begin
                if (tok < 4) chunk.data[n] = base_v[tok][n];
                else if (tok < 8) chunk.data[n] = base_v[tok-4][n] ^ 16'h8000;
              end
              CASE_BIG: chunk.data[n] = base_v[c][n];
              // Token 1 lands exactly on the rounding boundary of token 0
              CASE_TIE: begin
                if (tok == 0) chunk.data[n] = base_v[c][n];
                if (tok == 1) begin
                  chunk.data[n] = {base_v[c][n][15], base_v[c][n][14:7] - 8'd8, 7'd0};
                  if (n % 4 == 0) chunk.data[n][6:0] = 7'($urandom());
                end
              end
              default:  ;
            endcase
            oa_stage_v(c * LANES + n, int'(chunk.data[n]));
          end
          if (defer) d_val_q.push_back(chunk);
          else val_q.push_back(chunk);
        end
        oa_token(tok);
      end
      if (job.part_last) begin
        oa_part_end(int'(job.pass_last));
        seen_bank |= seen_part;
        seen_part = '0;
      end
    end

    rs     = '0;
    rs.job = job;
    for (int r = 0; r < ROWS; r++) begin
      rs.l[r] = {1'b0, 8'(126 + $urandom_range(17)), 23'($urandom())};
      if (kind == CASE_TIE) rs.l[r][22:0] = '0;
      rs.m[r] = EW_M_W'($signed(int'($urandom_range(2000)) - 1000));
      rs.m_valid[r] = ((kind != CASE_RANDOM) || ($urandom_range(7) != 0)) &&
          (oa_bank_written(r) != 0);
      rs.nan[r] = nonfinite_mode && ($urandom_range(7) == 0);
      oa_row_state(r, rs.l[r], int'($signed(rs.m[r])), int'(rs.m_valid[r]), int'(rs.nan[r]));
    end
    if (defer) d_rowst_q.push_back(rs);
    else rowst_q.push_back(rs);
    oa_pass_end(int'(job.err), int'(job.err_detail));
  endtask

  // ===========================================================================
  // Drivers and checker
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prob_valid  <= 1'b0;
      val_valid   <= 1'b0;
      rowst_valid <= 1'b0;
    end else begin
      if (!prob_valid || prob_ready) begin
        prob_valid <= 1'b0;
        if ((prob_q.size() != 0) && (int'($urandom_range(99)) >= gap_pct)) begin
          prob       <= prob_q.pop_front();
          side       <= side_q.pop_front();
          prob_valid <= 1'b1;
        end
      end
      if (!val_valid || val_ready) begin
        val_valid <= 1'b0;
        if (!(alt_gap && val_valid) && (val_q.size() != 0) && (int'($urandom_range(
                99
            )) >= gap_pct)) begin
          val       <= val_q.pop_front();
          val_valid <= 1'b1;
        end
      end
      if (!rowst_valid || rowst_ready) begin
        rowst_valid <= 1'b0;
        if ((rowst_q.size() != 0) && ($urandom_range(3) == 0)) begin
          rowst       <= rowst_q.pop_front();
          rowst_valid <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    wr_ready <= (int'($urandom_range(99)) < wr_ready_pct);
    cycle    <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles, %0d requests due", cycle, oa_pending());
    end
    if (rst_n && drain_valid && drain_ready && !drain.job.susp) begin
      errors += oa_check_drain(int'(drain.row), int'(drain.acc), drain.data);
      drains_checked++;
    end
    if (rst_n && wr_valid && wr_ready) begin
      errors += oa_check(
          int'(wr.kind),
          int'(wr.cmd),
          longint'(wr.addr),
          int'(wr.first),
          int'(wr.last),
          int'(wr.len),
          wr.strb,
          wr.data,
          int'(wr.status),
          int'(wr.detail),
          int'(wr.flags)
      );
      beats_checked++;
    end
  end

  // ===========================================================================
  // Latency probes
  // ===========================================================================

  longint last_val_cycle;
  longint first_drain_cycle;
  longint first_wr_cycle;
  bit     probe_armed;

  always @(posedge clk) begin
    if (probe_armed) begin
      if (val_valid && val_ready && val.tok_end && (val.tok == 4'(TOKENS - 1))
          && val.job.pass_last) begin
        last_val_cycle <= cycle;
      end
      if (drain_valid && (first_drain_cycle < 0)) first_drain_cycle <= cycle;
      if (wr_valid && (first_wr_cycle < 0)) first_wr_cycle <= cycle;
    end
  end

  // Cycles with merge operations pending
  longint merge_cycles;
  longint merge_starts;
  logic   merging_seen_q;

  always @(posedge clk) begin
    merging_seen_q <= u_out_array.merge_pending_q;
    if (u_out_array.merge_pending_q) merge_cycles++;
    if (u_out_array.merge_pending_q && !merging_seen_q) merge_starts++;
  end

  // Cycles in which a chunk waits for a merge operation inside a pass
  longint hold_cycles;
  longint hold_boundaries;
  logic   pending_seen_q;

  always @(posedge clk) begin
    pending_seen_q <= u_out_array.merge_pending_q;
    if (rst_n && u_out_array.merge_pending_q && !u_out_array.drain_after_q) begin
      if (!pending_seen_q) hold_boundaries++;
      if (val_valid && prob_valid && u_out_array.merge_hold && !u_out_array.saving_q
          && !u_out_array.save_due_q && !u_out_array.restore_hold)
        hold_cycles++;
    end
  end

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if ((prob_q.size() == 0) && (val_q.size() == 0) && (rowst_q.size() == 0)
          && (oa_pending() == 0) && (oa_drains_pending() == 0) && !wr_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  // ===========================================================================
  // Suspend and resume
  // ===========================================================================

  // The trigger raises susp_req in the cycle after the armed token is taken
  bit         trig_armed;
  bit         trig_now;
  bit         trig_hit;
  int         trig_cmd;
  int         trig_lpage;
  int         trig_tok;
  int         marker_count;
  bit         marker_fail_seen;
  int         save_count;
  int         restore_count;
  bit         case_saved;
  bit         req_page_end;
  logic [1:0] saved_slot;
  logic       saved_bank;
  logic [1:0] saved_bank_slot;

  // With cut_delay set, the trigger waits for the token's last chunk and
  // raises susp_req that many cycles later
  int         trig_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      susp_req  <= 1'b0;
      trig_hit  <= 1'b0;
      trig_wait <= -1;
    end else begin
      susp_req <= 1'b0;
      if (!trig_armed) trig_hit <= 1'b0;
      if (trig_wait == 0) begin
        susp_req <= 1'b1;
        susp_cmd <= EW_CMD_W'(trig_cmd);
      end
      if (trig_wait >= 0) trig_wait <= trig_wait - 1;
      if (trig_armed && !trig_hit
          && (trig_now || (u_out_array.fire && (int'(val.job.cmd) == trig_cmd)
                           && (int'(val.job.lpage) == trig_lpage) && (int'(val.tok) == trig_tok)
                           && ((cut_delay < 0) || val.tok_end)))) begin
        trig_hit <= 1'b1;
        if (cut_delay > 0) begin
          trig_wait <= cut_delay - 1;
        end else begin
          susp_req <= 1'b1;
          susp_cmd <= EW_CMD_W'(trig_cmd);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && marker_done) begin
      marker_fail_seen = marker_fail;
      marker_count++;
    end
    if (rst_n && marker_fail && !marker_done) begin
      $display("ERROR: marker_fail without marker_done");
      errors++;
    end
    if (rst_n && restore_req_valid && restore_req_ready) restore_count++;
    if (rst_n && save_done) begin
      save_count++;
      saved_slot      <= save_slot;
      saved_bank      <= save_bank;
      saved_bank_slot <= save_bank_slot;
    end
    // A page of the suspended command whose last chunk is taken in the
    // request cycle is finished, so it becomes the cut page
    if (rst_n && susp_req) begin
      req_page_end <= val_valid && val_ready && val.tok_end && (val.tok == 4'(TOKENS - 1))
                      && (val.job.cmd == susp_cmd) && !val.job.high;
    end
  end

  function automatic bit after_cut(ew_cut_t c, ew_job_t job);
    return c.none || (job.pass > c.pass) || ((job.pass == c.pass) && (job.lpage > c.lpage));
  endfunction

  // Whether a value chunk of the pass up to the cut carries an error
  function automatic bit failed_by(ew_cut_t c, ew_vchunk_t items[$]);
    foreach (items[i]) begin
      if (!after_cut(c, items[i].job) && (items[i].job.err != EW_ST_OK)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Marker tokens on both inputs
  task automatic push_marker(ew_job_t base);
    ew_prob_t   item;
    ew_vchunk_t chunk;
    item              = '0;
    item.job          = base;
    item.job.susp     = 1'b1;
    item.job.ppage_ok = 1'b0;
    item.job.resume   = 1'b0;
    item.tok          = 4'(TOKENS - 1);
    prob_q.push_back(item);
    side_q.push_back('0);
    chunk         = '0;
    chunk.job     = item.job;
    chunk.tok     = 4'(TOKENS - 1);
    chunk.chunk   = 2'(chunks_of(base.dcode) - 3'd1);
    chunk.tok_end = 1'b1;
    chunk.nodata  = 1'b1;
    val_q.push_back(chunk);
  endtask

  // Wait for the cut and the marker, save the row state, clear the cut. A cut
  // taken again before the first resumed page ends keeps the images.
  task automatic finish_cut(ew_prob_t items[$], ew_vchunk_t chunks[$], ew_cut_t prior, bit again,
                            output ew_cut_t seen);
    int marks;
    int saves;
    int waited;
    int expect_kept;
    bit expect_fail;
    bit need;
    marks  = marker_count;
    saves  = save_count;
    waited = 0;
    while (!cut.valid) @(posedge clk);
    seen = cut;
    trig_armed = 1'b0;
    trig_now = 1'b0;
    expect_kept = int'(again && !prior.none && !req_page_end);
    if (again && !prior.none && req_page_end) susp_req_end++;
    if (int'(seen.kept) != expect_kept) begin
      $display("ERROR: cut kept %0d, expected %0d", seen.kept, expect_kept);
      errors++;
    end
    expect_fail = failed_by(seen, chunks);
    need = !(seen.none || seen.kept || seen.pass_last || seen.cmd_last);
    if (need) begin
      ew_rowstate_t rs;
      rs          = '0;
      rs.job      = items[0].job;
      rs.job.susp = 1'b1;
      rowst_q.push_back(rs);
    end
    push_marker(items[0].job);
    while ((marker_count == marks) || (need && (save_count == saves))) begin
      @(posedge clk);
      if (++waited > 20000) $fatal(1, "suspend of command %0d never finished", items[0].job.cmd);
    end
    if (marker_fail_seen != expect_fail) begin
      $display("ERROR: marker_fail %0d at the cut of command %0d page %0d, expected %0d",
               marker_fail_seen, seen.cmd, seen.lpage, expect_fail);
      errors++;
    end
    if (expect_fail) susp_fail++;
    if (need) case_saved = 1'b1;
    if (!need && (save_count != saves)) begin
      $display("ERROR: a save was reported for a cut that needs none");
      errors++;
    end
    @(posedge clk);
    #1 cut_clear = 1'b1;
    @(posedge clk);
    #1 cut_clear = 1'b0;
    susp_cases++;
    if (seen.none) susp_none++;
    if (seen.kept) susp_kept++;
    if (need && seen.part_last) susp_part_end++;
    if (need && saved_bank) susp_bank++;
  endtask

  // Resumed jobs of the task, from the page after the cut. When a value block
  // up to the cut failed, the resumed pages carry a read error with detail 0
  // on both streams, as the end job of a failed task does, so only the
  // restored pass error gives the command its first error.
  task automatic push_resume(ew_prob_t cp[$], side_t cs[$], ew_vchunk_t cv[$], ew_cut_t seen);
    bit first_set;
    bit failed;
    int first_lpage;
    first_set = 1'b0;
    failed    = failed_by(seen, cv);
    foreach (cp[i]) begin
      ew_prob_t item;
      item = cp[i];
      if (!after_cut(seen, item.job)) continue;
      if (!first_set) begin
        first_set   = 1'b1;
        first_lpage = int'(item.job.lpage);
      end
      if (int'(item.job.lpage) == first_lpage) begin
        item.job.resume         = 1'b1;
        item.job.susp_slot      = saved_slot;
        item.job.susp_bank      = case_saved && saved_bank;
        item.job.susp_bank_slot = saved_bank_slot;
      end
      if (failed) begin
        item.job.err        = EW_ST_RDERR;
        item.job.err_detail = '0;
      end
      prob_q.push_back(item);
      side_q.push_back(cs[i]);
    end
    foreach (cv[i]) begin
      ew_vchunk_t chunk;
      chunk = cv[i];
      if (!after_cut(seen, chunk.job)) continue;
      if (int'(chunk.job.lpage) == first_lpage) begin
        chunk.job.resume         = 1'b1;
        chunk.job.susp_slot      = saved_slot;
        chunk.job.susp_bank      = case_saved && saved_bank;
        chunk.job.susp_bank_slot = saved_bank_slot;
      end
      if (failed) begin
        chunk.job.err        = EW_ST_RDERR;
        chunk.job.err_detail = '0;
      end
      val_q.push_back(chunk);
    end
    if (failed && case_saved) susp_err_restore++;
  endtask

  // A normal pass is suspended for a high pass and resumed. With twice set it
  // is suspended again before its first resumed page ends, which keeps the
  // images, and resumed once more after a second high pass. Its value blocks
  // carry a read error from page err_from on, or from the first page after
  // the cut page when err_from is -2, and its key blocks none.
  task automatic gen_susp(step_t step);
    ew_prob_t hp[$], h2p[$], cp[$];
    side_t hs[$], h2s[$], cs[$];
    ew_vchunk_t hv[$], h2v[$], cv[$];
    ew_rowstate_t hr[$], h2r[$], cr[$];
    int      ccmd;
    int      pages;
    int      page;
    ew_cut_t seen;
    ew_cut_t seen2;

    wait_idle();
    case_saved = 1'b0;
    ccmd       = int'($urandom_range(3));
    pages      = step.pages_min;

    // The high pass, the second high pass and the suspended pass
    defer      = 1'b1;
    for (int k = 0; k < 3; k++) begin
      int dcode;
      int count;
      int part_size;
      int err_from;
      if ((k == 1) && !step.twice) continue;
      dcode     = -1;
      count     = int'($urandom_range(1, (k == 0) ? 3 : 2));
      part_size = (k == 0) ? int'($urandom_range(0, 2)) : 0;
      err_from  = -1;
      if (k == 2) begin
        // A late second cut needs a resumed page that does not end the pass
        page = int'($urandom_range(step.late ? pages - 4 : pages - 2));
        // A delayed cut follows the last chunk of a partition
        if (step.cut_delay >= 0) begin
          page = step.part_min * int'($urandom_range(1, (pages - 2) / step.part_min)) - 1;
        end
        dcode     = step.dcode;
        count     = pages;
        part_size = step.part_min;
        err_from  = (step.err_from == -2) ? page + 1 : step.err_from;
      end
      gen_pass(dcode, CASE_RANDOM, 1'b0, count, part_size, (k == 2) ? ccmd : (ccmd + 1 + k) % 4,
               k != 2, 1'b1, err_from);
      case (k)
        0: begin
          hp = d_prob_q;
          hs = d_side_q;
          hv = d_val_q;
          hr = d_rowst_q;
        end
        1: begin
          h2p = d_prob_q;
          h2s = d_side_q;
          h2v = d_val_q;
          h2r = d_rowst_q;
        end
        default: begin
          cp = d_prob_q;
          cs = d_side_q;
          cv = d_val_q;
          cr = d_rowst_q;
        end
      endcase
      d_prob_q.delete();
      d_side_q.delete();
      d_val_q.delete();
      d_rowst_q.delete();
    end
    defer = 1'b0;

    // Only the pass's last page ends the command
    foreach (cp[i]) begin
      if (!cp[i].job.pass_last) cp[i].job.cmd_last = 1'b0;
      cp[i].job.err        = EW_ST_OK;
      cp[i].job.err_detail = '0;
    end
    foreach (cv[i]) if (!cv[i].job.pass_last) cv[i].job.cmd_last = 1'b0;

    trig_cmd = int'(cp[0].job.cmd);
    if (step.none) begin
      trig_now   = 1'b1;
      trig_armed = 1'b1;
      while (!cut.valid) @(posedge clk);
    end else begin
      trig_tok = (page <= pages - 3) ? int'($urandom_range(TOKENS - 1)) :
          int'($urandom_range(TOKENS - 2));
      if (step.cut_delay >= 0) trig_tok = TOKENS - 1;
      trig_lpage = int'(cp[page*TOKENS].job.lpage);
      trig_armed = 1'b1;
    end
    foreach (cp[i]) begin
      prob_q.push_back(cp[i]);
      side_q.push_back(cs[i]);
    end
    foreach (cv[i]) val_q.push_back(cv[i]);
    finish_cut(cp, cv, '0, 1'b0, seen);
    if (step.cut_delay >= 0) begin
      if (int'(seen.lpage) == trig_lpage) cut_on_end++;
      else cut_on_next++;
    end

    foreach (hp[i]) begin
      prob_q.push_back(hp[i]);
      side_q.push_back(hs[i]);
    end
    foreach (hv[i]) val_q.push_back(hv[i]);
    foreach (hr[i]) rowst_q.push_back(hr[i]);

    if (step.twice) begin
      ew_prob_t first;
      foreach (cp[i]) begin
        if (after_cut(seen, cp[i].job)) begin
          first = cp[i];
          break;
        end
      end
      trig_lpage = int'(first.job.lpage);
      trig_tok   = step.late ? TOKENS - 2 : int'($urandom_range(TOKENS - 2));
      trig_armed = 1'b1;
      push_resume(cp, cs, cv, seen);
      finish_cut(cp, cv, seen, 1'b1, seen2);
      // The first resumed page ended in the request cycle, so new images are
      // saved while the old ones are still held
      if (step.late && !seen.none && !seen2.kept && saved_bank) susp_late++;
      foreach (h2p[i]) begin
        prob_q.push_back(h2p[i]);
        side_q.push_back(h2s[i]);
      end
      foreach (h2v[i]) val_q.push_back(h2v[i]);
      foreach (h2r[i]) rowst_q.push_back(h2r[i]);
    end

    // The row state sees the key stream only, so a failed task's row state
    // carries the end job's error
    if (step.twice) seen = seen2;
    push_resume(cp, cs, cv, seen);
    foreach (cr[i]) begin
      if (failed_by(seen, cv)) cr[i].job.err_detail = '0;
      rowst_q.push_back(cr[i]);
    end
    wait_idle();
  endtask

  // ===========================================================================
  // Test plan
  // ===========================================================================

  // The plan is built first and run by one loop, so that each task that
  // generates passes has a single call site. Verilator inlines a task into
  // every site, and one site per pass group made a C++ function of about
  // 100,000 lines.
  step_t plan[$];

  function automatic step_t new_step(step_e kind);
    step_t step;
    step.kind       = kind;
    step.count      = 0;
    step.dcode      = -1;
    step.pass_kind  = CASE_RANDOM;
    step.allow_err  = 1'b0;
    step.pages_min  = 0;
    step.pages_max  = 0;
    step.part_min   = 0;
    step.part_max   = 0;
    step.cmd        = -1;
    step.cmd_last   = 1'b0;
    step.none       = 1'b0;
    step.twice      = 1'b0;
    step.err_from   = -1;
    step.late       = 1'b0;
    step.gap        = gap_pct;
    step.wr_ready   = wr_ready_pct;
    step.nonfinite  = nonfinite_mode;
    step.alternate  = alt_gap;
    step.sparse_nan = sparse_nan;
    step.cut_delay  = cut_delay;
    return step;
  endfunction

  function automatic void add_step(step_e kind, int dcode = -1, int count = 0);
    step_t step;
    step       = new_step(kind);
    step.dcode = dcode;
    step.count = count;
    plan.push_back(step);
  endfunction

  // A pages or partition range of 0 to 0 leaves the choice to gen_pass
  function automatic void add_passes(int count, int dcode, case_e kind, bit allow_err,
                                     int pages_min = 0, int pages_max = 0, int part_min = 0,
                                     int part_max = 0, int cmd = -1, bit cmd_last = 1'b0);
    step_t step;
    step           = new_step(STEP_PASSES);
    step.count     = count;
    step.dcode     = dcode;
    step.pass_kind = kind;
    step.allow_err = allow_err;
    step.pages_min = pages_min;
    step.pages_max = pages_max;
    step.part_min  = part_min;
    step.part_max  = part_max;
    step.cmd       = cmd;
    step.cmd_last  = cmd_last;
    plan.push_back(step);
  endfunction

  function automatic void add_susp(int dcode, int pages, int part_size, bit none, bit twice,
                                   int err_from = -1, bit late = 1'b0, int delay = -1);
    step_t step;
    step           = new_step(STEP_SUSPEND);
    step.cut_delay = delay;
    step.dcode     = dcode;
    step.pages_min = pages;
    step.part_min  = part_size;
    step.none      = none;
    step.twice     = twice;
    step.err_from  = err_from;
    step.late      = late;
    plan.push_back(step);
  endfunction

  // Partition merges on the multiply-add adders
  function automatic void add_merge_plan();
    // Drain latency after a merge, no backpressure
    for (int dcode = 0; dcode < 3; dcode++) begin
      add_step(STEP_PROBE);
      add_passes(1, dcode, CASE_RANDOM, 1'b0, 2, 2, 1, 1);
      add_step(STEP_IDLE);
      add_step(STEP_PROBE_REPORT, dcode, 5);
    end

    // One-page partitions with a chunk offered in every cycle, which holds
    // at most four per boundary, and in every other cycle, which holds none
    for (int alternate = 0; alternate < 2; alternate++) begin
      alt_gap = alternate[0];
      add_step(STEP_HOLD_CLEAR);
      for (int dcode = 0; dcode < 3; dcode++) begin
        add_passes(3, dcode, CASE_RANDOM, 1'b0, 3, 6, 1, 1);
      end
      add_step(STEP_IDLE);
      add_step(STEP_HOLD_REPORT, -1, (alternate != 0) ? 0 : 4);
    end
    alt_gap      = 1'b0;

    // Zero operands, wide distances and clears, at both gaps
    gap_pct      = 10;
    wr_ready_pct = 80;
    for (int alternate = 0; alternate < 2; alternate++) begin
      alt_gap = alternate[0];
      add_passes(4, 0, CASE_CANCEL, 1'b0, 4, 6, 1, 2);
      for (int dcode = 0; dcode < 3; dcode++) add_passes(2, dcode, CASE_EXTREME, 1'b0, 3, 6, 1, 2);
      add_passes(10, -1, CASE_RANDOM, 1'b1, 2, 8, 1, 3);
    end
    alt_gap = 1'b0;

    // A NaN page in each pass, so that a NaN meets a finite partial on either
    // side of a merge
    sparse_nan = 1'b1;
    add_passes(24, -1, CASE_RANDOM, 1'b0, 2, 6, 1, 2);
    sparse_nan = 1'b0;
    add_step(STEP_IDLE);
    add_step(STEP_MERGE_REPORT);

    nonfinite_mode = 1'b0;
    for (int slot = 0; slot < 4; slot++)
    add_passes(1, -1, CASE_RANDOM, 1'b0, 1, 1, 0, 0, slot, 1'b1);

    // Cuts 0 to 4 cycles after a partition's last chunk, at both gaps
    gap_pct = 0;
    for (int alternate = 0; alternate < 2; alternate++) begin
      alt_gap = alternate[0];
      for (int delay = 0; delay < 5; delay++) begin
        for (int dcode = 0; dcode < 3; dcode++)
        add_susp(dcode, 6, 1 + (delay % 2), 1'b0, 1'b0, -1, 1'b0, delay);
      end
    end
    alt_gap = 1'b0;
    add_step(STEP_CUT_REPORT);

    // One-page partitions, so that the first resumed page ends a partition
    for (int alternate = 0; alternate < 2; alternate++) begin
      alt_gap = alternate[0];
      for (int dcode = 0; dcode < 3; dcode++) begin
        add_susp(dcode, 5, 1, 1'b0, 1'b0);
        add_susp(dcode, 6, 1, 1'b0, 1'b1);
      end
    end
    alt_gap = 1'b0;
    add_step(STEP_IDLE);

    // Reset with merge operations pending, then traffic from the first cycle
    // after it
    for (int n = 0; n < 4; n++) begin
      gap_pct = 10 * n;
      add_passes(4, -1, CASE_RANDOM, 1'b1, 3, 6, 1, 1);
      add_step(STEP_RESET, -1, 1);
      gap_pct = 0;
      add_passes(3, -1, CASE_RANDOM, 1'b1, 2, 4, 1, 2);
      add_step(STEP_RELEASE);
      add_step(STEP_IDLE);
    end
    add_step(STEP_CUT_REPORT, -1, 4);
  endfunction

  task automatic run_plan();
    foreach (plan[s]) begin
      step_t step;
      step           = plan[s];
      gap_pct        = step.gap;
      wr_ready_pct   = step.wr_ready;
      nonfinite_mode = step.nonfinite;
      alt_gap        = step.alternate;
      sparse_nan     = step.sparse_nan;
      cut_delay      = step.cut_delay;
      case (step.kind)
        STEP_PASSES: begin
          for (int n = 0; n < step.count; n++) begin
            int pages;
            int part_size;
            pages     = 0;
            part_size = 0;
            if (step.pages_max != 0) pages = int'($urandom_range(step.pages_min, step.pages_max));
            if (step.part_max != 0) part_size = int'($urandom_range(step.part_min, step.part_max));
            gen_pass(step.dcode, step.pass_kind, step.allow_err, pages, part_size, step.cmd, 1'b0,
                     step.cmd_last);
          end
        end
        STEP_IDLE:    wait_idle();
        STEP_PROBE: begin
          first_drain_cycle = -1;
          first_wr_cycle    = -1;
          probe_armed       = 1'b1;
        end
        STEP_PROBE_REPORT: begin
          probe_armed = 1'b0;
          $display(
              "latency at D = %0d: last value chunk in to first drain beat %0d cycles, first drain beat to first write beat %0d cycles",
              64 << step.dcode, first_drain_cycle - last_val_cycle,
              first_wr_cycle - first_drain_cycle);
          if ((step.count != 0) && (first_drain_cycle - last_val_cycle != longint'(step.count))) begin
            $display("ERROR: drain latency after a merge %0d cycles, expected %0d",
                     first_drain_cycle - last_val_cycle, step.count);
            errors++;
          end
        end
        STEP_HOLD_CLEAR: begin
          hold_cycles     = 0;
          hold_boundaries = 0;
        end
        STEP_HOLD_REPORT: begin
          $display("chunks held for merge operations: %0d cycles over %0d boundaries inside passes",
                   hold_cycles, hold_boundaries);
          if (step.alternate) $display("  with a chunk offered every other cycle");
          if ((hold_boundaries == 0) || (hold_cycles > longint'(step.count) * hold_boundaries)) begin
            $display("ERROR: more than %0d held cycles per boundary", step.count);
            errors++;
          end
        end
        STEP_CUT_REPORT: begin
          $display("delayed cuts: %0d on the partition's last page, %0d on the next page",
                   cut_on_end, cut_on_next);
          $display("resets with merge operations pending or in the pipeline: %0d", resets_in_merge);
          if (resets_in_merge < step.count) $fatal(1, "a reset missed the merge operations");
          if ((cut_on_end == 0) || (cut_on_next == 0))
            $fatal(1, "a delayed cut case was never reached");
        end
        STEP_MERGE_REPORT: begin
          oa_merge_counts();
          $display("partition merges are pending %0d cycles each over %0d boundaries",
                   (merge_starts == 0) ? 0 : merge_cycles / merge_starts, merge_starts);
        end
        STEP_SUSPEND: gen_susp(step);
        STEP_SUSPEND_REPORT: begin
          $display(
              "suspends: %0d, of which %0d before any page, %0d kept, %0d at a partition end, %0d with a bank image, %0d restores",
              susp_cases, susp_none, susp_kept, susp_part_end, susp_bank, restore_count);
          $display(
              "first resumed page ending in the cycle of the second request: %0d (%0d of them late cases)",
              susp_req_end, susp_late);
          $display("cuts with marker_fail expected: %0d, resumes restoring a pass error: %0d",
                   susp_fail, susp_err_restore);
          if ((susp_none == 0) || (susp_kept == 0) || (susp_bank == 0) || (restore_count == 0)
              || (susp_late == 0) || (susp_fail == 0) || (susp_err_restore == 0)) begin
            $fatal(1, "a suspend case was never reached");
          end
        end
        // Reset in mid-traffic, with the next passes queued while it is held
        STEP_RESET: begin
          repeat (int'($urandom_range(60, 200))) @(posedge clk);
          // With count set, reset falls while merge operations are pending or
          // in the pipeline
          if (step.count != 0) begin
            int waited;
            waited = 0;
            while (!u_out_array.merge_pending_q && (waited < 20000)) begin
              @(posedge clk);
              waited++;
            end
            repeat (int'($urandom_range(4))) @(posedge clk);
          end
          if (u_out_array.merge_pending_q || (u_out_array.stage_merge_q != '0)) resets_in_merge++;
          rst_n = 1'b0;
          prob_q.delete();
          side_q.delete();
          val_q.delete();
          rowst_q.delete();
          oa_reset();
          repeat (3) @(posedge clk);
        end
        STEP_RELEASE: begin
          #1 rst_n = 1'b1;
          @(posedge clk);
        end
        default:      $fatal(1, "unknown plan step %0d", step.kind);
      endcase
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    merge_plan        = $test$plusargs("merge");
    alt_gap           = 1'b0;
    sparse_nan        = 1'b0;
    cut_delay         = -1;
    cut_on_end        = 0;
    cut_on_next       = 0;
    resets_in_merge   = 0;
    hold_cycles       = 0;
    hold_boundaries   = 0;
    errors            = 0;
    defer             = 1'b0;
    trig_armed        = 1'b0;
    trig_now          = 1'b0;
    cut_clear         = 1'b0;
    susp_cases        = 0;
    susp_none         = 0;
    susp_kept         = 0;
    susp_part_end     = 0;
    susp_bank         = 0;
    susp_late         = 0;
    susp_req_end      = 0;
    susp_fail         = 0;
    susp_err_restore  = 0;
    marker_count      = 0;
    marker_fail_seen  = 1'b0;
    save_count        = 0;
    restore_count     = 0;
    merge_cycles      = 0;
    merge_starts      = 0;
    beats_checked     = 0;
    drains_checked    = 0;
    cycle             = 0;
    pass_count        = 0;
    nonfinite_mode    = 1'b0;
    gap_pct           = 0;
    wr_ready_pct      = 100;
    probe_armed       = 1'b0;
    first_drain_cycle = -1;
    first_wr_cycle    = -1;

    if (merge_plan) begin
      add_merge_plan();
    end else begin
      // Latency at each head dimension, row state waiting, no backpressure
      for (int dcode = 0; dcode < 3; dcode++) begin
        add_step(STEP_PROBE);
        add_passes(1, dcode, CASE_RANDOM, 1'b0);
        add_step(STEP_IDLE);
        add_step(STEP_PROBE_REPORT, dcode);
      end

      // Limits of the accumulator and of the finalize rounding
      gap_pct      = 10;
      wr_ready_pct = 80;
      for (int dcode = 0; dcode < 3; dcode++) begin
        add_passes(1, dcode, CASE_EXTREME, 1'b1);
        add_passes(1, dcode, CASE_BIG, 1'b1);
        add_passes(1, dcode, CASE_FLOOR, 1'b1);
      end
      add_passes(3, 0, CASE_CANCEL, 1'b1);
      for (int dcode = 0; dcode < 3; dcode++) add_passes(1, dcode, CASE_TIE, 1'b1);
      add_step(STEP_IDLE);

      // Random passes, then nonfinite values under heavy write backpressure
      gap_pct      = 20;
      wr_ready_pct = 70;
      add_passes(40, -1, CASE_RANDOM, 1'b1);
      add_step(STEP_IDLE);
      nonfinite_mode = 1'b1;
      gap_pct        = 5;
      wr_ready_pct   = 30;
      add_passes(20, -1, CASE_RANDOM, 1'b1);
      add_step(STEP_IDLE);

      // Split-K partitions of 1, 2, 3 and 5 pages, then random sizes
      nonfinite_mode = 1'b0;
      gap_pct        = 10;
      wr_ready_pct   = 80;
      for (int dcode = 0; dcode < 3; dcode++) begin
        add_passes(1, dcode, CASE_RANDOM, 1'b0, 5, 5, 1, 1);
        add_passes(1, dcode, CASE_RANDOM, 1'b0, 6, 6, 2, 2);
        add_passes(1, dcode, CASE_RANDOM, 1'b0, 7, 7, 3, 3);
        add_passes(1, dcode, CASE_BIG, 1'b0, 4, 4, 1, 1);
        add_passes(1, dcode, CASE_FLOOR, 1'b0, 12, 12, 5, 5);
      end
      add_passes(30, -1, CASE_RANDOM, 1'b1, 1, 8, 1, 4);
      nonfinite_mode = 1'b1;
      add_passes(10, -1, CASE_RANDOM, 1'b1, 2, 6, 1, 3);
      add_step(STEP_IDLE);
      add_step(STEP_MERGE_REPORT);

      // Every slot's command ends first, as a command always does, so the array
      // holds no page record or fail bit of an earlier command
      nonfinite_mode = 1'b0;
      for (int slot = 0; slot < 4; slot++)
      add_passes(1, -1, CASE_RANDOM, 1'b0, 1, 1, 0, 0, slot, 1'b1);

      // Suspend at random tokens, at partition ends, before any page, and twice
      for (int dcode = 0; dcode < 3; dcode++) begin
        add_susp(dcode, 3, 0, 1'b0, 1'b0);
        add_susp(dcode, 6, 2, 1'b0, 1'b0);
        add_susp(dcode, 5, 1, 1'b0, 1'b0);
        add_susp(dcode, 4, 0, 1'b1, 1'b0);
        add_susp(dcode, 5, 2, 1'b0, 1'b1);
      end
      for (int n = 0; n < 15; n++) begin
        gap_pct = int'($urandom_range(30));
        add_susp(int'($urandom_range(2)), int'($urandom_range(2, 7)), int'($urandom_range(0, 3)),
                 ($urandom_range(7) == 0), ($urandom_range(3) == 0));
      end

      // Read errors on the cut page and every page after it, from a random page,
      // and from the first resumed page, which a second cut drops
      gap_pct = 0;
      for (int dcode = 0; dcode < 3; dcode++) add_susp(dcode, 4, 0, 1'b0, 1'b0, 0);
      gap_pct = 10;
      for (int n = 0; n < 6; n++) begin
        add_susp(int'($urandom_range(2)), 5, int'($urandom_range(0, 2)), 1'b0, 1'b0,
                 int'($urandom_range(4)));
      end
      for (int dcode = 0; dcode < 3; dcode++) add_susp(dcode, 6, 2, 1'b0, 1'b1, -2);

      // The page after the resume ends in the cycle of the second request
      gap_pct = 0;
      for (int n = 0; n < 6; n++) add_susp(0, 6, 2, 1'b0, 1'b1, -1, 1'b1);
      add_step(STEP_SUSPEND_REPORT);

      // Reset in mid-traffic, then traffic from the first cycle after it
      gap_pct = 10;
      add_passes(6, -1, CASE_RANDOM, 1'b1);
      add_step(STEP_RESET);
      gap_pct = 0;
      add_passes(10, -1, CASE_RANDOM, 1'b1);
      add_step(STEP_RELEASE);
      gap_pct = 20;
      add_step(STEP_IDLE);

    end

    gap_pct      = 0;
    wr_ready_pct = 100;
    oa_reset();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    run_plan();

    $display("checked %0d drain beats and %0d write requests over %0d passes", drains_checked,
             beats_checked, pass_count);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    if (merge_plan) begin
      if (oa_merge_limits() != 0) $fatal(1, "a merge limit case was never reached");
    end else if (oa_limits() != 0) begin
      $fatal(1, "a limit case was never reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
