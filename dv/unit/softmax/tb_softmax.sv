// =============================================================================
// tb_softmax.sv
// Unit testbench of the online-softmax unit
// =============================================================================

module tb_softmax;
  import ew_pkg::*;

  // ===========================================================================
  // Model glue
  // ===========================================================================

  import "DPI-C" function void sm_reset();
  import "DPI-C" function void sm_score(
    input int row,
    input longint score,
    input int vis,
    input int nonfinite
  );
  import "DPI-C" function void sm_token(
    input int tok,
    input int pass_last,
    input int err,
    input int detail
  );
  import "DPI-C" function int sm_prob_front(
    input int row,
    output int tok,
    output int err,
    output int detail,
    output longint unsigned p,
    output int shift,
    output int vis
  );
  import "DPI-C" function void sm_prob_pop();
  import "DPI-C" function longint sm_mul40(
    input longint p,
    input int vs
  );
  import "DPI-C" function void sm_page_part(input int part_last);
  import "DPI-C" function int sm_merge_front(
    input  int row,
    output int part_seen,
    output int bank_seen,
    output int bank_shift,
    output int part_shift
  );
  import "DPI-C" function int sm_rows_front(
    input int row,
    output int err,
    output int detail,
    output int m,
    output int m_valid,
    output int unsigned l,
    output int nan
  );
  import "DPI-C" function void sm_rows_pop();
  import "DPI-C" function int sm_pending();
  import "DPI-C" function int sm_covers();
  import "DPI-C" function longint sm_cover(input int index);
  import "DPI-C" function longint sm_find_frac(
    input int kind,
    input int start
  );

  localparam int ROWS = EW_ROWS;
  localparam int TOKENS = EW_TOKENS;
  localparam longint WATCHDOG = 400000;
  localparam longint SCORE_MAX = (64'sd1 <<< 47) - 1;
  localparam longint SCORE_MIN = -(64'sd1 <<< 47);
  localparam longint ONE = 64'sd1 <<< 32;
  localparam longint ANCHOR_MAX = 64'sd32767;
  localparam longint LEVEL_WRAP = 64'sd30000;
  localparam int RECORD_STAGE = 4;  // read-side stage that reads the page record

  // Page kinds
  localparam int K_RANDOM = 0;
  localparam int K_RISING = 1;
  localparam int K_FLUSH = 2;
  localparam int K_MASKED = 3;
  localparam int K_SPARSE = 4;
  localparam int K_EXTREME = 5;
  localparam int K_LIMIT = 6;
  localparam int K_STEP = 7;
  localparam int K_KINDS = 8;
  localparam int K_LONE = 8;
  localparam int K_ANY = -1;

  // Fraction searches in the model glue
  localparam int FIND_TIE_P = 0;
  localparam int FIND_TIE_P24 = 1;
  localparam int FIND_CARRY_P24 = 2;
  localparam int COVER_CARRY_P = 0;

  // p cannot carry, because y is at most 2^41 - 356 (at f all ones) and the
  // rounding to 32 bits carries only from 2^41 - 256 up
  localparam string COVER_NAMES[13] = '{
      "p carry",
      "p24 carry",
      "p rounding tie",
      "p24 rounding tie",
      "i = -126 kept",
      "i = -127 flushed",
      "f = 0",
      "f all ones",
      "m rise 0",
      "m rise 1",
      "m rise 254",
      "m rise 255",
      "m rise over 255"
  };

  logic                                     clk;
  logic                                     rst_n;

  logic                                     score_valid;
  logic                                     score_ready;
  ew_score_t                                score;
  logic                                     prob_valid;
  logic                                     prob_ready;
  ew_prob_t                                 prob;
  logic                                     rowst_valid;
  logic                                     rowst_ready;
  ew_rowstate_t                             rowst;
  logic         [ROWS-1:0]                  part_seen;
  logic         [ROWS-1:0]                  bank_seen;
  logic         [ROWS-1:0][EW_WACC_EXP_W:0] bank_shift;
  logic         [ROWS-1:0][EW_WACC_EXP_W:0] part_shift;
  logic         [    31:0]                  score_vscale;

  // Suspend point and the row state held for a resume
  ew_cut_t                                  cut;
  logic         [ROWS-1:0][     EW_M_W-1:0] rowst_bank_m;
  logic         [ROWS-1:0][           31:0] rowst_bank_l;
  logic         [ROWS-1:0]                  rowst_bank_seen;
  logic                                     held_valid;
  ew_rowstate_t                             held_rowst;
  logic         [ROWS-1:0][     EW_M_W-1:0] held_bank_m;
  logic         [ROWS-1:0][           31:0] held_bank_l;
  logic         [ROWS-1:0]                  held_bank_seen;

  ew_softmax #(
      .CFG       (EW_CFG_DEFAULT),
      .score_t   (ew_score_t),
      .prob_t    (ew_prob_t),
      .rowstate_t(ew_rowstate_t)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cut_i              (cut),
      .score_valid_i      (score_valid),
      .score_ready_o      (score_ready),
      .score_i            (score),
      .score_vscale_i     (score_vscale),
      .prob_valid_o       (prob_valid),
      .prob_ready_i       (prob_ready),
      .prob_o             (prob),
      .rowst_valid_o      (rowst_valid),
      .rowst_ready_i      (rowst_ready),
      .rowst_o            (rowst),
      .part_seen_o        (part_seen),
      .bank_seen_o        (bank_seen),
      .bank_shift_o       (bank_shift),
      .part_shift_o       (part_shift),
      .rowst_bank_m_o     (rowst_bank_m),
      .rowst_bank_l_o     (rowst_bank_l),
      .rowst_bank_seen_o  (rowst_bank_seen),
      .restore_valid_i    (held_valid),
      .restore_rowst_i    (held_rowst),
      .restore_bank_m_i   (held_bank_m),
      .restore_bank_l_i   (held_bank_l),
      .restore_bank_seen_i(held_bank_seen)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  ew_score_t        in_q             [   $];
  bit               hold_gen;
  ew_score_t        hold_q           [   $];
  logic      [31:0] hold_vs_q        [   $];
  logic      [31:0] in_vs_q          [   $];
  logic      [31:0] page_vs_q        [   $];
  int               fp8_pct;
  int               fp8_pages;
  int               hit_pv_nonfinite;
  int               hit_pv_scaled;
  ew_job_t          page_q           [   $];
  ew_job_t          pass_q           [   $];
  longint           level            [ROWS];
  longint           anchor           [ROWS];
  int               lone_tok         [ROWS];
  longint           pass_m           [ROWS];
  bit               pass_seen        [ROWS];
  int               pass_count;
  int               lpage_count;
  int               gap_pct;
  int               prob_ready_pct;
  int               rowst_ready_pct;
  int               errors;
  int               probs_checked;
  int               hit_flush;
  int               hit_shift;
  int               hit_clear;
  int               hit_nan;
  int               rows_checked;
  longint           cycle;

  function automatic longint clamp_score(longint value);
    if (value > SCORE_MAX) return SCORE_MAX;
    if (value < SCORE_MIN) return SCORE_MIN;
    return value;
  endfunction

  function automatic longint rand_frac();
    return longint'({$urandom(), $urandom()} & 64'hFFFF_FFFF);
  endfunction

  function automatic longint ceil_score(longint value);
    return (value + ONE - 1) >>> 32;
  endfunction

  // A fraction found by the model glue; a failed search stops the test
  function automatic longint found_frac(int kind);
    longint frac;
    frac = sm_find_frac(kind, int'($urandom()));
    if (frac < 0) $fatal(1, "no fraction of kind %0d found", kind);
    return frac;
  endfunction

  // Offsets below the row's anchor that land on the limits of the exponential
  function automatic longint limit_score(int row);
    longint top;
    longint below;
    top   = anchor[row] * ONE;
    below = longint'($urandom_range(63));
    case ($urandom_range(
        8
    ))
      0: return top - longint'($urandom_range(128)) * ONE;
      1: return top - longint'($urandom_range(127)) * ONE - 1;
      2: return top - 64'sd126 * ONE + (($urandom_range(3) == 0) ? 64'sd0 : rand_frac());
      3: return top - 64'sd127 * ONE + (($urandom_range(3) == 0) ? ONE - 1 : rand_frac());
      4: return top - below * ONE - longint'($urandom_range(1, 400));
      5: return top - (below + 1) * ONE + found_frac(FIND_TIE_P);
      6: return top - (below + 1) * ONE + found_frac(FIND_TIE_P24);
      7: return top - (below + 1) * ONE + found_frac(FIND_CARRY_P24);
      default: return top - below * ONE;
    endcase
  endfunction

  // One token of one row for a page kind
  function automatic longint pick_score(int kind, int row, int tok);
    longint base;
    base = level[row] * ONE;
    case (kind)
      K_FLUSH: begin
        case ($urandom_range(
            3
        ))
          0: return base - 64'sd160 * ONE + rand_frac();
          1: return base - 64'sd126 * ONE + longint'($urandom_range(3));
          2: return base - 64'sd127 * ONE + rand_frac();
          default: return base - longint'($urandom_range(132)) * ONE + rand_frac();
        endcase
      end
      K_LIMIT: begin
        if (tok == 0) return anchor[row] * ONE;
        return clamp_score(limit_score(row));
      end
      K_LONE: begin
        if (tok != lone_tok[row]) return rand_frac();
        case ($urandom_range(
            4
        ))
          0: return (anchor[row] - 1) * ONE + found_frac(FIND_TIE_P24);
          1: return (anchor[row] - 1) * ONE + found_frac(FIND_CARRY_P24);
          2: return (anchor[row] - 1) * ONE + found_frac(FIND_TIE_P);
          3: return anchor[row] * ONE - 1;
          default: return (anchor[row] - 1) * ONE + rand_frac();
        endcase
      end
      K_STEP: begin
        if (tok == 0) return anchor[row] * ONE;
        return clamp_score(anchor[row] * ONE - longint'($urandom_range(20)) * ONE - rand_frac());
      end
      K_EXTREME: begin
        case ($urandom_range(
            3
        ))
          0: return SCORE_MAX;
          1: return SCORE_MIN;
          2: return base;
          default: return clamp_score(base + longint'($signed($urandom_range(8))) * ONE);
        endcase
      end
      default: begin
        if ((tok == 0) && ($urandom_range(3) == 0)) return base;
        return clamp_score(base + (longint'($urandom_range(16)) - 64'sd8) * ONE + rand_frac());
      end
    endcase
  endfunction

  // Adds one pass of pages to the input queue and to the model
  // V scales: near one, any exponent, tiny, zero, negative and nonfinite
  function automatic logic [31:0] gen_vscale();
    logic [31:0] x;
    x = $urandom();
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: x[30:23] = 8'($urandom_range(110, 140));
      4: x[30:23] = 8'($urandom_range(255));
      5: x[30:23] = 8'($urandom_range(1, 70));
      6: x[30:0] = '0;
      7: x[30:23] = 8'hFF;
      8: x = {1'b0, 8'hFF, 23'd0};
      default: x[30:23] = 8'($urandom_range(200, 254));
    endcase
    return x;
  endfunction

  task automatic gen_pass(int pages, bit nonfinite_mode, bit error_mode, int only_kind = K_ANY,
                          int part_size = 0, int force_cmd = -1, bit high = 1'b0);
    logic    [ROWS-1:0] row_on;
    int                 err_at;
    int                 err_code;
    int                 err_detail;
    ew_job_t            job;

    row_on     = ROWS'($urandom());
    row_on     = ($urandom_range(3) == 0) ? row_on : '1;
    err_at     = error_mode ? int'($urandom_range(pages * TOKENS - 1)) : -1;
    err_code   = int'(EW_ST_PAGEFAULT) + int'($urandom_range(1));
    err_detail = int'($urandom());
    for (int r = 0; r < ROWS; r++) begin
      level[r]     = longint'($urandom_range(40)) - 64'sd20;
      pass_seen[r] = 1'b0;
      pass_m[r]    = 0;
    end

    job      = '0;
    job.cmd  = (force_cmd < 0) ? EW_CMD_W'($urandom()) : EW_CMD_W'(force_cmd);
    job.high = high;
    job.pass = EW_PASS_W'(pass_count);
    job.rows = 4'd8;
    pass_count++;

    for (int page = 0; page < pages; page++) begin
      logic   [31:0] page_vs;
      int            kind;
      longint        page_max [ROWS];
      bit            page_seen[ROWS];
      kind = (only_kind == K_ANY) ? int'($urandom_range(K_KINDS - 1)) : only_kind;
      if (kind == K_RISING) begin
        for (int r = 0; r < ROWS; r++) begin
          case ($urandom_range(
              5
          ))
            0: level[r] = level[r] + 64'sd300;
            1: level[r] = level[r] + longint'($urandom_range(40));
            2: level[r] = level[r] + 64'sd1;
            3: level[r] = level[r] + 64'sd254;
            4: level[r] = level[r] + 64'sd255;
            default: level[r] = level[r];
          endcase
          if (level[r] > LEVEL_WRAP) level[r] = -LEVEL_WRAP;
        end
      end

      // The anchor sits on or above the running maximum, so it becomes m
      for (int r = 0; r < ROWS; r++) begin
        longint rise;
        anchor[r] = (pass_seen[r] && (pass_m[r] > level[r])) ? pass_m[r] : level[r];
        if (anchor[r] > ANCHOR_MAX) anchor[r] = ANCHOR_MAX;
        if (kind == K_STEP) begin
          case ($urandom_range(
              5
          ))
            0: rise = 64'sd0;
            1: rise = 64'sd1;
            2: rise = 64'sd254;
            3: rise = 64'sd255;
            4: rise = 64'sd256;
            default: rise = longint'($urandom_range(257, 2000));
          endcase
          if (anchor[r] + rise <= ANCHOR_MAX) anchor[r] = anchor[r] + rise;
          level[r] = anchor[r];
        end
        page_seen[r] = 1'b0;
        page_max[r]  = 0;
        lone_tok[r]  = int'($urandom_range(TOKENS - 1));
      end
      // fp8_pages, when set, holds one format bit a page
      job.fp8 = (fp8_pages >= 0) ? fp8_pages[page] : (int'($urandom_range(99)) < fp8_pct);
      page_vs = job.fp8 ? gen_vscale() : 32'h3F80_0000;
      page_vs_q.push_back(page_vs);
      job.lpage = EW_LPAGE_W'(lpage_count);
      job.part_first = (part_size == 0) ? (page == 0) : (page % part_size == 0);
      job.part_last  = (page == pages - 1) || ((part_size != 0) && (page % part_size == part_size - 1));
      job.part = (part_size == 0) ? '0 : EW_LPAGE_W'(page / part_size);
      job.pass_last = (page == pages - 1);
      sm_page_part(int'(job.part_last));
      job.cmd_last = (page == pages - 1) && ($urandom_range(1) == 0);
      lpage_count++;
      page_q.push_back(job);
      if (page == pages - 1) pass_q.push_back(job);

      for (int tok = 0; tok < TOKENS; tok++) begin
        ew_score_t item;
        item = '0;
        if ((err_at >= 0) && (page * TOKENS + tok >= err_at)) begin
          job.err        = ew_status_e'(err_code);
          job.err_detail = err_detail;
        end
        item.job = job;
        item.tok = 4'(tok);
        for (int r = 0; r < ROWS; r++) begin
          longint value;
          logic   vis;
          logic   nonfinite;
          value = pick_score(kind, r, tok);
          if ((value > SCORE_MAX) || (value < SCORE_MIN)) begin
            $fatal(1, "score %0d of page kind %0d lies outside the score range", value, kind);
          end
          vis = row_on[r] && (kind != K_MASKED) && ((kind != K_SPARSE) || ($urandom_range(1) == 0))
              && ((kind != K_LONE) || (tok == lone_tok[r]));
          nonfinite = nonfinite_mode && ($urandom_range(15) == 0);
          item.score[r] = value[EW_SCORE_W-1:0];
          item.vis[r] = vis;
          item.nonfinite[r] = nonfinite;
          if (vis && (!page_seen[r] || (value > page_max[r]))) page_max[r] = value;
          page_seen[r] = page_seen[r] || vis;
          sm_score(r, value, int'(vis), int'(nonfinite));
        end
        sm_token(tok, int'(job.pass_last), int'(job.err), int'(job.err_detail));
        if (hold_gen) begin
          hold_q.push_back(item);
          hold_vs_q.push_back(page_vs);
        end else begin
          in_q.push_back(item);
          in_vs_q.push_back(page_vs);
        end
      end

      for (int r = 0; r < ROWS; r++) begin
        if (page_seen[r] && (!pass_seen[r] || (ceil_score(page_max[r]) > pass_m[r]))) begin
          pass_m[r] = ceil_score(page_max[r]);
        end
        pass_seen[r] = pass_seen[r] || page_seen[r];
      end
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  typedef logic [4*ROWS+2*ROWS*EW_WACC_EXP_W-1:0] side_t;

  // Results of a high pass that overtook a suspended one, checked after it
  bit           defer_on;
  logic [3:0]   defer_tok;
  ew_prob_t     defer_prob_q   [$];
  side_t        defer_side_q   [$];
  ew_rowstate_t defer_rowst_q  [$];
  int           stale_probs;
  int           marker_probs;
  int           saves_seen;
  int           susp_rows_seen;
  int           susp_ends_seen;
  int           susp_cmd;
  bit           debug;
  int           debug_from;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_valid <= 1'b0;
    end else if (!score_valid || score_ready) begin
      if ((in_q.size() != 0) && (int'($urandom_range(99)) >= gap_pct)) begin
        score        <= in_q.pop_front();
        score_vscale <= in_vs_q.pop_front();
        score_valid  <= 1'b1;
      end else begin
        score_valid <= 1'b0;
      end
    end
  end

  // With stall_armed set, the output is held at the last probability of page
  // stall_lpage of the suspended command until stall_armed is cleared
  bit stall_armed;
  bit stall_on;
  int stall_lpage;

  // With hold_armed set, the output is held from just after the issue of the
  // last token of page stall_lpage until hold_after cycles after the next high
  // page is in
  bit hold_armed;
  int hold_after;
  int hold_step;
  int hold_left;
  bit hold_in;

  always @(posedge clk) begin
    if (!hold_armed) begin
      hold_step <= 0;
      hold_in   <= 1'b0;
    end else if ((hold_step == 0) && dut.u_read.issue && (dut.rtok == 4'(TOKENS - 1))
                 && !dut.u_read.rd_meta_i.job.high && (int'(dut.u_read.rd_meta_i.job.cmd) == susp_cmd)
                 && (int'(dut.u_read.rd_meta_i.job.lpage) == stall_lpage)) begin
      hold_step <= 1;
      hold_left <= hold_after;
    end else if ((hold_step == 1) && hold_in && (hold_left == 0)) begin
      hold_step <= 2;
    end else if (hold_step == 1) begin
      if (hold_in) hold_left <= hold_left - 1;
      if (score_valid && score_ready && score.job.high && (score.tok == 4'(TOKENS - 1))) begin
        hold_in <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!stall_armed) begin
      stall_on = 1'b0;
    end else if (prob_valid && prob_ready && !prob.job.high && (int'(prob.job.cmd) == susp_cmd)
                 && (int'(prob.job.lpage) == stall_lpage) && (prob.tok == 4'(TOKENS - 2))) begin
      stall_on = 1'b1;
    end
    prob_ready  <= !stall_on && (hold_step != 1) && (int'($urandom_range(99)) < prob_ready_pct);
    rowst_ready <= (int'($urandom_range(99)) < rowst_ready_pct);
    cycle       <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles, %0d inputs left, %0d results due", cycle, in_q.size(),
             sm_pending());
    end
  end

  // ===========================================================================
  // Checkers
  // ===========================================================================

  longint prob_cycles[$];
  longint in_cycles[$];
  longint page_end_cycles[$];

  always @(posedge clk) begin
    if (rst_n && score_valid && score_ready) begin
      in_cycles.push_back(cycle);
      if (score.tok == 4'(TOKENS - 1)) page_end_cycles.push_back(cycle);
    end
  end

  task automatic check_prob(input ew_prob_t prob, input side_t side);
    logic [ROWS-1:0]                  part_seen;
    logic [ROWS-1:0]                  bank_seen;
    logic [ROWS-1:0][EW_WACC_EXP_W:0] bank_shift;
    logic [ROWS-1:0][EW_WACC_EXP_W:0] part_shift;
    begin
      int              tok;
      int              err;
      int              detail;
      longint unsigned p;
      int              shift;
      int              vis;
      {part_seen, bank_seen, bank_shift, part_shift} = side;
      for (int r = 0; r < ROWS; r++) begin
        if (prob.vis[r] && (prob.p[r] == '0)) hit_flush++;
        if (prob.rescale[r] == 8'd255) hit_clear++;
        else if (prob.rescale[r] != 8'd0) hit_shift++;
      end
      for (int r = 0; r < ROWS; r++) begin
        if (sm_prob_front(r, tok, err, detail, p, shift, vis) == 0) begin
          $display("ERROR: ", "unexpected probability, tok %0d", prob.tok);
          errors++;
          break;
        end
        if ((page_q.size() != 0) && page_q[0].fp8) begin
          p = (vis != 0) ? sm_mul40(p, page_vs_q[0]) : 64'd0;
          if (&p[38:31]) hit_pv_nonfinite++;
          else if (vis != 0 && page_vs_q[0] != 32'h3F80_0000) hit_pv_scaled++;
        end
        if ((prob.p[r] != EW_X40_W'(p)) || (int'(prob.rescale[r]) != shift) || (int'(prob.vis[r]) != vis)
            || (int'(prob.tok) != tok)) begin
          if (errors < 20) begin
            $display(
                "ERROR: ",
                "prob lpage %0d tok %0d row %0d: p %010h rescale %0d vis %0d, expected tok %0d p %010h rescale %0d vis %0d",
                prob.job.lpage, prob.tok, r, prob.p[r], prob.rescale[r], prob.vis[r], tok, p,
                shift, vis);
          end
          errors++;
        end
        if (r == 0 && ((int'(prob.job.err) != err)
                       || ((err != 0) && (prob.job.err_detail != 32'(detail))))) begin
          $display("ERROR: ", "prob lpage %0d tok %0d: err %0d expected %0d", prob.job.lpage,
                   prob.tok, prob.job.err, err);
          errors++;
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        int exp_part_seen;
        int exp_bank_seen;
        int exp_bank_shift;
        int exp_part_shift;
        if (sm_merge_front(
                r, exp_part_seen, exp_bank_seen, exp_bank_shift, exp_part_shift
            ) != 0) begin
          if ((int'(part_seen[r]) != exp_part_seen) || (int'(bank_seen[r]) != exp_bank_seen)
              || (int'(bank_shift[r]) != exp_bank_shift) || (int'(part_shift[r]) != exp_part_shift))
          begin
            $display(
                "ERROR: ",
                "merge terms lpage %0d row %0d: seen %0d bank %0d shifts %0d %0d, expected %0d %0d %0d %0d",
                prob.job.lpage, r, part_seen[r], bank_seen[r], bank_shift[r], part_shift[r],
                exp_part_seen, exp_bank_seen, exp_bank_shift, exp_part_shift);
            errors++;
          end
          if (exp_part_seen != 0 && exp_bank_seen != 0) merge_adds++;
          if (exp_bank_shift == 4096 || exp_part_shift == 4096) merge_clears++;
          if (r == 0) merges_checked++;
        end
      end
      if ((page_q.size() == 0) || (prob.job.lpage != page_q[0].lpage)
          || (prob.job.cmd != page_q[0].cmd) || (prob.job.pass != page_q[0].pass)
          || (prob.job.pass_last != page_q[0].pass_last)) begin
        $display("ERROR: ", "prob job fields differ from the page sent, lpage %0d", prob.job.lpage);
        errors++;
      end
      if ((prob.tok == 4'(TOKENS - 1)) && prob.job.pass_last && !prob.job.high
          && (prob.job.cmd == EW_CMD_W'(susp_cmd))) begin
        susp_ends_seen++;
      end
      if (prob.tok == 4'(TOKENS - 1) && (page_q.size() != 0)) begin
        void'(page_q.pop_front());
        void'(page_vs_q.pop_front());
      end
      probs_checked++;
      sm_prob_pop();
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && prob_valid && prob_ready) begin
      prob_cycles.push_back(cycle);
      if (job_stale(cut, prob.job)) begin
        stale_probs++;
        if (prob.job.susp) marker_probs++;
      end else if (defer_on && prob.job.high) begin
        // High tokens arrive in order, so a token that carries a high page's
        // job in place of its own breaks the order at once
        if (prob.tok != defer_tok) begin
          $display("ERROR: ", "cycle %0d: high prob cmd %0d lpage %0d tok %0d, expected tok %0d",
                   cycle, prob.job.cmd, prob.job.lpage, prob.tok, defer_tok);
          errors++;
        end
        defer_tok = prob.tok + 1'b1;
        defer_prob_q.push_back(prob);
        defer_side_q.push_back({part_seen, bank_seen, bank_shift, part_shift});
      end else begin
        check_prob(prob, {part_seen, bank_seen, bank_shift, part_shift});
      end
    end
  end

  task automatic check_rowst(input ew_rowstate_t rowst);
    begin
      int          err;
      int          detail;
      int          m;
      int          m_valid;
      int unsigned l;
      int          nan;
      for (int r = 0; r < ROWS; r++) begin
        if (sm_rows_front(r, err, detail, m, m_valid, l, nan) == 0) begin
          $display("ERROR: ", "unexpected row state");
          errors++;
          break;
        end
        if ((int'(rowst.m_valid[r]) != m_valid) || (rowst.l[r] != l)
            || (int'(rowst.nan[r]) != nan)
            || (m_valid != 0 && (int'($signed(
                rowst.m[r]
            )) != m))) begin
          $display(
              "ERROR: ",
              "row state cmd %0d high %0d pass %0d row %0d: m %0d valid %0d l %08h nan %0d, expected m %0d valid %0d l %08h nan %0d",
              rowst.job.cmd, rowst.job.high, rowst.job.pass, r, int'($signed(rowst.m[r])),
              rowst.m_valid[r], rowst.l[r], rowst.nan[r], m, m_valid, l, nan);
          errors++;
        end
        if (r == 0 && ((int'(rowst.job.err) != err)
                       || ((err != 0) && (rowst.job.err_detail != 32'(detail))))) begin
          $display("ERROR: ", "row state pass %0d: err %0d expected %0d", rowst.job.pass,
                   rowst.job.err, err);
          errors++;
        end
      end
      if ((pass_q.size() == 0) || (rowst.job.lpage != pass_q[0].lpage)
          || (rowst.job.cmd != pass_q[0].cmd) || !rowst.job.pass_last) begin
        $display("ERROR: ", "row state job fields differ from the pass sent");
        errors++;
      end
      if (rowst.nan != '0) hit_nan++;
      if (pass_q.size() != 0) void'(pass_q.pop_front());
      rows_checked++;
      sm_rows_pop();
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && rowst_valid && rowst_ready) begin
      if (rowst.job.susp) begin
        held_valid     <= 1'b1;
        held_rowst     <= rowst;
        held_bank_m    <= rowst_bank_m;
        held_bank_l    <= rowst_bank_l;
        held_bank_seen <= rowst_bank_seen;
        saves_seen++;
      end else if (defer_on && rowst.job.high) begin
        defer_rowst_q.push_back(rowst);
      end else begin
        check_rowst(rowst);
        if (rowst.job.cmd == EW_CMD_W'(susp_cmd) && !rowst.job.high) susp_rows_seen++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int   merges_checked;
  int   merge_adds;
  int   merge_clears;

  // ===========================================================================
  // Suspend and resume
  // ===========================================================================

  // The cut is the page of the last probability taken, fixed in the cycle
  // after the armed token is taken, as the output array does
  bit   trig_armed;
  bit   trig_now;
  bit   trig_hit;
  int   trig_lpage;
  int   trig_tok;
  logic cut_clear;
  int   susp_cases;
  int   susp_restores;
  int   susp_part_end;
  int   split_hits;
  bit   trig_score;
  int   cut_end_hits;
  bit   foreign_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut      <= '0;
      trig_hit <= 1'b0;
    end else begin
      if (!trig_armed) trig_hit <= 1'b0;
      if (cut_clear) cut.valid <= 1'b0;
      if (trig_armed && !trig_hit && trig_now) begin
        cut       <= '0;
        cut.valid <= 1'b1;
        cut.none  <= 1'b1;
        cut.cmd   <= EW_CMD_W'(foreign_cut ? (susp_cmd + 2) % 4 : susp_cmd);
        trig_hit  <= 1'b1;
      end else if (trig_armed && !trig_hit && trig_score && score_valid && score_ready
                   && (int'(score.job.lpage) == trig_lpage) && (int'(score.tok) == trig_tok)) begin
        cut       <= '0;
        cut.valid <= 1'b1;
        cut.none  <= 1'b1;
        cut.cmd   <= EW_CMD_W'(susp_cmd);
        trig_hit  <= 1'b1;
      end else if (trig_armed && !trig_hit && !trig_score && prob_valid && prob_ready
                   && (int'(prob.job.cmd) == susp_cmd) && !prob.job.high
                   && (int'(prob.job.lpage) == trig_lpage) && (int'(prob.tok) == trig_tok)) begin
        cut           <= '0;
        cut.valid     <= 1'b1;
        cut.cmd       <= prob.job.cmd;
        cut.pass      <= prob.job.pass;
        cut.part      <= prob.job.part;
        cut.lpage     <= prob.job.lpage;
        cut.part_last <= prob.job.part_last;
        cut.pass_last <= prob.job.pass_last;
        cut.cmd_last  <= prob.job.cmd_last;
        trig_hit      <= 1'b1;
      end
    end
  end

  // A live page whose last score is taken in the cycle the cut arrives
  always @(posedge clk) begin
    if (rst_n && dut.cut_rise && dut.page_in_end) cut_end_hits++;
  end

  // Windows of the directed suspends: the page record at the sum is the last
  // page of an earlier command on the cut's slot, pass and page; it is the
  // last page, after the cut page, of an earlier command on the cut's slot and
  // pass; a high page was taken before the cut; a live page waits behind a
  // stale one; a stale page runs out; a restored resume page is coming in
  // when another command is cut; a running restore page ends; the marker
  // follows a high page that leaves its partition open in the sum; a high page
  // is due in a half while a token of the half's cut page has yet to read the
  // page record, once a case, with the output hold and without
  int reuse_hits;
  int late_hits;
  int ahead_hits;
  int runout_hits;
  int behind_hits;
  int other_hits;
  int mid_hits;
  int run_fills;
  int high_page_ends;
  int discard_hits   [2];
  bit discard_seen;
  bit discard_hold;

  always @(posedge clk) begin
    if (rst_n && dut.cut_rise) begin
      if (dut.u_row.done_valid_q && (dut.u_row.done_meta_q.job.cmd == cut.cmd)
          && (dut.u_row.done_meta_q.job.pass == cut.pass)
          && (dut.u_row.done_meta_q.job.lpage == cut.lpage) && dut.u_row.done_meta_q.job.pass_last
          && !cut.none)
        reuse_hits++;
      if (dut.u_row.done_valid_q && (dut.u_row.done_meta_q.job.cmd == cut.cmd)
          && (dut.u_row.done_meta_q.job.pass == cut.pass)
          && (dut.u_row.done_meta_q.job.lpage > cut.lpage) && dut.u_row.done_meta_q.job.pass_last
          && !cut.none)
        late_hits++;
      if (dut.u_write.wstate_job_q.high && !cut.none) ahead_hits++;
      if ((dut.rtok != '0) && job_stale(cut, dut.u_read.issued_q[dut.rsel].job)) runout_hits++;
      if (dut.full[dut.rsel] && (dut.rtok == '0) && job_stale(cut, dut.u_write.half_job_q[dut.rsel])
          && dut.full[!dut.rsel] && !job_stale(cut, dut.u_write.half_job_q[!dut.rsel]))
        behind_hits++;
      if (dut.u_write.restored_q && !job_stale(cut, dut.u_write.wstate_job_q)) other_hits++;
    end
    if (rst_n && dut.u_row.fill_end && (int'(dut.u_row.fill_kind_q) == 2)) run_fills++;
    if (rst_n && dut.u_row.flush_start && (dut.u_row.sum_tok_q == '0) && !dut.u_row.sum_empty_q
        && dut.u_row.sum_meta_q.job.high)
      mid_hits++;
    if (rst_n && score_valid && score_ready && score.job.high && (score.tok == 4'(TOKENS - 1)))
      high_page_ends++;
    if (rst_n && !discard_seen && dut.full[dut.rsel] && dut.meta_ok[dut.rsel] && (dut.rtok == '0)
        && dut.u_write.half_job_q[dut.rsel].high) begin
      for (int s = 0; s <= RECORD_STAGE; s++) begin
        if (dut.u_read.stage_valid_q[s] && !dut.u_read.stage_marker_q[s]
            && (dut.u_read.stage_half_q[s] == dut.rsel))
          discard_seen = 1'b1;
      end
      if (discard_seen) discard_hits[discard_hold]++;
    end
  end

  // Trace of the suspend machinery, with +debug
  always @(posedge clk) begin
    if (debug && rst_n && (susp_cases >= debug_from)) begin
      if (dut.cut_rise) $display("%0d cut rise dirty %0d", cycle, dut.u_write.dirty);
      if (dut.cut_rise)
        $display(
            "%0d cut rsel %0d rtok %0d full %b wsel %0d halves %0d/%0d %0d/%0d wtok %0d", cycle,
            dut.rsel, dut.rtok, dut.full, dut.wsel, dut.u_write.half_job_q[0].cmd,
            dut.u_write.half_job_q[0].lpage,
            dut.u_write.half_job_q[1].cmd, dut.u_write.half_job_q[1].lpage, dut.u_write.wtok_q);
      if (score_valid && score_ready && (score.tok == 0))
        $display("%0d score in cmd %0d lpage %0d high %0d fp8 %0d stale %0d", cycle, score.job.cmd,
                 score.job.lpage, score.job.high, score.job.fp8, dut.u_write.score_stale);
      if (dut.u_read.issue && (dut.rtok == 0))
        $display("%0d issue cmd %0d lpage %0d", cycle, dut.u_read.rd_meta_i.job.cmd,
                 dut.u_read.rd_meta_i.job.lpage);
      if (dut.u_read.discard) $display("%0d discard", cycle);
      if (dut.issue_marker) $display("%0d marker issue", cycle);
      if (dut.u_row.flush_start)
        $display(
            "%0d flush start tok %0d empty %0d", cycle, dut.u_row.sum_tok_q, dut.u_row.sum_empty_q
        );
      if (dut.u_row.fill_start) $display("%0d fill start", cycle);
      if (dut.u_row.fill_end) $display("%0d fill end kind %0d", cycle, dut.u_row.fill_kind_q);
      if (dut.u_row.save_push) $display("%0d save push l0 %08h", cycle, dut.u_row.done_l_q[0]);
      if (dut.restore_due) $display("%0d restore", cycle);
      if (dut.u_row.sum_valid && (dut.u_row.sum_tok == 4'd15))
        $display(
            "%0d sum page end fill %0d job cmd %0d lpage %0d part_last %0d",
            cycle,
            dut.u_row.fill_active_q,
            dut.u_row.sum_meta_q.job.cmd,
            dut.u_row.sum_meta_q.job.lpage,
            dut.u_row.sum_meta_q.job.part_last
        );
      if (dut.u_row.done_pipe_q[5]) $display("%0d sum page l0 %08h", cycle, dut.u_row.run_sum[0]);
      if (dut.u_row.sum_valid && dut.u_row.fill_active_q)
        $display("%0d fill tok %0d p0 %08h", cycle, dut.u_row.sum_tok, dut.u_row.sum_p[0]);
      if (dut.u_row.sum_valid && !dut.u_row.fill_active_q)
        $display("%0d sum tok %0d p0 %08h", cycle, dut.u_row.sum_tok, dut.u_row.sum_p[0]);
    end
  end

  // Suspend variants
  localparam int SUSP_PLAIN = 0;
  localparam int SUSP_REUSE = 1;  // the last command on the slot ended on the cut's pass and page
  localparam int SUSP_AHEAD = 2;  // the high pass is emitted ahead of the marker
  localparam int SUSP_OTHER = 3;  // another command is cut while the resume page comes in
  localparam int SUSP_LATE = 4;  // the slot is reused once an earlier two-page pass has left
  localparam int SUSP_MID = 5;  // the marker comes between two pages of one high partition
  localparam int SUSP_DISCARD = 6;  // the page after the cut page is discarded ahead of a high page

  // A normal pass is cut for a high pass and resumed from the page after
  // the cut, with the row state the softmax unit saved
  task automatic gen_susp(int pages, int part_size, bit none_case, bit split_next = 1'b0,
                          int mode = SUSP_PLAIN);
    ew_score_t cq[$], hq[$], rq[$];
    logic [31:0] cvq[$], hvq[$], rvq[$];
    ew_score_t marker;
    int        page;
    int        marks;
    int        saves;
    int        rows_seen;
    int        ends_seen;
    int        waited;
    bit        need;
    bit        first_set;
    bit        ahead;
    int        first_lpage;
    ew_cut_t   seen;
    int        sent;
    int        late_probs;
    int        late_rows;
    int        high_pages;
    int        high_part;
    int        mid_split;
    int        discard_page;

    wait_idle();
    susp_cmd = int'($urandom_range(3));

    // With SUSP_DISCARD the cut page's half takes a high page while the page
    // after the cut page waits in the other half. Without the output hold, the
    // two FP8 pages ahead of a BF16 cut page each delay the next issue by the
    // FP8 stages, so the input runs a page ahead of the read side.
    if (mode == SUSP_DISCARD) begin
      discard_page = int'($urandom_range(3, pages - 2));
      fp8_pages    = int'($urandom_range(255));
      if (!discard_hold) begin
        fp8_pages[discard_page-3+:4] = 4'b0101;
      end
      discard_seen = 1'b0;
    end

    // A one-page pass on the same slot, whose pass and page the cut page reuses
    if (mode == SUSP_REUSE) begin
      gen_pass(1, 1'b0, 1'b0, K_ANY, 0, susp_cmd, 1'b0);
      wait_idle();
      pass_count--;
      lpage_count--;
    end

    // A two-page pass on the same slot, whose first page the cut page reuses.
    // The next command follows as soon as the pass's probabilities and row
    // state have been taken, because a slot is freed only at its command's
    // completion.
    if (mode == SUSP_LATE) begin
      late_probs = probs_checked + 2 * TOKENS;
      late_rows  = rows_checked + 1;
      gen_pass(2, 1'b0, 1'b0, K_ANY, 0, susp_cmd, 1'b0);
      waited = 0;
      while ((probs_checked < late_probs) || (rows_checked < late_rows)) begin
        @(posedge clk);
        if (++waited > 20000) $fatal(1, "earlier command on slot %0d never finished", susp_cmd);
      end
      pass_count--;
      lpage_count -= 2;
    end
    hold_gen = 1'b1;
    gen_pass(pages, (mode == SUSP_AHEAD), (mode == SUSP_AHEAD), K_ANY, part_size, susp_cmd, 1'b0);
    cq  = hold_q;
    cvq = hold_vs_q;
    hold_q.delete();
    hold_vs_q.delete();

    // A BF16 high page after an FP8 cut page would wait for the FP8 stages
    if (mode == SUSP_DISCARD) begin
      fp8_pages    = int'($urandom_range(255));
      fp8_pages[0] = cq[discard_page*TOKENS].job.fp8;
    end
    high_pages = int'($urandom_range(1, 3));
    high_part  = int'($urandom_range(0, 2));
    if (mode == SUSP_MID) begin
      high_pages = int'($urandom_range(2, 4));
      high_part  = ($urandom_range(1) == 0) ? 0 : 2;
    end
    gen_pass(high_pages, 1'b0, 1'b0, K_ANY, high_part, (susp_cmd + 1) % 4, 1'b1);
    hq  = hold_q;
    hvq = hold_vs_q;
    hold_q.delete();
    hold_vs_q.delete();
    hold_gen  = 1'b0;
    fp8_pages = -1;
    defer_on  = 1'b1;
    defer_tok = '0;
    rows_seen = susp_rows_seen;
    ends_seen = susp_ends_seen;

    // Ahead of the marker, the high pass either follows every page of the
    // task or, taken before the cut, the page after the cut page
    ahead = ((mode == SUSP_AHEAD) && ($urandom_range(2) != 0)) || (mode == SUSP_DISCARD);
    if (none_case) begin
      trig_now   = 1'b1;
      trig_armed = 1'b1;
    end else begin
      page     = int'($urandom_range(pages - 2));
      trig_tok = int'($urandom_range(TOKENS - 1));
      if (mode == SUSP_REUSE) begin
        page     = 0;
        trig_tok = int'($urandom_range(TOKENS - 2));
      end
      if (mode == SUSP_LATE) begin
        page     = 0;
        trig_tok = int'($urandom_range(1));
      end
      // An FP8 cut page before a BF16 page holds the next page's issue until
      // the cut arrives, so the high page waits behind a stale page
      if (ahead && (mode == SUSP_AHEAD)) begin
        trig_tok = TOKENS - 1;
        for (int n = 0; n <= pages - 2; n++) begin
          if (cq[n*TOKENS].job.fp8 && !cq[(n+1)*TOKENS].job.fp8) page = n;
        end
      end
      // The cut token leaves the output by the issue of the cut page's last
      // token, which for an FP8 page is three tokens earlier
      if (mode == SUSP_DISCARD) begin
        page     = discard_page;
        trig_tok = int'($urandom_range(cq[page*TOKENS].job.fp8 ? 5 : 8));
      end
      trig_lpage = int'(cq[page*TOKENS].job.lpage);
      trig_armed = 1'b1;
    end
    // With split_next set, the first score of the page after the cut page is the
    // last one sent before the cut, and the rest follow once it is held
    sent = (split_next && !none_case) ? (page + 1) * TOKENS + 1 : cq.size();
    if (ahead) sent = (page + 2) * TOKENS;
    for (int i = 0; i < sent; i++) begin
      in_q.push_back(cq[i]);
      in_vs_q.push_back(cvq[i]);
    end

    // The output holds at the cut page's last probability until the high
    // pass's first page is in. With SUSP_DISCARD it may hold from the issue
    // of the cut page's last token until the high page is ready.
    if (ahead) begin
      int ends;
      ends        = high_page_ends;
      stall_lpage = trig_lpage;
      stall_armed = (mode == SUSP_AHEAD);
      if (mode == SUSP_DISCARD) begin
        hold_after = int'($urandom_range(3, 6));
        hold_armed = discard_hold;
      end
      foreach (hq[i]) begin
        in_q.push_back(hq[i]);
        in_vs_q.push_back(hvq[i]);
      end
      if (mode == SUSP_AHEAD) begin
        waited = 0;
        while (high_page_ends == ends) begin
          @(posedge clk);
          if (++waited > 20000) $fatal(1, "high page ahead of command %0d never taken", susp_cmd);
        end
        repeat (8) @(posedge clk);
        stall_armed = 1'b0;
      end
    end
    while (!cut.valid) @(posedge clk);
    if (split_next && (in_q.size() == 0) && !score_valid) split_hits++;
    if (!ahead) begin
      for (int i = sent; i < cq.size(); i++) begin
        in_q.push_back(cq[i]);
        in_vs_q.push_back(cvq[i]);
      end
    end
    seen            = cut;
    trig_armed      = 1'b0;
    trig_now        = 1'b0;
    need            = !(seen.none || seen.pass_last || seen.cmd_last);

    // With SUSP_MID the marker follows a high page that does not end its
    // partition, as when the scheduler emits it behind part of a high command
    mid_split = 0;
    if (mode == SUSP_MID) begin
      do begin
        mid_split = int'($urandom_range(high_pages - 2));
      end while ((high_part != 0) && (mid_split % high_part == high_part - 1));
      mid_split = (mid_split + 1) * TOKENS;
      for (int i = 0; i < mid_split; i++) begin
        in_q.push_back(hq[i]);
        in_vs_q.push_back(hvq[i]);
      end
    end

    // The marker follows every stale score, and the high pass follows it
    // unless it was emitted ahead of it
    marker          = '0;
    marker.job      = cq[0].job;
    marker.job.susp = 1'b1;
    marker.tok      = 4'(TOKENS - 1);
    marks           = marker_probs;
    saves           = saves_seen;
    if ((mode == SUSP_AHEAD) && !ahead) begin
      foreach (hq[i]) begin
        in_q.push_back(hq[i]);
        in_vs_q.push_back(hvq[i]);
      end
    end
    in_q.push_back(marker);
    in_vs_q.push_back(32'h3F80_0000);
    if ((mode != SUSP_AHEAD) && !ahead) begin
      for (int i = mid_split; i < hq.size(); i++) begin
        in_q.push_back(hq[i]);
        in_vs_q.push_back(hvq[i]);
      end
    end
    waited = 0;
    while ((marker_probs == marks) || (need && (saves_seen == saves))) begin
      @(posedge clk);
      if (++waited > 20000) $fatal(1, "suspend of command %0d never finished", susp_cmd);
    end
    if (!need && (saves_seen != saves)) begin
      $display("ERROR: a row state was saved for a cut that needs none");
      errors++;
    end
    @(posedge clk);
    #1 cut_clear = 1'b1;
    @(posedge clk);
    #1 cut_clear = 1'b0;
    susp_cases++;
    if (need && seen.part_last) susp_part_end++;
    if (debug) begin
      $display(
          "suspend %0d: cmd %0d pages %0d part %0d cut none %0d lpage %0d part %0d part_last %0d, first lpage %0d",
          susp_cases, susp_cmd, pages, part_size, seen.none, seen.lpage, seen.part, seen.part_last,
          cq[0].job.lpage);
      for (int r = 0; r < ROWS; r++) begin
        $display("  held row %0d: m %0d valid %0d l %08h bank m %0d l %08h seen %0d", r,
                 int'($signed(held_rowst.m[r])), held_rowst.m_valid[r], held_rowst.l[r],
                 int'($signed(held_bank_m[r])), held_bank_l[r], held_bank_seen[r]);
      end
    end

    // Resumed pages
    first_set = 1'b0;
    foreach (cq[i]) begin
      ew_score_t item;
      item = cq[i];
      if (!(seen.none || (item.job.pass > seen.pass)
            || ((item.job.pass == seen.pass) && (item.job.lpage > seen.lpage))))
        continue;
      if (!first_set) begin
        first_set   = 1'b1;
        first_lpage = int'(item.job.lpage);
        if (need && (!item.job.part_first || (seen.part != '0) || seen.part_last)) susp_restores++;
      end
      if (int'(item.job.lpage) == first_lpage) begin
        item.job.resume    = 1'b1;
        item.job.susp_bank = !seen.none && ((seen.part != '0) || seen.part_last);
      end
      rq.push_back(item);
      rvq.push_back(cvq[i]);
    end

    // Another command is cut, as none, once the resume page's restore pages
    // have been fed and while the rest of the page is held back. Its marker
    // follows the resumed pass.
    if (mode == SUSP_OTHER) begin
      int split;
      int fills;
      split = int'($urandom_range(1, TOKENS - 2));
      fills = run_fills;
      for (int i = 0; i < split; i++) begin
        in_q.push_back(rq.pop_front());
        in_vs_q.push_back(rvq.pop_front());
      end
      waited = 0;
      while (run_fills == fills) begin
        @(posedge clk);
        if (++waited > 20000) $fatal(1, "restore of command %0d never fed", susp_cmd);
      end
      foreign_cut = 1'b1;
      trig_now    = 1'b1;
      trig_armed  = 1'b1;
      while (!cut.valid) @(posedge clk);
      trig_armed  = 1'b0;
      trig_now    = 1'b0;
      foreign_cut = 1'b0;
    end
    while (rq.size() != 0) begin
      in_q.push_back(rq.pop_front());
      in_vs_q.push_back(rvq.pop_front());
    end
    if (mode == SUSP_OTHER) begin
      marker          = '0;
      marker.job.cmd  = EW_CMD_W'((susp_cmd + 2) % 4);
      marker.job.susp = 1'b1;
      marker.tok      = 4'(TOKENS - 1);
      marks           = marker_probs;
      in_q.push_back(marker);
      in_vs_q.push_back(32'h3F80_0000);
      waited = 0;
      while (marker_probs == marks) begin
        @(posedge clk);
        if (++waited > 40000) $fatal(1, "marker of the other command never left");
      end
      @(posedge clk);
      #1 cut_clear = 1'b1;
      @(posedge clk);
      #1 cut_clear = 1'b0;
    end

    // The high pass's results are checked once the resumed pass is done. Its
    // row state can leave ahead of its last probabilities, because the two
    // streams are not ordered, so both are waited for.
    waited = 0;
    while ((susp_rows_seen == rows_seen) || (susp_ends_seen == ends_seen)) begin
      @(posedge clk);
      if (++waited > 40000) $fatal(1, "resumed command %0d never finished", susp_cmd);
    end
    defer_on = 1'b0;
    while (defer_prob_q.size() != 0) begin
      check_prob(defer_prob_q.pop_front(), defer_side_q.pop_front());
    end
    while (defer_rowst_q.size() != 0) check_rowst(defer_rowst_q.pop_front());
    hold_armed = 1'b0;
    wait_idle();
  endtask

  // Suspends in the windows of the running state: a slot reused on the cut's
  // pass and page, a high pass ahead of the marker or around it, and another
  // command's cut while a restored page comes in
  // One call site only: Verilator inlines every call of gen_susp into the
  // test's initial block, whose C++ then takes g++ minutes at -O1.
  task automatic directed_susp(int mode, int count);
    int kind;
    int pages;
    int part_size;

    gap_pct         = 10;
    prob_ready_pct  = 80;
    rowst_ready_pct = 70;
    fp8_pct         = 50;
    kind            = (mode inside {SUSP_REUSE, SUSP_LATE, SUSP_AHEAD, SUSP_MID, SUSP_DISCARD}) ? mode
                    : SUSP_OTHER;
    for (int n = 0; n < count; n++) begin
      pages     = (kind == SUSP_DISCARD) ? int'($urandom_range(5, 7))
                : int'($urandom_range(3, (kind == SUSP_AHEAD) ? 8 : 6));
      part_size = (kind == SUSP_AHEAD) ? int'($urandom_range(0, 3))
                : (kind inside {SUSP_MID, SUSP_DISCARD}) ? int'($urandom_range(0, 2)) : 0;

      // Every other discard case runs with no output backpressure and no gaps
      if (kind == SUSP_DISCARD) begin
        discard_hold    = n[0];
        gap_pct         = discard_hold ? 10 : 0;
        prob_ready_pct  = discard_hold ? 80 : 100;
        rowst_ready_pct = discard_hold ? 70 : 100;
      end
      gen_susp(pages, part_size, 1'b0, 1'b0, kind);
    end
  endtask

  // A normal command is cut before any page, in the cycle in which the last
  // score of a high pass's first page is taken into an empty buffer. The high
  // page must stay, and the normal pass then runs from its first page.
  task automatic cut_at_page_end();
    ew_score_t cq[$];
    logic [31:0] cvq[$];
    ew_score_t marker;
    int        marks;
    int        saves;
    int        rows_seen;
    int        hits;
    int        waited;

    wait_idle();
    gap_pct        = 0;
    prob_ready_pct = 100;
    susp_cmd       = int'($urandom_range(3));
    hits           = cut_end_hits;
    trig_lpage     = lpage_count;
    trig_tok       = TOKENS - 2;
    trig_score     = 1'b1;
    trig_armed     = 1'b1;
    gen_pass(int'($urandom_range(1, 3)), 1'b0, 1'b0, K_ANY, 0, (susp_cmd + 1) % 4, 1'b1);
    hold_gen = 1'b1;
    gen_pass(int'($urandom_range(1, 3)), 1'b0, 1'b0, K_ANY, int'($urandom_range(0, 2)), susp_cmd,
             1'b0);
    cq  = hold_q;
    cvq = hold_vs_q;
    hold_q.delete();
    hold_vs_q.delete();
    hold_gen   = 1'b0;
    rows_seen  = susp_rows_seen;
    while (!cut.valid) @(posedge clk);
    trig_armed = 1'b0;
    trig_score = 1'b0;

    marker          = '0;
    marker.job      = cq[0].job;
    marker.job.susp = 1'b1;
    marker.tok      = 4'(TOKENS - 1);
    marks           = marker_probs;
    saves           = saves_seen;
    in_q.push_back(marker);
    in_vs_q.push_back(32'h3F80_0000);
    waited = 0;
    while (marker_probs == marks) begin
      @(posedge clk);
      if (++waited > 20000) $fatal(1, "marker of command %0d never left", susp_cmd);
    end
    if (saves_seen != saves) begin
      $display("ERROR: a row state was saved for a cut before any page");
      errors++;
    end
    @(posedge clk);
    #1 cut_clear = 1'b1;
    @(posedge clk);
    #1 cut_clear = 1'b0;
    if (cut_end_hits == hits) begin
      $display("ERROR: the cut did not arrive with the last score of a page");
      errors++;
    end

    foreach (cq[i]) begin
      ew_score_t item;
      item = cq[i];
      if (int'(item.job.lpage) == int'(cq[0].job.lpage)) item.job.resume = 1'b1;
      in_q.push_back(item);
      in_vs_q.push_back(cvq[i]);
    end
    waited = 0;
    while (susp_rows_seen == rows_seen) begin
      @(posedge clk);
      if (++waited > 40000) $fatal(1, "command %0d never finished after its cut", susp_cmd);
    end
    wait_idle();
  endtask

  // Scores taken by an idle unit while its probabilities are held off: two
  // whole pages and the slots of the third already issued
  task automatic blocked_fill(output int taken);
    int base;
    int quiet;
    wait_idle();
    gap_pct        = 0;
    prob_ready_pct = 0;
    fp8_pct        = 0;
    base           = in_cycles.size();
    gen_pass(3, 1'b0, 1'b0);
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (score_valid && !score_ready) quiet++;
      else quiet = 0;
    end
    taken          = in_cycles.size() - base;
    prob_ready_pct = 100;
    wait_idle();
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if ((in_q.size() == 0) && !score_valid && (sm_pending() == 0)) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic random_passes(int count);
    for (int n = 0; n < count; n++) begin
      gen_pass(int'($urandom_range(1, 5)), ($urandom_range(4) == 0), ($urandom_range(5) == 0));
    end
  endtask

  // Each directed window must have been reached
  task automatic check_windows(string name);
    $display(
        "windows: %0d pass-end records on a reused slot, %0d cuts behind a later pass end of the slot, %0d high pages ahead of a cut, %0d live pages behind a stale one, %0d run-outs, %0d other cuts in a restored page, %0d markers in an open high partition",
        reuse_hits, late_hits, ahead_hits, behind_hits, runout_hits, other_hits, mid_hits);
    $display(
        "windows: %0d high pages due behind their half's cut page after a discard, %0d with the output held",
        discard_hits[0] + discard_hits[1], discard_hits[1]);
    if ((((name == "") || (name == "reuse")) && (reuse_hits == 0))
        || ((name == "late") && (late_hits == 0))
        || (((name == "") || (name == "ahead"))
            && ((ahead_hits == 0) || (behind_hits == 0) || (runout_hits == 0)))
        || (((name == "") || (name == "other")) && (other_hits == 0))
        || (((name == "") || (name == "mid")) && (mid_hits == 0))
        || ((name == "discard") && ((discard_hits[0] == 0) || (discard_hits[1] == 0)))) begin
      $display("ERROR: a directed suspend window was not reached");
      errors++;
    end
  endtask

  initial begin
    int    seed;
    int    mode;
    string directed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    debug  = $test$plusargs("debug");
    if (!$value$plusargs("debug_from=%d", debug_from)) debug_from = 0;
    hold_gen         = 1'b0;
    defer_on         = 1'b0;
    trig_armed       = 1'b0;
    trig_now         = 1'b0;
    trig_score       = 1'b0;
    cut_end_hits     = 0;
    foreign_cut      = 1'b0;
    stall_armed      = 1'b0;
    reuse_hits       = 0;
    late_hits        = 0;
    ahead_hits       = 0;
    runout_hits      = 0;
    behind_hits      = 0;
    other_hits       = 0;
    mid_hits         = 0;
    run_fills        = 0;
    high_page_ends   = 0;
    discard_hits     = '{0, 0};
    discard_seen     = 1'b1;
    discard_hold     = 1'b0;
    fp8_pages        = -1;
    hold_armed       = 1'b0;
    cut_clear        = 1'b0;
    held_valid       = 1'b0;
    stale_probs      = 0;
    marker_probs     = 0;
    saves_seen       = 0;
    susp_rows_seen   = 0;
    susp_ends_seen   = 0;
    susp_cmd         = 0;
    susp_cases       = 0;
    susp_restores    = 0;
    susp_part_end    = 0;
    split_hits       = 0;
    merges_checked   = 0;
    merge_adds       = 0;
    merge_clears     = 0;
    probs_checked    = 0;
    rows_checked     = 0;
    cycle            = 0;
    pass_count       = 0;
    lpage_count      = 0;
    gap_pct          = 0;
    prob_ready_pct   = 100;
    rowst_ready_pct  = 100;
    fp8_pct          = 0;
    hit_pv_nonfinite = 0;
    hit_pv_scaled    = 0;
    sm_reset();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // One directed suspend variant alone, with +directed=reuse, late, ahead,
    // other, mid or discard
    if ($value$plusargs("directed=%s", directed)) begin
      case (directed)
        "reuse": mode = SUSP_REUSE;
        "late": mode = SUSP_LATE;
        "ahead": mode = SUSP_AHEAD;
        "other": mode = SUSP_OTHER;
        "mid": mode = SUSP_MID;
        "discard": mode = SUSP_DISCARD;
        default: $fatal(1, "unknown directed test %s", directed);
      endcase
      directed_susp(mode, 24);
      check_windows(directed);
      if (errors != 0) $fatal(1, "%0d mismatches", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Back-to-back pages, no gaps and no backpressure
    gen_pass(8, 1'b0, 1'b0);
    wait_idle();
    begin
      int stalls;
      stalls = 0;
      for (int n = 1; n < in_cycles.size(); n++) begin
        if (in_cycles[n] != in_cycles[n-1] + 1) stalls++;
      end
      for (int n = 1; n < prob_cycles.size(); n++) begin
        if (prob_cycles[n] != prob_cycles[n-1] + 1) stalls++;
      end
      if ((stalls != 0) || (in_cycles.size() != 8 * TOKENS) || (prob_cycles.size() != 8 * TOKENS))
      begin
        $display("ERROR: ", "streaming: %0d bubbles over %0d inputs and %0d outputs", stalls,
                 in_cycles.size(), prob_cycles.size());
        errors++;
      end
      $display("latency: last score of a page in to first p out, %0d cycles",
               prob_cycles[0] - page_end_cycles[0]);
    end

    // The same stream with FP8 values
    fp8_pct = 100;
    in_cycles.delete();
    prob_cycles.delete();
    page_end_cycles.delete();
    gen_pass(8, 1'b0, 1'b0);
    wait_idle();
    begin
      int stalls;
      stalls = 0;
      for (int n = 1; n < in_cycles.size(); n++) begin
        if (in_cycles[n] != in_cycles[n-1] + 1) stalls++;
      end
      for (int n = 1; n < prob_cycles.size(); n++) begin
        if (prob_cycles[n] != prob_cycles[n-1] + 1) stalls++;
      end
      if ((stalls != 0) || (in_cycles.size() != 8 * TOKENS) || (prob_cycles.size() != 8 * TOKENS))
      begin
        $display("ERROR: ", "FP8 streaming: %0d bubbles over %0d inputs and %0d outputs", stalls,
                 in_cycles.size(), prob_cycles.size());
        errors++;
      end
      $display("FP8 latency: last score of a page in to first p out, %0d cycles",
               prob_cycles[0] - page_end_cycles[0]);
    end
    fp8_pct = 40;

    // One visible token per row in one-page passes, so l equals its p24
    repeat (40) gen_pass(1, 1'b0, 1'b0, K_LONE);
    wait_idle();

    // Random traffic
    gap_pct         = 30;
    prob_ready_pct  = 70;
    rowst_ready_pct = 40;
    random_passes(60);
    wait_idle();

    // Heavy output backpressure, row state nearly blocked
    gap_pct         = 5;
    prob_ready_pct  = 30;
    rowst_ready_pct = 3;
    random_passes(20);
    wait_idle();

    // Row state held off while one-page passes stream in
    gap_pct         = 0;
    prob_ready_pct  = 100;
    rowst_ready_pct = 0;
    repeat (6) gen_pass(1, 1'b0, 1'b0);
    repeat (300) @(posedge clk);
    rowst_ready_pct = 100;
    wait_idle();

    // Split-K partitions of 1, 2, 3 and 5 pages, then random sizes
    gap_pct         = 10;
    prob_ready_pct  = 80;
    rowst_ready_pct = 60;
    gen_pass(6, 1'b0, 1'b0, K_ANY, 1);
    gen_pass(6, 1'b0, 1'b0, K_ANY, 2);
    gen_pass(7, 1'b0, 1'b0, K_ANY, 3);
    gen_pass(11, 1'b0, 1'b0, K_ANY, 5);
    repeat (4) gen_pass(6, 1'b0, 1'b0, K_STEP, 1);
    repeat (4) gen_pass(6, 1'b0, 1'b0, K_EXTREME, 2);
    for (int n = 0; n < 30; n++) begin
      gen_pass(int'($urandom_range(1, 8)), ($urandom_range(4) == 0), ($urandom_range(5) == 0),
               K_ANY, int'($urandom_range(1, 4)));
    end
    wait_idle();
    $display("checked %0d partition ends, %0d row merges with an add, %0d with a clearing shift",
             merges_checked, merge_adds, merge_clears);
    if ((merge_adds == 0) || (merge_clears == 0)) begin
      $display("ERROR: partition merge cases not reached");
      errors++;
    end

    // Suspend at random tokens with split-K partitions and FP8 pages, and
    // before any page
    gap_pct         = 10;
    prob_ready_pct  = 80;
    rowst_ready_pct = 70;
    fp8_pct         = 50;
    gen_susp(4, 0, 1'b0);
    gen_susp(6, 2, 1'b0);
    gen_susp(5, 1, 1'b0);
    gen_susp(3, 0, 1'b1);
    for (int n = 0; n < 24; n++) begin
      gap_pct = int'($urandom_range(30));
      gen_susp(int'($urandom_range(2, 8)), int'($urandom_range(0, 3)), ($urandom_range(7) == 0));
    end
    $display(
        "suspends: %0d, %0d resumed with a restore, %0d cut at a partition end, %0d stale probabilities dropped, %0d markers",
        susp_cases, susp_restores, susp_part_end, stale_probs, marker_probs);
    if ((susp_restores == 0) || (susp_part_end == 0) || (marker_probs != susp_cases)) begin
      $display("ERROR: a suspend case was not reached");
      errors++;
    end

    // Reset in mid-traffic, then a score in the first cycle after it
    gap_pct         = 10;
    prob_ready_pct  = 80;
    rowst_ready_pct = 50;
    random_passes(6);
    repeat (int'($urandom_range(40, 120))) @(posedge clk);
    rst_n = 1'b0;
    in_q.delete();
    in_vs_q.delete();
    page_q.delete();
    page_vs_q.delete();
    pass_q.delete();
    sm_reset();
    repeat (3) @(posedge clk);
    gap_pct = 0;
    random_passes(15);
    #1 rst_n = 1'b1;
    @(posedge clk);
    gap_pct = 20;
    wait_idle();

    // Suspends whose next page has only its first score in, then the blocked
    // fill again, which must take as many scores as from an idle unit
    begin
      int fill_fresh;
      int fill_after;
      blocked_fill(fill_fresh);
      gap_pct         = 0;
      prob_ready_pct  = 80;
      rowst_ready_pct = 70;
      for (int n = 0; n < 4; n++) gen_susp(4, int'($urandom_range(0, 2)), 1'b0, 1'b1);
      blocked_fill(fill_after);
      $display("blocked fill: %0d scores from an idle unit, %0d after %0d split suspends",
               fill_fresh, fill_after, split_hits);
      if ((fill_fresh <= 2 * TOKENS) || (fill_after != fill_fresh) || (split_hits == 0)) begin
        $display("ERROR: blocked fill differs after a suspend, or a split suspend was not reached");
        errors++;
      end
    end

    // Cuts that arrive with the last score of a high page
    prob_ready_pct  = 100;
    rowst_ready_pct = 100;
    for (int n = 0; n < 4; n++) cut_at_page_end();
    $display("cuts with the last score of a live page in the same cycle: %0d", cut_end_hits);

    directed_susp(SUSP_REUSE, 4);
    directed_susp(SUSP_AHEAD, 6);
    directed_susp(SUSP_OTHER, 4);
    directed_susp(SUSP_MID, 4);
    check_windows("");

    $display("checked %0d probabilities and %0d row states", probs_checked, rows_checked);
    $display("covered: %0d flushed p, %0d rescales, %0d clearing rescales, %0d row states with NaN",
             hit_flush, hit_shift, hit_clear, hit_nan);
    $display("covered: %0d scaled pv, %0d nonfinite pv", hit_pv_scaled, hit_pv_nonfinite);
    if ((hit_flush == 0) || (hit_shift == 0) || (hit_clear == 0) || (hit_nan == 0)
        || (hit_pv_scaled == 0) || (hit_pv_nonfinite == 0)) begin
      $display("ERROR: a cover point was not reached");
      errors++;
    end
    if (sm_covers() != $size(COVER_NAMES)) begin
      $display("ERROR: model glue counts %0d limit cases, testbench names %0d", sm_covers(),
               $size(COVER_NAMES));
      errors++;
    end
    for (int n = 0; n < $size(COVER_NAMES); n++) begin
      string note;
      note = "";
      if (n == COVER_CARRY_P) note = " (unreachable)";
      $display("covered: %0d tokens with %s%s", sm_cover(n), COVER_NAMES[n], note);
      if ((sm_cover(n) == 0) && (n != COVER_CARRY_P)) begin
        $display("ERROR: limit case not reached: %s", COVER_NAMES[n]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
