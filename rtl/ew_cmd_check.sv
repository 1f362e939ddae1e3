// =============================================================================
// ew_cmd_check.sv
// Descriptor decode and validation
// =============================================================================

module ew_cmd_check
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Landed descriptors, index 0 normal and 1 high
    input  logic [ 1:0]         desc_valid_i,
    output logic [ 1:0]         desc_ready_o,
    input  logic [ 1:0][1023:0] desc_raw_i,
    input  logic [15:0]         part_default_i,

    // Checked descriptor, valid for one cycle
    output logic            out_valid_o,
    output logic            out_high_o,
    output logic            out_ok_o,
    output logic     [31:0] out_detail_o,
    output ew_desc_t        out_desc_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int RULES = 11;
  localparam int START_W = 35;  // L - T - W + 1, signed
  localparam int ADDRS = 8;

  localparam logic [31:0] LEN_MAX = 32'd131072;

  // An option is accepted only where the RTL implements it
  localparam bit BUILT_FP8 = CFG.fp8_en && EW_HAS_FP8;
  localparam bit BUILT_APPEND = CFG.append_en && EW_HAS_APPEND;
  localparam bit BUILT_TREE = CFG.tree_en && EW_HAS_TREE;

  localparam int R_OPCODE = 0;
  localparam int R_DCODE = 1;
  localparam int R_GROUPS = 2;
  localparam int R_TOKENS = 3;
  localparam int R_LEN = 4;
  localparam int R_MASK = 5;
  localparam int R_OPTION = 6;
  localparam int R_WINDOW = 7;
  localparam int R_FIRST = 8;
  localparam int R_ALIGN = 9;
  localparam int R_HIGH = 10;

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic              pick_high;
  logic              take;
  logic [31:0][31:0] word;

  // The high ring's descriptor goes first
  assign pick_high    = desc_valid_i[1];
  assign take         = |desc_valid_i;
  assign desc_ready_o = {desc_valid_i[1], desc_valid_i[0] && !desc_valid_i[1]};
  assign word         = desc_raw_i[pick_high];

  // ===========================================================================
  // Decode
  // ===========================================================================

  ew_desc_t                   desc;
  logic     [      7:0]       flags;
  logic     [ADDRS-1:0][63:0] addr64;

  function automatic logic [63:0] pair(input logic [31:0] lo, input logic [31:0] hi);
    return {hi, lo};
  endfunction

  assign flags = word[EW_DW_HDR][23:16];

  assign addr64[0] = pair(word[EW_DW_BT], word[EW_DW_BT+1]);
  assign addr64[1] = pair(word[EW_DW_KBASE], word[EW_DW_KBASE+1]);
  assign addr64[2] = pair(word[EW_DW_VBASE], word[EW_DW_VBASE+1]);
  assign addr64[3] = pair(word[EW_DW_SBASE], word[EW_DW_SBASE+1]);
  assign addr64[4] = pair(word[EW_DW_QADDR], word[EW_DW_QADDR+1]);
  assign addr64[5] = pair(word[EW_DW_OADDR], word[EW_DW_OADDR+1]);
  assign addr64[6] = pair(word[EW_DW_LSEADDR], word[EW_DW_LSEADDR+1]);
  assign addr64[7] = pair(word[EW_DW_APPADDR], word[EW_DW_APPADDR+1]);

  always_comb begin
    desc             = '0;

    desc.tag         = word[EW_DW_HDR][15:0];
    desc.opcode      = word[EW_DW_HDR][31:24];
    desc.fp8         = flags[EW_FL_FP8];
    desc.mask_mode   = ew_mask_mode_e'(flags[EW_FL_MASK+:2]);
    desc.window_en   = flags[EW_FL_WINDOW];
    desc.append      = flags[EW_FL_APPEND];

    desc.groups      = word[EW_DW_SHAPE][3:0];
    desc.tokens      = word[EW_DW_SHAPE][7:4];
    desc.dcode       = word[EW_DW_SHAPE][9:8];
    desc.page_shift  = word[EW_DW_SHAPE][21:16];
    desc.scale_shift = word[EW_DW_SHAPE][29:24];
    desc.len         = word[EW_DW_LEN];
    desc.first_page  = word[EW_DW_PAGES][15:0];

    // The partition size is fixed here, so a later PART_DEFAULT write only
    // affects descriptors accepted after it
    desc.part_pages  = (word[EW_DW_PAGES][31:16] == '0) ? part_default_i : word[EW_DW_PAGES][31:16];

    for (int i = 0; i < 4; i++) begin
      desc.inline_page[i] = word[EW_DW_INLINE+i];
    end

    desc.bt_base    = addr64[0][EW_ADDR_W-1:0];
    desc.k_base     = addr64[1][EW_ADDR_W-1:0];
    desc.v_base     = addr64[2][EW_ADDR_W-1:0];
    desc.scale_base = addr64[3][EW_ADDR_W-1:0];
    desc.q_addr     = addr64[4][EW_ADDR_W-1:0];
    desc.o_addr     = addr64[5][EW_ADDR_W-1:0];
    desc.lse_addr   = addr64[6][EW_ADDR_W-1:0];
    desc.app_addr   = addr64[7][EW_ADDR_W-1:0];

    desc.scale_c    = word[EW_DW_SCALE];
    desc.window     = word[EW_DW_WINDOW];
    desc.tree       = {word[EW_DW_TREE+1], word[EW_DW_TREE]};
    desc.k_inv[0]   = word[EW_DW_KINV0];
    desc.v_inv[0]   = word[EW_DW_VINV0];
    desc.k_inv[1]   = word[EW_DW_KINV1];
    desc.v_inv[1]   = word[EW_DW_VINV1];
  end

  // ===========================================================================
  // Rules
  // ===========================================================================

  logic [RULES-1:0] fail;
  logic             len_ok;
  logic [      5:0] block_log2;
  logic             misaligned;
  logic             high_bits;

  assign len_ok = (desc.len != '0) && (desc.len <= LEN_MAX)
                  && ((desc.len[31:4] != '0) || (desc.len[3:0] >= desc.tokens));

  // 16 tokens x (64 << dcode) elements x 1 or 2 bytes
  assign block_log2 = 6'd10 + 6'(desc.dcode) + 6'(!desc.fp8);

  assign misaligned = (desc.bt_base[5:0] != '0) || (desc.k_base[8:0] != '0)
                      || (desc.v_base[8:0] != '0) || (desc.scale_base[2:0] != '0)
                      || (desc.q_addr[7:0] != '0) || (desc.o_addr[7:0] != '0)
                      || (desc.lse_addr[5:0] != '0) || (desc.app_addr[5:0] != '0)
                      || (desc.page_shift < block_log2);

  always_comb begin
    high_bits = 1'b0;
    for (int i = 0; i < ADDRS; i++) begin
      high_bits |= addr64[i][63:EW_ADDR_W] != '0;
    end
  end

  always_comb begin
    fail = '0;
    fail[R_OPCODE] = desc.opcode != EW_OP_ATTEND;
    fail[R_DCODE] = desc.dcode == 2'd3;
    fail[R_GROUPS] = (desc.groups == '0) || (desc.groups > 4'd8);
    fail[R_TOKENS] = (desc.tokens == '0) || (desc.tokens > 4'd8);
    fail[R_LEN] = !len_ok;
    fail[R_MASK]   = (flags[EW_FL_MASK+:2] == 2'd3)
                     || ((flags[EW_FL_MASK+:2] == 2'd2) && !BUILT_TREE);
    fail[R_OPTION] = (desc.fp8 && !BUILT_FP8) || (desc.append && !BUILT_APPEND);
    fail[R_WINDOW] = desc.window_en && (desc.window == '0);
    fail[R_ALIGN] = misaligned;
    fail[R_HIGH] = high_bits;
  end

  // ---------------------------------------------------------------------------
  // Window start L - T - W + 1 as L + ~W + (2 - T), carry-save then one add
  // ---------------------------------------------------------------------------

  logic [START_W-1:0] start_a;
  logic [START_W-1:0] start_b;
  logic [START_W-1:0] start_c;
  logic [START_W-1:0] start_sum;
  logic [START_W-2:0] start_major;
  logic [START_W-1:0] start_carry;
  logic [START_W-1:0] start;

  assign start_a = START_W'(desc.len);
  assign start_b = ~START_W'(desc.window);
  assign start_c = START_W'(2) - START_W'(desc.tokens);
  assign start_sum = start_a ^ start_b ^ start_c;
  assign start_major = (start_a[START_W-2:0] & start_b[START_W-2:0])
                       | (start_a[START_W-2:0] & start_c[START_W-2:0])
                       | (start_b[START_W-2:0] & start_c[START_W-2:0]);
  assign start_carry = {start_major, 1'b0};
  assign start = start_sum + start_carry;

  // ===========================================================================
  // Stage register
  // ===========================================================================

  logic                   valid_q;
  logic                   high_q;
  ew_desc_t               desc_q;
  logic     [  RULES-1:0] fail_q;
  logic     [START_W-1:0] start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      high_q  <= pick_high;
      desc_q  <= desc;
      fail_q  <= fail;
      start_q <= start;
    end
  end

  // ---------------------------------------------------------------------------
  // First page: floor(max(0, start) / 16), 0 without a window
  // ---------------------------------------------------------------------------

  logic             first_ok;
  logic [RULES-1:0] fail_all;

  always_comb begin
    if (!desc_q.window_en || start_q[START_W-1]) begin
      first_ok = desc_q.first_page == '0;
    end else begin
      first_ok = start_q[START_W-2:4] == (START_W - 5)'(desc_q.first_page);
    end
  end

  always_comb begin
    fail_all          = fail_q;
    fail_all[R_FIRST] = !first_ok;
  end

  assign out_valid_o  = valid_q;
  assign out_high_o   = high_q;
  assign out_ok_o     = fail_all == '0;
  assign out_detail_o = 32'(fail_all);
  assign out_desc_o   = desc_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ready_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(desc_ready_o[0] && desc_ready_o[1]));
  a_ready_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((desc_ready_o & ~desc_valid_i) == '0));
`endif

endmodule
