// =============================================================================
// ew_kv_stage_kexp.sv
// Largest key exponent per landed beat
// =============================================================================

module ew_kv_stage_kexp
  import ew_pkg::*;
#(
    parameter  ew_cfg_t     CFG        = EW_CFG_DEFAULT,
    parameter  type         stage_wr_t = ew_stage_wr_t,
    parameter  type         app_wr_t   = ew_app_wr_t,
    localparam int unsigned BEAT_W     = $clog2(CFG.stage_bytes / 64)
) (
    input logic clk_i,
    input logic rst_ni,

    // Key beats landing
    input logic      [1:0] land_i,
    input stage_wr_t [1:0] wr_i,

    // Append store writes and claims
    input logic    app_land_i,
    input app_wr_t app_wr_i,
    input logic    app_claim_valid_i,
    input logic    app_claim_high_i,

    // Token lookup as its chunk read issues
    input logic              lookup_i,
    input logic [BEAT_W-1:0] lookup_beat_i,
    input logic [       1:0] lookup_beats_i,

    // Token in the read stage
    input  logic       fp8_i,
    input  logic       app_i,
    input  logic       app_high_i,
    input  logic [2:0] app_row_i,
    output logic [7:0] kexp_o
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned COLUMNS = 8;
  localparam int unsigned ROWS = (CFG.stage_bytes / 64) / COLUMNS;
  localparam int unsigned ROW_W = BEAT_W - 3;
  localparam int unsigned CODE_W = 5;

  // FP8 exponents are kept as a 5-bit code that orders like the BF16 exponent
  // it converts to: 0 zero, 1 to 3 subnormal, 4 to 18 normal, 31 NaN.
  localparam logic [CODE_W-1:0] CODE_NAN = 5'd31;

  function automatic logic [7:0] max8(input logic [7:0] a, input logic [7:0] b);
    return (a > b) ? a : b;
  endfunction

  // The code is monotonic in the E4M3 magnitude, so the largest code of a set
  // follows from its largest exponent field, any NaN, and the OR of the
  // mantissas, which decides only when every exponent field is 0
  function automatic logic [CODE_W-1:0] fp8_code(input logic nan, input logic [3:0] exponent,
                                                 input logic [2:0] mantissa);
    if (nan) begin
      return CODE_NAN;
    end else if (exponent != 4'h0) begin
      return CODE_W'(exponent) + 5'd3;
    end else if (mantissa[2]) begin
      return 5'd3;
    end else if (mantissa[1]) begin
      return 5'd2;
    end else if (mantissa[0]) begin
      return 5'd1;
    end
    return 5'd0;
  endfunction

  // Largest BF16 exponent field of a 512-bit word
  function automatic logic [7:0] bf16_max(input logic [EW_DATA_W-1:0] data);
    logic [31:0][7:0] level;
    for (int i = 0; i < 32; i++) begin
      level[i] = data[16*i+7+:8];
    end
    for (int n = 16; n >= 1; n = n / 2) begin
      for (int i = 0; i < n; i++) begin
        level[i] = max8(level[2*i], level[2*i+1]);
      end
    end
    return level[0];
  endfunction

  // Largest FP8 code of a 512-bit word
  function automatic logic [CODE_W-1:0] fp8_max(input logic [EW_DATA_W-1:0] data);
    logic [63:0][3:0] level;
    logic             nan;
    logic [     2:0]  mantissa;
    nan      = 1'b0;
    mantissa = '0;
    for (int i = 0; i < 64; i++) begin
      level[i] = data[8*i+3+:4];
      nan      = nan | (data[8*i+:7] == 7'h7F);
      mantissa = mantissa | data[8*i+:3];
    end
    for (int n = 32; n >= 1; n = n / 2) begin
      for (int i = 0; i < n; i++) begin
        level[i] = (level[2*i] > level[2*i+1]) ? level[2*i] : level[2*i+1];
      end
    end
    return fp8_code(nan, level[0], mantissa);
  endfunction

  function automatic logic [7:0] code_to_exp(input logic [CODE_W-1:0] code);
    if (code == CODE_NAN) begin
      return 8'hFF;
    end else if (code == '0) begin
      return 8'h00;
    end
    return 8'(code) + 8'd117;
  endfunction

  // ===========================================================================
  // Beat maximum
  // ===========================================================================

  logic [1:0][       7:0] beat_bf16;
  logic [1:0][CODE_W-1:0] beat_fp8;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      beat_bf16[p] = bf16_max(wr_i[p].data);
      beat_fp8[p]  = fp8_max(wr_i[p].data);
    end
  end

  // ===========================================================================
  // Table
  // ===========================================================================

  // One word per row of eight beats and half, which is one 256-byte unit, with
  // a column per beat. A unit is looked up only after its done, which comes
  // with or after its last beat, and is written again only after it is freed,
  // so no word is read in the cycle it is written.
  localparam int unsigned ENTRY_W = CFG.fp8_en ? 8 + CODE_W : 8;
  localparam int unsigned HALF_COLUMNS = COLUMNS / 2;
  localparam int unsigned WORD_W = HALF_COLUMNS * ENTRY_W;

  logic [1:0]                                half_write;
  logic [1:0][       ROW_W-1:0]              half_row;
  logic [1:0][      WORD_W-1:0]              half_data;
  logic [1:0][      WORD_W-1:0]              half_mask;
  logic [1:0][HALF_COLUMNS-1:0][ENTRY_W-1:0] half_read;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic               from_1;
      logic [        1:0] column;
      logic [ENTRY_W-1:0] entry;
      from_1 = land_i[1] && (wr_i[1].offset[8] == 1'(h));
      half_write[h] = from_1 || (land_i[0] && (wr_i[0].offset[8] == 1'(h)));
      half_row[h] = from_1 ? wr_i[1].offset[9+:ROW_W] : wr_i[0].offset[9+:ROW_W];
      column = from_1 ? wr_i[1].offset[7:6] : wr_i[0].offset[7:6];
      entry         = from_1 ? ENTRY_W'({beat_fp8[1], beat_bf16[1]})
                             : ENTRY_W'({beat_fp8[0], beat_bf16[0]});
      half_data[h] = {HALF_COLUMNS{entry}};
      half_mask[h] = WORD_W'({ENTRY_W{1'b1}}) << (ENTRY_W * int'(column));
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    ew_rf_1r1w #(
        .WORDS(ROWS),
        .WIDTH(WORD_W)
    ) u_rf (
        .clk_i  (clk_i),
        .we_i   (half_write[h]),
        .waddr_i(half_row[h]),
        .wdata_i(half_data[h]),
        .wmask_i(half_mask[h]),
        .re_i   (lookup_i),
        .raddr_i(lookup_beat_i[BEAT_W-1:3]),
        .rdata_o(half_read[h])
    );
  end

  // Token columns in the read stage
  logic [2:0] column_q;
  logic [1:0] beats_q;

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      column_q <= lookup_beat_i[2:0];
      beats_q  <= lookup_beats_i;
    end
  end

  // A column holds the BF16 exponent, or for an FP8 token the code, which is
  // converted once after the maximum
  logic [COLUMNS-1:0]      read_in_token;
  logic [COLUMNS-1:0][7:0] read_entry;

  always_comb begin
    for (int j = 0; j < COLUMNS; j++) begin
      logic [2:0] distance;
      distance         = 3'(j) - column_q;
      read_in_token[j] = ({1'b0, distance} < (4'd1 << beats_q));
      read_entry[j]    = half_read[j/HALF_COLUMNS][j%HALF_COLUMNS][7:0];
      if (CFG.fp8_en && fp8_i) begin
        read_entry[j] = 8'(CODE_W'(half_read[j/HALF_COLUMNS][j%HALF_COLUMNS] >> 8));
      end
    end
  end

  if (!CFG.fp8_en) begin : g_no_fp8
    logic unused_fp8;
    assign unused_fp8 = ^{beat_fp8, fp8_i};
  end

  // ===========================================================================
  // Appended rows
  // ===========================================================================

  // One maximum per class and append row, over the halves each store write
  // carries. The claim of a class clears its rows. A write reaches its row two
  // cycles later, which is in time because the class's ready comes no earlier
  // than its last write and is registered before the first store read.
  localparam int unsigned APP_ROWS = 8;

  logic [7:0] app_entry;

  if (CFG.append_en) begin : g_app
    logic [       7:0] write_bf16;
    logic [CODE_W-1:0] write_fp8;
    logic              app_land_q;
    logic              app_high_q;
    logic [       2:0] app_row_q;
    logic [       7:0] app_bf16_q;
    logic [CODE_W-1:0] app_fp8_q;
    logic [       7:0] row_bf16_q   [2][APP_ROWS];
    logic [CODE_W-1:0] row_fp8_q    [2][APP_ROWS];
    logic [       7:0] next_bf16;
    logic [CODE_W-1:0] next_fp8;

    // The side and beat were used to place the write
    logic              unused_place;
    assign unused_place = ^{app_wr_i.side, app_wr_i.beat};

    always_comb begin
      logic [EW_DATA_W-1:0] data;
      for (int h = 0; h < 2; h++) begin
        data[256*h+:256] = app_wr_i.half[h] ? app_wr_i.data[256*h+:256] : '0;
      end
      write_bf16 = bf16_max(data);
      write_fp8  = fp8_max(data);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        app_land_q <= 1'b0;
      end else begin
        app_land_q <= app_land_i;
      end
    end

    // One maximum for the row being written
    always_comb begin
      logic              cleared;
      logic [       7:0] old_bf16;
      logic [CODE_W-1:0] old_fp8;
      cleared   = app_claim_valid_i && (app_claim_high_i == app_high_q);
      old_bf16  = cleared ? 8'h00 : row_bf16_q[app_high_q][app_row_q];
      old_fp8   = cleared ? '0 : row_fp8_q[app_high_q][app_row_q];
      next_bf16 = max8(old_bf16, app_bf16_q);
      next_fp8  = (app_fp8_q > old_fp8) ? app_fp8_q : old_fp8;
    end

    always_ff @(posedge clk_i) begin
      if (app_land_i) begin
        app_high_q <= app_wr_i.high;
        app_row_q  <= app_wr_i.row;
        app_bf16_q <= write_bf16;
        app_fp8_q  <= write_fp8;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int c = 0; c < 2; c++) begin
          for (int r = 0; r < APP_ROWS; r++) begin
            row_bf16_q[c][r] <= 8'h00;
            row_fp8_q[c][r]  <= '0;
          end
        end
      end else begin
        for (int c = 0; c < 2; c++) begin
          for (int r = 0; r < APP_ROWS; r++) begin
            logic cleared;
            cleared = app_claim_valid_i && (app_claim_high_i == 1'(c));
            if (app_land_q && (app_high_q == 1'(c)) && (app_row_q == 3'(r))) begin
              row_bf16_q[c][r] <= next_bf16;
              row_fp8_q[c][r]  <= next_fp8;
            end else if (cleared) begin
              row_bf16_q[c][r] <= 8'h00;
              row_fp8_q[c][r]  <= '0;
            end
          end
        end
      end
    end

    assign app_entry = (CFG.fp8_en && fp8_i) ? 8'(row_fp8_q[app_high_i][app_row_i])
                                             : row_bf16_q[app_high_i][app_row_i];
  end else begin : g_no_app
    logic unused_app;
    assign unused_app = ^{app_land_i, app_wr_i, app_claim_valid_i, app_claim_high_i, app_high_i,
                          app_row_i};
    assign app_entry = 8'h00;
  end

  // ===========================================================================
  // Token maximum
  // ===========================================================================

  always_comb begin
    logic [COLUMNS-1:0][7:0] level;
    logic [          7:0] best;
    for (int j = 0; j < COLUMNS; j++) begin
      level[j] = read_in_token[j] ? read_entry[j] : 8'h00;
    end
    for (int n = COLUMNS / 2; n >= 1; n = n / 2) begin
      for (int i = 0; i < n; i++) begin
        level[i] = max8(level[2*i], level[2*i+1]);
      end
    end
    best   = (CFG.append_en && app_i) ? app_entry : level[0];
    kexp_o = (CFG.fp8_en && fp8_i) ? code_to_exp(CODE_W'(best)) : best;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_land_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&land_i) |-> (wr_i[0].offset[8] != wr_i[1].offset[8]));

  a_token_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_i |-> ((lookup_beat_i[2:0] & 3'((4'd1 << lookup_beats_i) - 4'd1)) == '0));

  for (genvar h = 0; h < 2; h++) begin : g_half_checks
    a_unit_not_landing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lookup_i && half_write[h] && (half_row[h] == lookup_beat_i[BEAT_W-1:3])) |->
      ((lookup_beats_i != 2'd3) && (lookup_beat_i[2] != 1'(h))));
  end
`endif

endmodule
