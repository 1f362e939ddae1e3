// =============================================================================
// ew_susp_store.sv
// Suspend store of accumulator, bank and row state images
// =============================================================================

module ew_susp_store
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG        = EW_CFG_DEFAULT,
    parameter type     drain_t    = ew_drain_t,
    parameter type     rowstate_t = ew_rowstate_t
) (
    input logic clk_i,
    input logic rst_ni,

    // The cut's flags other than valid and cmd are read by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input ew_cut_t cut_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Images from merge and finalize, one row and accumulator a beat. Of the
    // beat's job only the fields of the first beat of an image are read.
    input  logic   save_valid_i,
    output logic   save_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  drain_t save_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row state and split-K bank terms from merge and finalize
    input  logic                                rowst_valid_i,
    output logic                                rowst_ready_o,
    input  rowstate_t                           rowst_i,
    input  logic      [EW_ROWS-1:0][EW_M_W-1:0] bank_m_i,
    input  logic      [EW_ROWS-1:0][      31:0] bank_l_i,
    input  logic      [EW_ROWS-1:0]             bank_seen_i,

    // Save report to the scheduler
    output logic       save_done_o,
    output logic [1:0] save_slot_o,
    output logic       save_bank_o,
    output logic [1:0] save_bank_slot_o,

    // Page completions of the output array, which free the images
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    page_done_i,
    input ew_job_t page_done_job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Restore of accumulators and bank into the output array
    input  logic                      restore_req_valid_i,
    output logic                      restore_req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ew_job_t                   restore_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      restore_valid_o,
    input  logic                      restore_ready_i,
    output logic                      restore_bank_o,
    output logic                      restore_last_o,
    output logic       [         2:0] restore_row_o,
    output logic       [         1:0] restore_acc_o,
    output ew_wacc_t   [EW_LANES-1:0] restore_data_o,
    output ew_status_e                restore_err_o,
    output logic       [        31:0] restore_detail_o,

    // Row state held for the softmax unit
    output logic                                rowst_valid_o,
    output rowstate_t                           rowst_o,
    output logic      [EW_ROWS-1:0][EW_M_W-1:0] bank_m_o,
    output logic      [EW_ROWS-1:0][      31:0] bank_l_o,
    output logic      [EW_ROWS-1:0]             bank_seen_o
);

  localparam int ROWS = EW_ROWS;
  localparam int LANES = EW_LANES;
  localparam int SLOTS = 3;
  localparam int QUARTERS = 4;
  localparam int QLANES = LANES / QUARTERS;
  localparam int ENTRY_W = 64;
  localparam int WORD_W = QLANES * ENTRY_W;
  localparam int MACRO_W = 256;
  localparam int MACROS = WORD_W / MACRO_W;
  localparam int MACRO_WORDS = 64;
  localparam int SLOT_WORDS = ROWS * 4 * QUARTERS;
  localparam int BANKS = SLOTS * SLOT_WORDS / MACRO_WORDS;
  localparam int ADDR_W = $clog2(SLOTS * SLOT_WORDS);
  localparam int BANK_W = $clog2(BANKS);

  typedef logic [QLANES-1:0][ENTRY_W-1:0] word_t;
  typedef logic [1:0] slot_t;

  if ((CFG.rows != ROWS) || (CFG.lanes != LANES) || (CFG.susp_slots != SLOTS)) begin : g_size_check
    $error("ew_susp_store: rows, lanes and slots must match the stream types");
  end

  function automatic logic [ADDR_W-1:0] word_addr(input slot_t slot, input logic [2:0] row,
                                                  input logic [1:0] acc, input logic [1:0] quarter);
    return ADDR_W'(slot) * ADDR_W'(SLOT_WORDS) + ADDR_W'({row, acc, quarter});
  endfunction

  // Inputs are refused through reset and accepted from the first cycle after it
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // RAM: six rows of four macros, one 128-byte word a cycle
  // ===========================================================================

  logic                                   ram_en;
  logic                                   ram_we;
  logic  [ADDR_W-1:0]                     ram_addr;
  logic  [WORD_W-1:0]                     ram_wdata;
  logic  [ BANKS-1:0][MACROS*MACRO_W-1:0] ram_rdata;
  logic  [BANK_W-1:0]                     read_bank_q;
  word_t                                  read_word;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      ew_sram_1p #(
          .WORDS(MACRO_WORDS),
          .WIDTH(MACRO_W)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (ram_en && (ram_addr[ADDR_W-1-:BANK_W] == BANK_W'(b))),
          .we_i   (ram_we),
          .addr_i (ram_addr[5:0]),
          .wdata_i(ram_wdata[m*MACRO_W+:MACRO_W]),
          .rdata_o(ram_rdata[b][m*MACRO_W+:MACRO_W])
      );
    end
  end

  assign read_word = word_t'(ram_rdata[read_bank_q]);

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic  [   SLOTS-1:0] used_q;
  logic  [EW_CMD_W-1:0] owner_q;
  logic                 cut_seen_q;
  logic                 alloc;
  slot_t                alloc_slot;
  logic                 restoring_q;
  logic                 release_images;

  always_comb begin
    alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!used_q[s]) begin
        alloc_slot = slot_t'(s);
      end
    end
  end

  // Images are kept until the resumed task finishes a page, so a new
  // preemption before that saves nothing and loses nothing. A page that ends
  // in the cycle of the suspend request is reported in the cut's first cycle
  // and still releases them, because that cut saves new images. A cut of
  // another command does not hold them, because the owner's pages can still
  // complete behind the next normal command's cut.
  assign release_images = page_done_i && (!cut_i.valid || !cut_seen_q || (cut_i.cmd != owner_q))
                          && (used_q != '0) && (page_done_job_i.cmd == owner_q)
                          && !page_done_job_i.high;

  // ===========================================================================
  // Save
  // ===========================================================================

  // A beat is written straight from save_i over four cycles and taken with its
  // last word. The producer must hold it unchanged until then.
  logic        save_busy_q;
  logic  [1:0] save_quarter_q;
  logic  [1:0] save_quarter;
  logic        save_start;
  logic        save_write;
  logic        save_word_last;
  slot_t       image_slot_q;
  slot_t       write_slot;
  slot_t       save_slot_q;
  slot_t       save_bank_slot_q;
  logic        save_bank_q;
  logic        images_done_q;
  logic        rowst_done_q;
  logic        done_q;
  logic        rowst_fire;
  word_t       save_word;

  assign save_start     = live_q && save_valid_i && !save_busy_q && !restoring_q;
  assign save_write     = save_start || save_busy_q;
  assign save_quarter   = save_busy_q ? save_quarter_q : 2'd0;
  assign save_ready_o   = save_busy_q && (save_quarter_q == 2'd3);
  assign save_word_last = save_ready_o && save_i.last;
  assign alloc          = save_start && (save_i.row == 3'd0) && (save_i.acc == 2'd0);
  assign write_slot     = alloc ? alloc_slot : image_slot_q;
  assign rowst_ready_o  = live_q;
  assign rowst_fire     = rowst_valid_i && rowst_ready_o;

  always_comb begin
    for (int n = 0; n < QLANES; n++) begin
      save_word[n] = ENTRY_W'(save_i.data[int'(save_quarter)*QLANES+n]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_busy_q    <= 1'b0;
      save_quarter_q <= '0;
      used_q         <= '0;
      owner_q        <= '0;
      save_bank_q    <= 1'b0;
      images_done_q  <= 1'b0;
      rowst_done_q   <= 1'b0;
      done_q         <= 1'b0;
      cut_seen_q     <= 1'b0;
    end else begin
      cut_seen_q <= cut_i.valid;
      done_q     <= 1'b0;
      if (save_write) begin
        save_quarter_q <= save_quarter + 1'b1;
        save_busy_q    <= (save_quarter != 2'd3);
      end
      if (release_images) begin
        used_q <= '0;
      end
      if (alloc) begin
        used_q[alloc_slot] <= 1'b1;
        owner_q            <= save_i.job.cmd;
        if (save_i.job.susp_bank) begin
          save_bank_q <= 1'b1;
        end
      end
      if (cut_i.valid && !cut_seen_q) begin
        images_done_q <= 1'b0;
        rowst_done_q  <= 1'b0;
        save_bank_q   <= 1'b0;
      end
      if (save_word_last) begin
        images_done_q <= 1'b1;
      end
      if (rowst_fire) begin
        rowst_done_q <= 1'b1;
      end
      if ((images_done_q || save_word_last) && (rowst_done_q || rowst_fire)) begin
        done_q        <= 1'b1;
        images_done_q <= 1'b0;
        rowst_done_q  <= 1'b0;
      end
    end
  end

  // The pass error seen by the output array up to the cut travels with the
  // images and is restored with them
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      restore_err_o    <= save_i.job.err;
      restore_detail_o <= save_i.job.err_detail;
      image_slot_q     <= alloc_slot;
      if (save_i.job.susp_bank) begin
        save_bank_slot_q <= alloc_slot;
      end else begin
        save_slot_q <= alloc_slot;
      end
    end
  end

  assign save_done_o      = done_q;
  assign save_slot_o      = save_slot_q;
  assign save_bank_o      = save_bank_q;
  assign save_bank_slot_o = save_bank_slot_q;

  // ===========================================================================
  // Row state in flops
  // ===========================================================================

  logic rowst_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rowst_held_q <= 1'b0;
    end else if (rowst_fire) begin
      rowst_held_q <= 1'b1;
    end else if (release_images) begin
      rowst_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rowst_fire) begin
      rowst_o     <= rowst_i;
      bank_m_o    <= bank_m_i;
      bank_l_o    <= bank_l_i;
      bank_seen_o <= bank_seen_i;
    end
  end

  assign rowst_valid_o = rowst_held_q;

  // ===========================================================================
  // Restore
  // ===========================================================================

  logic                 read_done_q;
  logic                 do_bank_q;
  slot_t                acc_slot_q;
  slot_t                bank_slot_q;
  logic                 ptr_bank_q;
  logic  [         2:0] ptr_row_q;
  logic  [         1:0] ptr_acc_q;
  logic  [         1:0] ptr_quarter_q;
  logic                 ptr_last;
  logic                 read_issue;
  logic                 land_q;
  logic                 land_take;
  logic                 land_bank_q;
  logic                 land_last_q;
  logic  [         2:0] land_row_q;
  logic  [         1:0] land_acc_q;
  logic  [         1:0] land_quarter_q;
  logic                 out_valid_q;
  logic                 move;
  logic                 abort;
  logic                 req_fire;
  logic  [EW_CMD_W-1:0] restore_cmd_q;

  assign req_fire = restore_req_valid_i && restore_req_ready_o;
  assign restore_req_ready_o = live_q && !restoring_q && !save_busy_q;
  // Only a new cut of the restoring command abandons the restore, as in the
  // output array. The next normal command can be cut while the command
  // before it still restores.
  assign abort = cut_i.valid && !cut_seen_q && (cut_i.cmd == restore_cmd_q);

  // Words land straight in the output register. A word whose place is still
  // on offer waits at the RAM output, which holds it because no further read
  // issues until it is taken.
  assign land_take = land_q && (!out_valid_q || restore_ready_i);
  assign move = land_take && (land_quarter_q == 2'd3);
  assign ptr_last = ({ptr_row_q, ptr_acc_q, ptr_quarter_q} == '1) && (ptr_bank_q || !do_bank_q);
  assign read_issue = restoring_q && !read_done_q && !abort && (!land_q || land_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restoring_q   <= 1'b0;
      read_done_q   <= 1'b0;
      land_q        <= 1'b0;
      out_valid_q   <= 1'b0;
      restore_cmd_q <= '0;
    end else begin
      land_q <= read_issue || (land_q && !land_take);
      if (req_fire) begin
        restoring_q   <= !restore_req_i.part_first || restore_req_i.susp_bank;
        read_done_q   <= 1'b0;
        restore_cmd_q <= restore_req_i.cmd;
      end
      if (read_issue && ptr_last) begin
        read_done_q <= 1'b1;
      end
      if (move) begin
        out_valid_q <= 1'b1;
      end else if (restore_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (restore_valid_o && restore_ready_i && restore_last_o) begin
        restoring_q <= 1'b0;
      end
      if (abort) begin
        restoring_q <= 1'b0;
        out_valid_q <= 1'b0;
        land_q      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      do_bank_q     <= restore_req_i.susp_bank;
      acc_slot_q    <= restore_req_i.susp_slot;
      bank_slot_q   <= restore_req_i.susp_bank_slot;
      ptr_bank_q    <= restore_req_i.part_first;
      ptr_row_q     <= '0;
      ptr_acc_q     <= '0;
      ptr_quarter_q <= '0;
    end else if (read_issue) begin
      {ptr_row_q, ptr_acc_q, ptr_quarter_q} <= {ptr_row_q, ptr_acc_q, ptr_quarter_q} + 1'b1;
      if ({ptr_row_q, ptr_acc_q, ptr_quarter_q} == '1) begin
        ptr_bank_q <= 1'b1;
      end
    end
    if (read_issue) begin
      land_bank_q    <= ptr_bank_q;
      land_last_q    <= ptr_last;
      land_row_q     <= ptr_row_q;
      land_acc_q     <= ptr_acc_q;
      land_quarter_q <= ptr_quarter_q;
    end
    if (land_take) begin
      for (int n = 0; n < QLANES; n++) begin
        restore_data_o[int'(land_quarter_q)*QLANES+n] <= EW_WACC_W'(read_word[n]);
      end
    end
    if (move) begin
      restore_bank_o <= land_bank_q;
      restore_last_o <= land_last_q;
      restore_row_o  <= land_row_q;
      restore_acc_o  <= land_acc_q;
    end
  end

  assign restore_valid_o = out_valid_q;

  // ===========================================================================
  // RAM port
  // ===========================================================================

  slot_t read_slot;

  assign read_slot = ptr_bank_q ? bank_slot_q : acc_slot_q;
  assign ram_en = save_write || read_issue;
  assign ram_we = save_write;
  assign ram_addr = save_write ? word_addr(
      write_slot, save_i.row, save_i.acc, save_quarter
  ) : word_addr(
      read_slot, ptr_row_q, ptr_acc_q, ptr_quarter_q
  );
  assign ram_wdata = save_word;

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      read_bank_q <= ram_addr[ADDR_W-1-:BANK_W];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // One suspended task holds at most two images, so a third is never needed
  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> (used_q != '1) && !used_q[alloc_slot]);
  a_two_images :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(used_q) <= 2);
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc && (used_q != '0)) |-> (save_i.job.cmd == owner_q));
  a_save_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (save_valid_i |-> save_i.job.susp) and (rowst_valid_i |-> rowst_i.job.susp));
  a_save_during_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (save_write || rowst_fire) |-> cut_i.valid);
  a_save_or_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(save_write && read_issue));
  a_restore_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_fire |-> (restore_req_i.part_first || used_q[restore_req_i.susp_slot])
                 && (!restore_req_i.susp_bank || used_q[restore_req_i.susp_bank_slot]));
  // Neighbour rules that the slot proof assumes: a cut is kept exactly when
  // the store holds its command's images, and only a cut that is none of
  // none, kept, pass_last and cmd_last sends images
  a_kept_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cut_i.valid && !cut_seen_q) |->
    (cut_i.kept == ((used_q != '0) && (owner_q == cut_i.cmd) && !release_images)));
  a_save_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    save_valid_i |-> !(cut_i.none || cut_i.kept || cut_i.pass_last || cut_i.cmd_last));
  // The store keeps no copy of the beat it is writing
  a_save_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_busy_q |-> save_valid_i && $stable(
      save_i
  ));
`endif

endmodule
