// =============================================================================
// ew_csr.sv
// AXI4-Lite register file, ring pointers and interrupt
// =============================================================================

module ew_csr
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR port
    // The byte offset within a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [11:0] s_axil_araddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    // Command rings, index 0 normal and 1 high
    output logic                      enable_o,
    output logic [1:0][EW_ADDR_W-8:0] ring_base_o,
    output logic [1:0][         15:0] ring_head_o,
    output logic [1:0][         15:0] ring_tail_o,
    output logic [1:0]                ring_halted_o,
    input  logic [1:0]                ring_advance_i,
    input  logic [1:0]                ring_halt_i,
    input  logic [1:0][          1:0] ring_halt_resp_i,

    // Completion ring
    output logic                 cring_room_o,
    output logic [EW_ADDR_W-1:0] cring_addr_o,
    input  logic                 rec_sent_i,
    input  logic                 rec_done_i,
    input  logic [          1:0] rec_resp_i,
    input  logic                 rec_failed_cmd_i,
    input  logic [         31:0] rec_sat_i,

    input  logic        busy_i,
    output logic [15:0] part_default_o,
    output logic [31:0] starve_limit_o,
    output logic [15:0] starve_pages_o,
    output logic        irq_o,

    // Statistics
    output logic        stat_snapshot_o,
    output logic        stat_clear_o,
    output logic [11:2] stat_addr_o,
    input  logic [31:0] stat_data_i
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int RING_BASE_W = EW_ADDR_W - 7;  // 128-byte descriptors
  localparam int CRING_BASE_W = EW_ADDR_W - 5;  // 32-byte records
  localparam int IRQ_W = 3;
  localparam int SIZE_W = 5;
  localparam int ERR_CODE_W = 4;

  localparam logic [ERR_CODE_W-1:0] ERR_NRING = 4'd1;
  localparam logic [ERR_CODE_W-1:0] ERR_HRING = 4'd2;
  localparam logic [ERR_CODE_W-1:0] ERR_RECORD = 4'd3;

  localparam logic [SIZE_W-1:0] SIZE_RESET = 5'd1;
  localparam logic [15:0] PART_RESET = 16'd64;
  localparam logic [31:0] STARVE_LIMIT_RESET = 32'd10000;
  localparam logic [15:0] STARVE_PAGES_RESET = 16'd16;

  localparam bit BUILT_FP8 = CFG.fp8_en && EW_HAS_FP8;
  localparam bit BUILT_APPEND = CFG.append_en && EW_HAS_APPEND;
  localparam bit BUILT_TREE = CFG.tree_en && EW_HAS_TREE;

  localparam logic [31:0] BUILD_VALUE = {29'd0, BUILT_TREE, BUILT_APPEND, BUILT_FP8};
  localparam logic [31:0] COUNT_MAX = '1;

  // ===========================================================================
  // AXI4-Lite front end
  // ===========================================================================

  // Ready outputs come from this flop, so they are low in reset and in the
  // first cycle after it. An access presented in that cycle is taken in the
  // next one.
  logic        live_q;
  logic        aw_held_q;
  logic        w_held_q;
  logic [11:2] aw_addr_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic        bvalid_q;
  logic        rd_pend_q;
  logic [11:2] ar_addr_q;
  logic        rvalid_q;
  logic [31:0] rdata_q;

  logic        aw_take;
  logic        w_take;
  logic        ar_take;
  logic        wr_en;
  logic [31:0] rd_value;

  assign s_axil_awready_o = live_q && !aw_held_q;
  assign s_axil_wready_o = live_q && !w_held_q;
  assign s_axil_arready_o = live_q && !rd_pend_q && !rvalid_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = EW_RESP_OKAY;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = EW_RESP_OKAY;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign wr_en = aw_held_q && w_held_q && !bvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      rd_pend_q <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      live_q <= 1'b1;

      if (wr_en) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= 1'b1;
      end else begin
        if (aw_take) begin
          aw_held_q <= 1'b1;
        end
        if (w_take) begin
          w_held_q <= 1'b1;
        end
        if (s_axil_bready_i) begin
          bvalid_q <= 1'b0;
        end
      end

      // The address is registered before the read mux, so data follows one
      // cycle after the AR handshake
      rd_pend_q <= ar_take;
      if (rd_pend_q) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i[11:2];
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i[11:2];
    end
    if (rd_pend_q) begin
      rdata_q <= rd_value;
    end
  end

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic [31:0] strb_mask;

  assign strb_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] mask,
                                        input logic [31:0] new_value);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic hit(input logic [11:2] addr, input logic [11:2] csr);
    return addr == csr;
  endfunction

  function automatic logic [15:0] index_mask(input logic [SIZE_W-1:0] size);
    return 16'((17'd1 << size) - 17'd1);
  endfunction

  function automatic logic size_ok(input logic [31:0] value);
    return (value >= 32'd1) && (value <= 32'd16);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                                     enable_q;
  logic [             1:0][RING_BASE_W-1:0] ring_base_q;
  logic [             1:0][     SIZE_W-1:0] ring_size_q;
  logic [             1:0][           15:0] ring_head_q;
  logic [             1:0][           15:0] ring_tail_q;
  logic [             1:0]                  ring_halted_q;
  logic [CRING_BASE_W-1:0]                  cring_base_q;
  logic [      SIZE_W-1:0]                  cring_size_q;
  logic [            15:0]                  cring_head_q;
  logic [            15:0]                  cring_tail_q;
  logic [            15:0]                  cring_alloc_q;
  logic [       IRQ_W-1:0]                  irq_status_q;
  logic [       IRQ_W-1:0]                  irq_enable_q;
  logic                                     irq_q;
  logic [  ERR_CODE_W-1:0]                  err_code_q;
  logic [             1:0]                  err_resp_q;
  logic [   EW_ADDR_W-1:0]                  err_addr_q;
  logic [            15:0]                  part_default_q;
  logic [            31:0]                  starve_limit_q;
  logic [            15:0]                  starve_pages_q;
  logic [            31:0]                  stat_done_q;
  logic [            31:0]                  stat_err_q;
  logic [            31:0]                  stat_sat_q;

  // Register views for reads and merges
  logic [             1:0][           31:0] ring_base_lo;
  logic [             1:0][           31:0] ring_base_hi;
  logic [            31:0]                  cring_base_lo;
  logic [            31:0]                  cring_base_hi;
  logic [             1:0][           15:0] ring_mask;
  logic [            15:0]                  cring_mask;

  for (genvar r = 0; r < 2; r++) begin : g_ring_view
    assign ring_base_lo[r] = {ring_base_q[r][24:0], 7'd0};
    assign ring_base_hi[r] = {16'd0, ring_base_q[r][RING_BASE_W-1:25]};
    assign ring_mask[r]    = index_mask(ring_size_q[r]);
  end

  assign cring_base_lo = {cring_base_q[26:0], 5'd0};
  assign cring_base_hi = {16'd0, cring_base_q[CRING_BASE_W-1:27]};
  assign cring_mask    = index_mask(cring_size_q);

  // Write strobes per register
  logic [1:0]       wr_base_lo;
  logic [1:0]       wr_base_hi;
  logic [1:0]       wr_size;
  logic [1:0]       wr_tail;
  logic [1:0]       wr_resume;
  logic             wr_cring_base_lo;
  logic             wr_cring_base_hi;
  logic             wr_cring_size;
  logic             wr_cring_head;

  logic [1:0][11:2] base_lo_addr;
  logic [1:0][11:2] base_hi_addr;
  logic [1:0][11:2] size_addr;
  logic [1:0][11:2] tail_addr;

  assign base_lo_addr = {EW_CSR_HRING_BASE_LO[11:2], EW_CSR_NRING_BASE_LO[11:2]};
  assign base_hi_addr = {EW_CSR_HRING_BASE_HI[11:2], EW_CSR_NRING_BASE_HI[11:2]};
  assign size_addr    = {EW_CSR_HRING_SIZE[11:2], EW_CSR_NRING_SIZE[11:2]};
  assign tail_addr    = {EW_CSR_HRING_TAIL[11:2], EW_CSR_NRING_TAIL[11:2]};

  // Base and size registers take writes only while the engine is disabled and
  // idle, because a descriptor or record in flight still uses the old ring
  logic ring_open;

  assign ring_open = wr_en && !enable_q && !busy_i;

  for (genvar r = 0; r < 2; r++) begin : g_ring_write
    assign wr_base_lo[r] = ring_open && hit(aw_addr_q, base_lo_addr[r]);
    assign wr_base_hi[r] = ring_open && hit(aw_addr_q, base_hi_addr[r]);
    assign wr_size[r] = ring_open && hit(
        aw_addr_q, size_addr[r]
    ) && size_ok(
        merge({27'd0, ring_size_q[r]}, strb_mask, w_data_q)
    );
    assign wr_tail[r] = wr_en && hit(aw_addr_q, tail_addr[r]);
    assign wr_resume[r] = wr_en && hit(
        aw_addr_q, EW_CSR_RESUME[11:2]
    ) && w_strb_q[0] && w_data_q[r+1];
  end

  assign wr_cring_base_lo = ring_open && hit(aw_addr_q, EW_CSR_CRING_BASE_LO[11:2]);
  assign wr_cring_base_hi = ring_open && hit(aw_addr_q, EW_CSR_CRING_BASE_HI[11:2]);
  assign wr_cring_size = ring_open && hit(
      aw_addr_q, EW_CSR_CRING_SIZE[11:2]
  ) && size_ok(
      merge({27'd0, cring_size_q}, strb_mask, w_data_q)
  );
  assign wr_cring_head = wr_en && hit(aw_addr_q, EW_CSR_CRING_HEAD[11:2]);

  // ===========================================================================
  // Command rings
  // ===========================================================================

  logic [1:0][31:0] base_lo_next;
  logic [1:0][31:0] base_hi_next;
  logic [1:0][31:0] size_next;
  logic [1:0][31:0] tail_next;

  for (genvar r = 0; r < 2; r++) begin : g_ring
    assign base_lo_next[r] = merge(ring_base_lo[r], strb_mask, w_data_q);
    assign base_hi_next[r] = merge(ring_base_hi[r], strb_mask, w_data_q);
    assign size_next[r]    = merge({27'd0, ring_size_q[r]}, strb_mask, w_data_q);
    assign tail_next[r]    = merge({16'd0, ring_tail_q[r]}, strb_mask, w_data_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_base_q[r]   <= '0;
        ring_size_q[r]   <= SIZE_RESET;
        ring_head_q[r]   <= '0;
        ring_tail_q[r]   <= '0;
        ring_halted_q[r] <= 1'b0;
      end else begin
        if (wr_base_lo[r]) begin
          ring_base_q[r][24:0] <= base_lo_next[r][31:7];
        end
        if (wr_base_hi[r]) begin
          ring_base_q[r][RING_BASE_W-1:25] <= base_hi_next[r][15:0];
        end

        // A size write restarts the ring and wins over a landing descriptor
        if (wr_size[r]) begin
          ring_size_q[r] <= size_next[r][SIZE_W-1:0];
          ring_head_q[r] <= '0;
          ring_tail_q[r] <= '0;
        end else begin
          if (ring_advance_i[r]) begin
            ring_head_q[r] <= (ring_head_q[r] + 16'd1) & ring_mask[r];
          end
          if (wr_tail[r]) begin
            ring_tail_q[r] <= tail_next[r][15:0] & ring_mask[r];
          end
        end

        if (ring_halt_i[r]) begin
          ring_halted_q[r] <= 1'b1;
        end else if (wr_resume[r]) begin
          ring_halted_q[r] <= 1'b0;
        end
      end
    end
  end

  assign ring_base_o   = ring_base_q;
  assign ring_head_o   = ring_head_q;
  assign ring_tail_o   = ring_tail_q;
  assign ring_halted_o = ring_halted_q;
  assign enable_o      = enable_q;

  // ===========================================================================
  // Completion ring
  // ===========================================================================

  logic [      26:0] cring_base_lo_next;
  logic [      15:0] cring_base_hi_next;
  logic [SIZE_W-1:0] cring_size_next;
  logic [      15:0] cring_head_next;

  assign cring_base_lo_next = 27'(merge(cring_base_lo, strb_mask, w_data_q) >> 5);
  assign cring_base_hi_next = 16'(merge(cring_base_hi, strb_mask, w_data_q));
  assign cring_size_next    = SIZE_W'(merge({27'd0, cring_size_q}, strb_mask, w_data_q));
  assign cring_head_next    = 16'(merge({16'd0, cring_head_q}, strb_mask, w_data_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cring_base_q  <= '0;
      cring_size_q  <= SIZE_RESET;
      cring_head_q  <= '0;
      cring_tail_q  <= '0;
      cring_alloc_q <= '0;
    end else begin
      if (wr_cring_base_lo) begin
        cring_base_q[26:0] <= cring_base_lo_next;
      end
      if (wr_cring_base_hi) begin
        cring_base_q[CRING_BASE_W-1:27] <= cring_base_hi_next;
      end

      if (wr_cring_size) begin
        cring_size_q  <= cring_size_next;
        cring_head_q  <= '0;
        cring_tail_q  <= '0;
        cring_alloc_q <= '0;
      end else begin
        if (wr_cring_head) begin
          cring_head_q <= cring_head_next & cring_mask;
        end
        if (rec_done_i) begin
          cring_tail_q <= (cring_tail_q + 16'd1) & cring_mask;
        end
        if (rec_sent_i) begin
          cring_alloc_q <= (cring_alloc_q + 16'd1) & cring_mask;
        end
      end
    end
  end

  assign cring_room_o = ((cring_alloc_q + 16'd1) & cring_mask) != cring_head_q;
  assign cring_addr_o = {cring_base_q + CRING_BASE_W'(cring_alloc_q), 5'd0};

  // ===========================================================================
  // Control, interrupt, errors and statistics
  // ===========================================================================

  logic [    IRQ_W-1:0] irq_set;
  logic [    IRQ_W-1:0] irq_clear;
  logic                 rec_failed;
  logic [EW_ADDR_W-1:0] ring_err_addr;
  logic [EW_ADDR_W-1:0] rec_err_addr;
  logic                 ring_err_high;

  logic [         15:0] part_default_next;
  logic [         15:0] starve_pages_next;

  logic [         32:0] sat_sum;

  assign sat_sum = {1'b0, stat_sat_q} + {1'b0, rec_sat_i};

  assign part_default_next = 16'(merge({16'd0, part_default_q}, strb_mask, w_data_q));
  assign starve_pages_next = 16'(merge({16'd0, starve_pages_q}, strb_mask, w_data_q));

  assign rec_failed = rec_done_i && rec_resp_i[1];
  assign ring_err_high = ring_halt_i[1];
  assign ring_err_addr = {
    ring_base_q[ring_err_high] + RING_BASE_W'(ring_head_q[ring_err_high]), 7'd0
  };
  assign rec_err_addr = {cring_base_q + CRING_BASE_W'(cring_tail_q), 5'd0};

  assign irq_set = {rec_failed, |ring_halt_i, rec_done_i};
  assign irq_clear = (wr_en && hit(
      aw_addr_q, EW_CSR_IRQ_STATUS[11:2]
  ) && w_strb_q[0]) ? w_data_q[IRQ_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      irq_q          <= 1'b0;
      err_code_q     <= '0;
      err_resp_q     <= '0;
      err_addr_q     <= '0;
      part_default_q <= PART_RESET;
      starve_limit_q <= STARVE_LIMIT_RESET;
      starve_pages_q <= STARVE_PAGES_RESET;
      stat_done_q    <= '0;
      stat_err_q     <= '0;
      stat_sat_q     <= '0;
    end else begin
      if (wr_en && hit(aw_addr_q, EW_CSR_CTRL[11:2]) && w_strb_q[0]) begin
        enable_q <= w_data_q[0];
      end
      if (wr_en && hit(aw_addr_q, EW_CSR_IRQ_ENABLE[11:2]) && w_strb_q[0]) begin
        irq_enable_q <= w_data_q[IRQ_W-1:0];
      end
      if (wr_en && hit(aw_addr_q, EW_CSR_PART_DEFAULT[11:2])) begin
        part_default_q <= part_default_next;
      end
      if (wr_en && hit(aw_addr_q, EW_CSR_STARVE_LIMIT[11:2])) begin
        starve_limit_q <= merge(starve_limit_q, strb_mask, w_data_q);
      end
      if (wr_en && hit(aw_addr_q, EW_CSR_STARVE_PAGES[11:2])) begin
        starve_pages_q <= starve_pages_next;
      end

      // A new event wins over a clear in the same cycle
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);

      // A record write error wins over a ring error in the same cycle, and the
      // high ring over the normal ring
      if (rec_failed) begin
        err_code_q <= ERR_RECORD;
        err_resp_q <= rec_resp_i;
        err_addr_q <= rec_err_addr;
      end else if (|ring_halt_i) begin
        err_code_q <= ring_err_high ? ERR_HRING : ERR_NRING;
        err_resp_q <= ring_halt_resp_i[ring_err_high];
        err_addr_q <= ring_err_addr;
      end

      if (rec_done_i) begin
        stat_done_q <= (stat_done_q == COUNT_MAX) ? COUNT_MAX : stat_done_q + 32'd1;
        stat_sat_q  <= sat_sum[32] ? COUNT_MAX : sat_sum[31:0];
        if (rec_failed_cmd_i && (stat_err_q != COUNT_MAX)) begin
          stat_err_q <= stat_err_q + 32'd1;
        end
      end
    end
  end

  assign part_default_o = part_default_q;
  assign starve_limit_o = starve_limit_q;
  assign starve_pages_o = starve_pages_q;
  assign irq_o          = irq_q;

  // Statistics snapshot and clear
  logic stat_ctrl_write;

  assign stat_ctrl_write = wr_en && hit(aw_addr_q, EW_CSR_STAT_CTRL[11:2]) && w_strb_q[0];
  assign stat_snapshot_o = stat_ctrl_write && w_data_q[EW_STAT_CTRL_SNAPSHOT];
  assign stat_clear_o    = stat_ctrl_write && w_data_q[EW_STAT_CTRL_CLEAR];
  assign stat_addr_o     = ar_addr_q;

  // ===========================================================================
  // Read mux
  // ===========================================================================

  logic stat_hit;

  // Statistics copies occupy 0x100 to 0x1FF
  assign stat_hit = ar_addr_q[11:8] == EW_CSR_STAT_BASE[11:8];

  always_comb begin
    rd_value = '0;
    unique case (ar_addr_q)
      EW_CSR_ID[11:2]:            rd_value = EW_ID_VALUE;
      EW_CSR_VERSION[11:2]:       rd_value = EW_VERSION_VALUE;
      EW_CSR_BUILD[11:2]:         rd_value = BUILD_VALUE;
      EW_CSR_CTRL[11:2]:          rd_value = {31'd0, enable_q};
      EW_CSR_STATUS[11:2]:        rd_value = {29'd0, ring_halted_q, busy_i};
      EW_CSR_NRING_BASE_LO[11:2]: rd_value = ring_base_lo[0];
      EW_CSR_NRING_BASE_HI[11:2]: rd_value = ring_base_hi[0];
      EW_CSR_NRING_SIZE[11:2]:    rd_value = {27'd0, ring_size_q[0]};
      EW_CSR_NRING_HEAD[11:2]:    rd_value = {16'd0, ring_head_q[0]};
      EW_CSR_NRING_TAIL[11:2]:    rd_value = {16'd0, ring_tail_q[0]};
      EW_CSR_HRING_BASE_LO[11:2]: rd_value = ring_base_lo[1];
      EW_CSR_HRING_BASE_HI[11:2]: rd_value = ring_base_hi[1];
      EW_CSR_HRING_SIZE[11:2]:    rd_value = {27'd0, ring_size_q[1]};
      EW_CSR_HRING_HEAD[11:2]:    rd_value = {16'd0, ring_head_q[1]};
      EW_CSR_HRING_TAIL[11:2]:    rd_value = {16'd0, ring_tail_q[1]};
      EW_CSR_CRING_BASE_LO[11:2]: rd_value = cring_base_lo;
      EW_CSR_CRING_BASE_HI[11:2]: rd_value = cring_base_hi;
      EW_CSR_CRING_SIZE[11:2]:    rd_value = {27'd0, cring_size_q};
      EW_CSR_CRING_HEAD[11:2]:    rd_value = {16'd0, cring_head_q};
      EW_CSR_CRING_TAIL[11:2]:    rd_value = {16'd0, cring_tail_q};
      EW_CSR_IRQ_STATUS[11:2]:    rd_value = {29'd0, irq_status_q};
      EW_CSR_IRQ_ENABLE[11:2]:    rd_value = {29'd0, irq_enable_q};
      EW_CSR_ERR_CODE[11:2]:      rd_value = {22'd0, err_resp_q, 4'd0, err_code_q};
      EW_CSR_ERR_ADDR_LO[11:2]:   rd_value = err_addr_q[31:0];
      EW_CSR_ERR_ADDR_HI[11:2]:   rd_value = {16'd0, err_addr_q[EW_ADDR_W-1:32]};
      EW_CSR_PART_DEFAULT[11:2]:  rd_value = {16'd0, part_default_q};
      EW_CSR_STARVE_LIMIT[11:2]:  rd_value = starve_limit_q;
      EW_CSR_STARVE_PAGES[11:2]:  rd_value = {16'd0, starve_pages_q};
      EW_CSR_STAT_DONE[11:2]:     rd_value = stat_done_q;
      EW_CSR_STAT_ERR[11:2]:      rd_value = stat_err_q;
      EW_CSR_STAT_SAT[11:2]:      rd_value = stat_sat_q;
      default:                    rd_value = stat_hit ? stat_data_i : '0;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (s_axil_bvalid_o && !s_axil_bready_i) |=> s_axil_bvalid_o);
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (s_axil_rvalid_o && !s_axil_rready_i) |=> (s_axil_rvalid_o && $stable(
      s_axil_rdata_o
  )));
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en |=> !wr_en);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_pend_q && rvalid_q));
  a_reset_closed :
  assert property (@(posedge clk_i)
    !rst_ni |=> rst_ni || (!s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o
    && !s_axil_bvalid_o && !s_axil_rvalid_o));
  a_ring_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enable_q || busy_i) |=> $stable(
      ring_base_q
  ) && $stable(
      ring_size_q
  ) && $stable(
      cring_base_q
  ) && $stable(
      cring_size_q
  ));
  a_size_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ring_size_q[0] inside {[5'd1 : 5'd16]}) && (ring_size_q[1] inside {[5'd1 : 5'd16]})
    && (cring_size_q inside {[5'd1 : 5'd16]}));
  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((ring_head_q[0] & ~ring_mask[0]) == '0) && ((ring_tail_q[0] & ~ring_mask[0]) == '0)
    && ((ring_head_q[1] & ~ring_mask[1]) == '0) && ((ring_tail_q[1] & ~ring_mask[1]) == '0)
    && ((cring_alloc_q & ~cring_mask) == '0) && ((cring_tail_q & ~cring_mask) == '0));
  a_rec_done_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_done_i |-> (cring_tail_q != cring_alloc_q));
`endif

endmodule
