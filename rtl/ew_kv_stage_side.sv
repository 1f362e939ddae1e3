// =============================================================================
// ew_kv_stage_side.sv
// One side of the staging buffer: banks, readiness, chunk reads
// =============================================================================

module ew_kv_stage_side
  import ew_pkg::*;
  import ew_kv_fetch_pkg::app_skip_lo;
  import ew_kv_fetch_pkg::app_skip_hi;
#(
    parameter ew_cfg_t     CFG          = EW_CFG_DEFAULT,
    parameter bit          SIDE         = 1'b0,
    parameter int unsigned PTR_W        = 6,
    parameter type         stage_wr_t   = ew_stage_wr_t,
    parameter type         stage_done_t = ew_stage_done_t,
    parameter type         app_wr_t     = ew_app_wr_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Landed beats and finished bursts
    input logic        [1:0] wr_valid_i,
    input stage_wr_t   [1:0] wr_i,
    input logic        [1:0] done_valid_i,
    input stage_done_t [1:0] done_i,

    // Append store writes and claims
    input logic    app_wr_valid_i,
    input app_wr_t app_wr_i,
    input logic    app_claim_valid_i,
    input logic    app_claim_high_i,

    // Page record at the issue pointer
    input  logic [    PTR_W-1:0] wr_ptr_i,
    output logic [    PTR_W-1:0] issue_ptr_o,
    output logic [    PTR_W-1:0] retire_ptr_o,
    output logic [    PTR_W-1:0] retire_next_o,
    input  logic [EW_UNIT_W-1:0] rec_unit_i,
    input  logic [          5:0] rec_units_i,
    input  logic [          1:0] rec_dcode_i,
    input  logic                 rec_fp8_i,
    input  logic                 rec_err_ok_i,
    input  logic                 rec_stale_i,
    input  logic                 rec_hold_i,
    input  logic                 rec_bad_i,
    input  logic [          1:0] rec_resp_i,
    input  logic                 rec_high_i,
    input  logic [          3:0] rec_tok_hi_i,
    input  logic                 rec_app_here_i,
    input  logic [          3:0] rec_app_tok_i,
    input  logic [          2:0] rec_app_row_i,
    input  logic                 rec_app_ready_i,
    input  logic                 rec_app_fail_i,

    // Chunk stream
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output logic      [3:0] out_tok_o,
    output logic      [1:0] out_chunk_o,
    output logic            out_tok_end_o,
    output logic            out_nodata_o,
    output logic            out_err_o,
    output logic      [1:0] out_err_detail_o,
    output logic      [7:0] out_kexp_o,
    output ew_chunk_t       out_data_o,

    // Block freed
    output logic       free_valid_o,
    output logic [5:0] free_units_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned UNITS = CFG.stage_bytes / 256;
  localparam int unsigned UNIT_W = $clog2(UNITS);
  localparam int unsigned BEAT_W = UNIT_W + 2;
  localparam int unsigned BANKS = 16;
  localparam int unsigned WORDS = 64;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned BANK_BITS = 256;
  localparam int unsigned APP_MACROS = 4;
  localparam int unsigned APP_WORD_W = 6;
  localparam logic [3:0] LAST_TOK = 4'd15;

  // ===========================================================================
  // Landing
  // ===========================================================================

  logic        [1:0]                land;
  logic        [1:0][   BEAT_W-1:0] land_beat;
  logic        [1:0]                hold_valid_q;
  logic        [1:0][   BEAT_W-1:0] hold_beat_q;
  logic        [1:0][EW_DATA_W-1:0] hold_data_q;
  logic        [1:0]                hold_done_q;
  stage_done_t [1:0]                hold_done_rec_q;
  logic        [1:0]                defer;
  logic        [1:0]                done_defer;
  logic        [1:0]                land_write;
  logic                             bank_read_go;
  logic        [3:0]                done_apply;
  stage_done_t [3:0]                done_apply_rec;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      land[p]      = wr_valid_i[p] && (wr_i[p].side == SIDE);
      land_beat[p] = wr_i[p].offset[6+:BEAT_W];
    end
  end

  // ===========================================================================
  // Unit readiness
  // ===========================================================================

  logic [UNITS-1:0] done_q;
  logic [UNITS-1:0] bad_q;
  logic [UNITS-1:0] resp_hi_q;
  logic [UNITS-1:0] resp_lo_q;
  logic [UNITS-1:0] page_units;
  logic             release_page;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q    <= '0;
      bad_q     <= '0;
      resp_hi_q <= '0;
      resp_lo_q <= '0;
    end else begin
      if (release_page) begin
        done_q    <= done_q & ~page_units;
        bad_q     <= bad_q & ~page_units;
        resp_hi_q <= resp_hi_q & ~page_units;
        resp_lo_q <= resp_lo_q & ~page_units;
      end
      // A burst that was out when the cut came can finish as its stale page
      // is released, so its done is masked off the freed units. Each unit
      // takes the last of the dones that name it, through one decoder per done.
      for (int u = 0; u < UNITS; u++) begin
        logic                  hit;
        logic                  bad;
        logic [1:0]            resp;
        logic [3:0][UNITS-1:0] select;
        hit  = 1'b0;
        bad  = 1'b0;
        resp = '0;
        for (int d = 0; d < 4; d++) begin
          select[d] = UNITS'(done_apply[d]) << done_apply_rec[d].unit[UNIT_W-1:0];
          if (select[d][u]) begin
            hit  = 1'b1;
            bad  = done_apply_rec[d].stale || (done_apply_rec[d].resp != EW_RESP_OKAY);
            resp = done_apply_rec[d].resp;
          end
        end
        if (hit && !(release_page && page_units[u])) begin
          done_q[u]    <= 1'b1;
          bad_q[u]     <= bad;
          resp_hi_q[u] <= resp[1];
          resp_lo_q[u] <= resp[0];
        end
      end
    end
  end

  // ===========================================================================
  // Issue sequencer
  // ===========================================================================

  logic [ PTR_W-1:0] issue_ptr_q;
  logic [       3:0] tok_q;
  logic [       1:0] chunk_q;
  logic              tok_bad_q;
  logic [       1:0] tok_resp_q;

  logic              rec_valid;
  logic              fp8;
  logic [UNIT_W-1:0] base;
  logic              empty_page;
  logic [       3:0] tok_shift;
  logic [UNIT_W-1:0] unit_first;
  logic [UNIT_W-1:0] unit_last;
  logic [       5:0] rel_first;
  logic [       5:0] rel_last;
  logic [       5:0] skip_lo;
  logic [       5:0] skip_hi;
  logic              tok_skipped;
  logic              tok_ready;
  logic [       5:0] chunk_index;
  logic [BEAT_W-1:0] read_beat;
  logic [BEAT_W-1:0] tok_beat;
  logic [       1:0] tok_beats;
  logic              last_chunk;
  logic              last_tok;
  logic              page_bad;
  logic [       1:0] page_resp;
  logic              chunk_bad;
  logic [       1:0] chunk_resp;
  logic              base_nodata;
  logic              nodata;
  logic              app_tok;
  logic [       2:0] app_row;
  logic              app_wait;
  logic              app_fail;
  logic              app_read;
  logic              app_conflict;
  logic [       1:0] conflict;
  logic              s1_ready;
  logic              issue;
  logic              cut_token;
  logic              load;

  // Reduced builds use fewer unit bits
  logic              unused_unit;
  assign unused_unit = ^rec_unit_i;

  assign rec_valid   = (issue_ptr_q != wr_ptr_i);
  assign fp8         = CFG.fp8_en && rec_fp8_i;
  assign base        = rec_unit_i[UNIT_W-1:0];
  assign empty_page  = (rec_units_i == '0);

  // Token size is 2^tok_shift bytes (64 to 512)
  assign tok_shift   = 4'd7 + 4'(rec_dcode_i) - 4'(fp8);

  always_comb begin
    case (tok_shift)
      4'd6: rel_first = 6'(tok_q[3:2]);
      4'd7: rel_first = 6'(tok_q[3:1]);
      4'd8: rel_first = 6'(tok_q);
      default: rel_first = 6'({tok_q, 1'b0});
    endcase
    rel_last   = rel_first + 6'(tok_shift == 4'd9);
    unit_first = base + UNIT_W'(rel_first);
    unit_last  = base + UNIT_W'(rel_last);
  end

  // Units that the fetch engine skips as appended rows never get a done
  assign skip_lo = app_skip_lo(CFG.append_en && rec_app_here_i, rec_app_tok_i, rec_dcode_i, fp8);
  assign skip_hi = app_skip_hi(CFG.append_en && rec_app_here_i, rec_tok_hi_i, rec_dcode_i, fp8);
  assign tok_skipped = (rel_first >= skip_lo) && (rel_last < skip_hi);

  assign tok_ready = empty_page || tok_skipped || (done_q[unit_first] && done_q[unit_last]);

  // Chunk and token positions in beats
  assign chunk_index = (6'(tok_q) << rec_dcode_i) | 6'(chunk_q);
  assign read_beat   = {base, 2'b00} + (BEAT_W'(chunk_index) << !fp8);
  assign tok_beats   = 2'(tok_shift - 4'd6);
  assign tok_beat    = {base, 2'b00} + (BEAT_W'(tok_q) << tok_beats);
  assign last_chunk  = (chunk_q == 2'((3'd1 << rec_dcode_i) - 3'd1));
  assign last_tok    = (tok_q == LAST_TOK);

  // Units of the current block, a run of rec_units_i ones rotated to base
  always_comb begin
    logic [UNITS-1:0] run;
    logic [UNITS-1:0] rotated;
    for (int i = 0; i < UNITS; i++) begin
      run[i] = (7'(i) < 7'(rec_units_i));
    end
    for (int b = 0; b < UNIT_W; b++) begin
      for (int i = 0; i < UNITS; i++) begin
        rotated[i] = base[b] ? run[(i + UNITS - (1 << b)) % UNITS] : run[i];
      end
      run = rotated;
    end
    page_units = run;
  end

  // A unit that finished with an error or stale marks the rest of the page
  // nodata. The decision is taken at chunk 0 and held for the token.
  assign page_bad = |(bad_q & page_units) || rec_bad_i;
  assign page_resp = {|(resp_hi_q & page_units), |(resp_lo_q & page_units)} | rec_resp_i;
  assign chunk_bad = (chunk_q == '0) ? page_bad : tok_bad_q;
  assign chunk_resp = (chunk_q == '0) ? page_resp : tok_resp_q;
  assign base_nodata = empty_page || chunk_bad;

  // Appended tokens come from the append store once it holds the command's
  // rows. A page already known bad or empty does not wait for it.
  assign app_tok = CFG.append_en && rec_app_here_i && (tok_q >= rec_app_tok_i)
                   && (tok_q <= rec_tok_hi_i);
  assign app_row = rec_app_row_i + 3'(tok_q - rec_app_tok_i);
  assign app_wait = app_tok && !base_nodata && !rec_app_ready_i;
  assign app_fail = app_tok && !base_nodata && rec_app_ready_i && rec_app_fail_i;
  assign nodata = base_nodata || app_fail;
  assign app_read = app_tok && !nodata;

  // A beat held from the previous cycle wins its banks. A newly landed beat
  // that meets the chunk read is held for one cycle instead, because the
  // read would otherwise lose every other cycle while both ports land on
  // this side, and the value stream would fall behind the ports at the end
  // of a pass.
  function automatic logic read_meets(input logic [2:0] beat, input logic [2:0] read,
                                      input logic fp8_read);
    return (beat[2:1] == read[2:1]) && (!fp8_read || (beat[0] == read[0]));
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      conflict[p] = hold_valid_q[p] && read_meets(hold_beat_q[p][2:0], read_beat[2:0], fp8);
    end
  end

  // A stale page ends with one nodata token 15 in place of its remaining
  // tokens, once any token it has started is finished, and needs no data.
  assign cut_token = rec_valid && rec_stale_i && (chunk_q == '0) && s1_ready;
  assign issue = rec_valid && !cut_token && tok_ready && !app_wait && !rec_hold_i
                 && (nodata || (app_read ? !app_conflict : !(|conflict))) && s1_ready;
  assign load = issue || cut_token;
  assign release_page = ((issue && last_chunk && last_tok) || cut_token) && !empty_page;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ptr_q <= '0;
      tok_q       <= '0;
      chunk_q     <= '0;
      tok_bad_q   <= 1'b0;
      tok_resp_q  <= '0;
    end else if (cut_token) begin
      issue_ptr_q <= issue_ptr_q + 1'b1;
      tok_q       <= '0;
      chunk_q     <= '0;
    end else if (issue) begin
      tok_bad_q  <= chunk_bad;
      tok_resp_q <= chunk_resp;
      if (!last_chunk) begin
        chunk_q <= chunk_q + 2'd1;
      end else begin
        chunk_q <= '0;
        tok_q   <= tok_q + 4'd1;
        if (last_tok) begin
          issue_ptr_q <= issue_ptr_q + 1'b1;
        end
      end
    end
  end

  assign issue_ptr_o = issue_ptr_q;

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [BANKS-1:0]                bank_write;
  logic [BANKS-1:0]                bank_read;
  logic [BANKS-1:0][   WORD_W-1:0] bank_addr;
  logic [BANKS-1:0][BANK_BITS-1:0] bank_wdata;
  logic [BANKS-1:0][BANK_BITS-1:0] bank_rdata;

  // Landing beats held for the chunk read
  assign bank_read_go = issue && !nodata && !app_read;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      defer[p] = land[p] && ((bank_read_go && read_meets(land_beat[p][2:0], read_beat[2:0], fp8)) ||
                             (hold_valid_q[p] && (land_beat[p][2:0] == hold_beat_q[p][2:0])));
      land_write[p] = land[p] && !defer[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_done_q  <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        hold_valid_q[p] <= defer[p];
        hold_done_q[p]  <= done_defer[p]
                           && !(release_page && page_units[done_i[p].unit[UNIT_W-1:0]]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (defer[p]) begin
        hold_beat_q[p]     <= land_beat[p];
        hold_done_rec_q[p] <= done_i[p];
      end
    end
  end

  // Beat data by half of the banks (beat bit 2). Two beats landing on this
  // side together are in different halves, and a held beat is written the
  // next cycle, so one data register per half serves both ports. It loads
  // every cycle to avoid an enable on 1,024 flops.
  logic [1:0][EW_DATA_W-1:0] land_data;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      land_data[h] = (land[1] && (land_beat[1][2] == 1'(h))) ? wr_i[1].data : wr_i[0].data;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_data_q <= land_data;
  end

  // A done travels with its burst's last beat, so a held beat holds it too
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      done_defer[p]         = defer[p] && done_valid_i[p] && (done_i[p].side == SIDE)
                              && (done_i[p].unit[UNIT_W-1:0] == land_beat[p][BEAT_W-1:2]);
      done_apply[p] = done_valid_i[p] && (done_i[p].side == SIDE) && !done_defer[p];
      done_apply_rec[p] = done_i[p];
      done_apply[2+p] = hold_done_q[p];
      done_apply_rec[2+p] = hold_done_rec_q[p];
    end
  end

  // A bank is written with its half's landing beat or held beat, so its data
  // select depends on the hold registers only
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      logic [3:0] bank;
      logic       held;
      bank = 4'(k);
      held = 1'b0;
      bank_write[k] = 1'b0;
      bank_addr[k] = WORD_W'(read_beat[BEAT_W-1:3]);
      bank_read[k]  = bank_read_go && (bank[3:2] == read_beat[2:1]) &&
                      (!fp8 || (bank[1] == read_beat[0]));
      for (int p = 0; p < 2; p++) begin
        if (land_write[p] && (land_beat[p][2:0] == bank[3:1])) begin
          bank_write[k] = 1'b1;
          bank_addr[k]  = WORD_W'(land_beat[p][BEAT_W-1:3]);
        end
        if (hold_valid_q[p] && (hold_beat_q[p][2:0] == bank[3:1])) begin
          bank_write[k] = 1'b1;
          bank_addr[k]  = WORD_W'(hold_beat_q[p][BEAT_W-1:3]);
          held          = 1'b1;
        end
      end
      bank_wdata[k] = held ? hold_data_q[bank[3]][bank[0]*BANK_BITS+:BANK_BITS]
                           : land_data[bank[3]][bank[0]*BANK_BITS+:BANK_BITS];
    end
  end

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    ew_sram_1p #(
        .WORDS(WORDS),
        .WIDTH(BANK_BITS)
    ) u_sram (
        .clk_i  (clk_i),
        .en_i   (bank_write[k] || bank_read[k]),
        .we_i   (bank_write[k]),
        .addr_i (bank_addr[k]),
        .wdata_i(bank_wdata[k]),
        .rdata_o(bank_rdata[k])
    );
  end

  // ===========================================================================
  // Append store
  // ===========================================================================

  // Word {high, row, byte offset[8:7]}, macro byte offset[6:5]. A store write
  // wins its macros, and a colliding chunk read retries the next cycle.
  logic                                 app_land;
  logic [APP_MACROS-1:0]                app_write;
  logic [APP_MACROS-1:0]                app_macro_read;
  logic [APP_MACROS-1:0][BANK_BITS-1:0] app_rdata;

  if (CFG.append_en) begin : g_app
    logic [APP_WORD_W-1:0] write_word;
    logic [APP_WORD_W-1:0] read_word;
    logic [APP_MACROS-1:0] app_read_mask;

    assign app_land   = app_wr_valid_i && (app_wr_i.side == SIDE);
    assign write_word = {app_wr_i.high, app_wr_i.row, app_wr_i.beat[2:1]};
    assign read_word  = {rec_high_i, app_row, fp8 ? {1'b0, chunk_q[1]} : chunk_q};

    always_comb begin
      for (int m = 0; m < APP_MACROS; m++) begin
        logic [1:0] macro;
        macro             = 2'(m);
        app_write[m]      = app_land && app_wr_i.half[macro[0]] && (app_wr_i.beat[0] == macro[1]);
        app_read_mask[m]  = !fp8 || (macro[1] == chunk_q[0]);
        app_macro_read[m] = issue && app_read && app_read_mask[m];
      end
    end

    assign app_conflict = |(app_write & app_read_mask);

    for (genvar m = 0; m < APP_MACROS; m++) begin : g_macro
      ew_sram_1p #(
          .WORDS(WORDS),
          .WIDTH(BANK_BITS)
      ) u_sram (
          .clk_i  (clk_i),
          .en_i   (app_write[m] || app_macro_read[m]),
          .we_i   (app_write[m]),
          .addr_i (app_write[m] ? write_word : read_word),
          .wdata_i(app_wr_i.data[(m%2)*BANK_BITS+:BANK_BITS]),
          .rdata_o(app_rdata[m])
      );
    end
  end else begin : g_no_app
    logic unused_app;
    assign unused_app     = ^{app_wr_valid_i, app_wr_i, rec_high_i, app_row};
    assign app_land       = 1'b0;
    assign app_write      = '0;
    assign app_macro_read = '0;
    assign app_conflict   = 1'b0;
    assign app_rdata      = '0;
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // Read data is held in the macros while this stage waits, because no read
  // issues until it moves on.
  logic       s1_valid_q;
  logic       s1_cut_q;
  logic [3:0] s1_tok_q;
  logic [1:0] s1_chunk_q;
  logic       s1_tok_end_q;
  logic       s1_page_end_q;
  logic       s1_nodata_q;
  logic       s1_err_q;
  logic [1:0] s1_detail_q;
  logic       s1_fp8_q;
  logic       s1_app_q;
  logic [2:0] s1_app_row_q;
  logic       s1_high_q;
  logic [2:0] s1_select_q;
  logic [5:0] s1_units_q;
  logic       s2_ready;

  assign s1_ready = !s1_valid_q || s2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && s1_ready) begin
      s1_tok_q      <= cut_token ? LAST_TOK : tok_q;
      s1_chunk_q    <= cut_token ? 2'((3'd1 << rec_dcode_i) - 3'd1) : chunk_q;
      s1_tok_end_q  <= last_chunk || cut_token;
      s1_page_end_q <= (last_chunk && last_tok) || cut_token;
      s1_nodata_q   <= nodata || cut_token;
      s1_err_q      <= nodata && rec_err_ok_i && !cut_token;
      s1_detail_q   <= (empty_page || cut_token) ? 2'b00 : chunk_resp;
      s1_fp8_q      <= fp8;
      s1_app_q      <= app_read && !cut_token;
      s1_app_row_q  <= app_row;
      s1_high_q     <= rec_high_i;
      s1_select_q   <= read_beat[2:0];
      s1_units_q    <= rec_units_i;
      s1_cut_q      <= cut_token;
    end
  end

  // Chunk data
  ew_chunk_t       bf16_chunk;
  ew_chunk_t       fp8_chunk;
  ew_chunk_t       s1_data;
  logic      [7:0] s1_kexp;

  always_comb begin
    if (s1_app_q) begin
      bf16_chunk = {app_rdata[3], app_rdata[2], app_rdata[1], app_rdata[0]};
    end else begin
      bf16_chunk = {
        bank_rdata[{s1_select_q[2:1], 2'd3}],
        bank_rdata[{s1_select_q[2:1], 2'd2}],
        bank_rdata[{s1_select_q[2:1], 2'd1}],
        bank_rdata[{s1_select_q[2:1], 2'd0}]
      };
    end
  end

  if (CFG.fp8_en) begin : g_fp8
    logic [2*EW_DATA_W-1:0]      chunk_bits;
    logic                        fp8_upper;
    logic [           63:0][7:0] fp8_bytes;

    // An FP8 chunk is one half of the BF16 chunk's banks or store macros
    assign chunk_bits = bf16_chunk;
    assign fp8_upper  = s1_app_q ? s1_chunk_q[0] : s1_select_q[0];
    assign fp8_bytes  = fp8_upper ? chunk_bits[EW_DATA_W+:EW_DATA_W] : chunk_bits[0+:EW_DATA_W];

    ew_kv_stage_e4m3 #(
        .LANES(EW_LANES)
    ) u_e4m3 (
        .fp8_i (fp8_bytes),
        .bf16_o(fp8_chunk)
    );
  end else begin : g_no_fp8
    logic unused_select;
    assign unused_select = s1_select_q[0];
    assign fp8_chunk     = '0;
  end

  always_comb begin
    if (s1_nodata_q) begin
      s1_data = '0;
    end else if (CFG.fp8_en && s1_fp8_q) begin
      s1_data = fp8_chunk;
    end else begin
      s1_data = bf16_chunk;
    end
  end

  // Key exponent
  if (SIDE == 1'b0) begin : g_kexp
    logic [7:0] token_kexp;

    ew_kv_stage_kexp #(
        .CFG       (CFG),
        .stage_wr_t(stage_wr_t),
        .app_wr_t  (app_wr_t)
    ) u_kexp (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .land_i           (land),
        .wr_i             (wr_i),
        .app_land_i       (app_land),
        .app_wr_i         (app_wr_i),
        .app_claim_valid_i(app_claim_valid_i),
        .app_claim_high_i (app_claim_high_i),
        .lookup_i         (issue && !nodata && !app_read),
        .lookup_beat_i    (tok_beat),
        .lookup_beats_i   (tok_beats),
        .fp8_i            (s1_fp8_q),
        .app_i            (s1_app_q),
        .app_high_i       (s1_high_q),
        .app_row_i        (s1_app_row_q),
        .kexp_o           (token_kexp)
    );

    assign s1_kexp = s1_nodata_q ? 8'h00 : token_kexp;
  end else begin : g_no_kexp
    logic unused_kexp;
    assign unused_kexp = ^{
      tok_beat, tok_beats, s1_high_q, s1_app_row_q, app_claim_valid_i, app_claim_high_i, app_land
    };
    assign s1_kexp = 8'h00;
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  logic                  s2_valid_q;
  logic                  s2_cut_q;
  logic      [      3:0] s2_tok_q;
  logic      [      1:0] s2_chunk_q;
  logic                  s2_tok_end_q;
  logic                  s2_page_end_q;
  logic                  s2_nodata_q;
  logic                  s2_err_q;
  logic      [      1:0] s2_detail_q;
  logic      [      7:0] s2_kexp_q;
  logic      [      5:0] s2_units_q;
  ew_chunk_t             s2_data_q;
  logic                  out_fire;
  logic      [PTR_W-1:0] retire_ptr_q;
  logic                  free_valid_q;
  logic      [      5:0] free_units_q;

  assign s2_ready = !s2_valid_q || out_ready_i;
  assign out_fire = s2_valid_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s2_ready) begin
      s2_tok_q      <= s1_tok_q;
      s2_chunk_q    <= s1_chunk_q;
      s2_tok_end_q  <= s1_tok_end_q;
      s2_page_end_q <= s1_page_end_q;
      s2_nodata_q   <= s1_nodata_q;
      s2_err_q      <= s1_err_q;
      s2_detail_q   <= s1_detail_q;
      s2_kexp_q     <= s1_kexp;
      s2_units_q    <= s1_units_q;
      s2_cut_q      <= s1_cut_q;
      s2_data_q     <= s1_data;
    end
  end

  // Blocks are freed once their last chunk is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_ptr_q <= '0;
      free_valid_q <= 1'b0;
      free_units_q <= '0;
    end else begin
      free_valid_q <= out_fire && s2_page_end_q && (s2_units_q != '0);
      if (out_fire && s2_page_end_q) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
        free_units_q <= s2_units_q;
      end
    end
  end

  assign out_valid_o      = s2_valid_q;
  assign out_tok_o        = s2_tok_q;
  assign out_chunk_o      = s2_chunk_q;
  assign out_tok_end_o    = s2_tok_end_q;
  assign out_nodata_o     = s2_nodata_q;
  assign out_err_o        = s2_err_q;
  assign out_err_detail_o = s2_detail_q;
  assign out_kexp_o       = s2_kexp_q;
  assign out_data_o       = s2_data_q;
  assign retire_ptr_o     = retire_ptr_q;
  assign retire_next_o    = retire_ptr_q + PTR_W'(out_fire && s2_page_end_q);
  assign free_valid_o     = free_valid_q;
  assign free_units_o     = free_units_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [3:0] next_tok_q;
  logic [1:0] next_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tok_q   <= '0;
      next_chunk_q <= '0;
    end else if (out_fire) begin
      next_tok_q   <= s2_tok_end_q ? s2_tok_q + 4'd1 : s2_tok_q;
      next_chunk_q <= s2_tok_end_q ? 2'd0 : s2_chunk_q + 2'd1;
    end
  end

  a_cut_token_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && s2_cut_q) |-> (next_chunk_q == '0) && (s2_tok_q == LAST_TOK) && s2_tok_end_q
                                  && s2_page_end_q && s2_nodata_q && !s2_err_q);

  for (genvar p = 0; p < 2; p++) begin : g_done_checks
    a_done_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_valid_i[p] && done_i[p].side == SIDE) |-> !done_q[done_i[p].unit[UNIT_W-1:0]]);
    a_done_not_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_valid_i[p] && done_i[p].side == SIDE && release_page && !cut_token) |->
      !page_units[done_i[p].unit[UNIT_W-1:0]]);
  end

  a_done_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid_i[0] && done_valid_i[1] && done_i[0].side == SIDE && done_i[1].side == SIDE) |->
    (done_i[0].unit[UNIT_W-1:0] != done_i[1].unit[UNIT_W-1:0]));

  a_bank_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&land) |-> (land_beat[0][2] != land_beat[1][2]));

  for (genvar p = 0; p < 2; p++) begin : g_hold_checks
    a_hold_own_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hold_valid_q[p] && land_write[p]) |-> (hold_beat_q[p][2] == land_beat[p][2])
                                             && (hold_beat_q[p][2:0] != land_beat[p][2:0]));
  end

  a_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(bank_read & bank_write)));

  a_app_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(app_macro_read & app_write)));

  a_app_read_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && app_read) |-> (rec_app_ready_i && !rec_app_fail_i));

  a_app_banks_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue && app_read) |-> !(|bank_read));

  a_app_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rec_valid && app_tok) |-> ((4'(rec_app_row_i) + (tok_q - rec_app_tok_i)) < 4'd8));

  a_read_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue && !empty_page && !tok_skipped) |-> (done_q[unit_first] && done_q[unit_last]));

  a_skipped_appended :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rec_valid && tok_skipped) |-> app_tok);

  for (genvar p = 0; p < 2; p++) begin : g_skip_checks
    logic [5:0] done_rel;
    assign done_rel = 6'(done_i[p].unit[UNIT_W-1:0] - base);

    a_no_done_skipped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_valid && !empty_page && done_valid_i[p] && (done_i[p].side == SIDE)
       && page_units[done_i[p].unit[UNIT_W-1:0]])
      |-> !((done_rel >= skip_lo) && (done_rel < skip_hi)));
  end

  a_dcode_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid |-> (rec_dcode_i != 2'd3));

  a_token_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !s2_cut_q) |-> (s2_tok_q == next_tok_q && s2_chunk_q == next_chunk_q));

  a_retire_behind_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_ptr_q - retire_ptr_q) <= PTR_W'(2));

  a_free_at_page_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> $past(
      out_fire && s2_page_end_q
  ));

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !out_ready_i) |=>
    (out_valid_o && $stable(
      {out_tok_o, out_chunk_o, out_nodata_o, out_kexp_o, out_data_o}
  )));
`endif

endmodule
