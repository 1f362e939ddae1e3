// =============================================================================
// tb_susp_store.sv
// Unit testbench of the suspend store's slots and images
// =============================================================================

module tb_susp_store;
  import ew_pkg::*;

  localparam int WATCHDOG = 20000;
  localparam logic [EW_CMD_W-1:0] CMD_OLD = 2'd0;
  localparam logic [EW_CMD_W-1:0] CMD_NEW = 2'd1;

  logic                                                  clk;
  logic                                                  rst_n;
  ew_cut_t                                               cut;
  logic                                                  save_valid;
  logic                                                  save_ready;
  ew_drain_t                                             save;
  logic                                                  rowst_valid;
  logic                                                  rowst_ready;
  ew_rowstate_t                                          rowst;
  logic                                                  save_done;
  logic         [         1:0]                           save_slot;
  logic                                                  save_bank;
  logic         [         1:0]                           save_bank_slot;
  logic                                                  page_done;
  ew_job_t                                               page_done_job;
  logic                                                  restore_req_valid;
  logic                                                  restore_req_ready;
  ew_job_t                                               restore_req;
  logic                                                  restore_valid;
  logic                                                  restore_ready;
  logic                                                  restore_bank;
  logic                                                  restore_last;
  logic         [         2:0]                           restore_row;
  logic         [         1:0]                           restore_acc;
  ew_wacc_t     [EW_LANES-1:0]                           restore_data;
  ew_status_e                                            restore_err;
  logic         [        31:0]                           restore_detail;
  logic                                                  rowst_held_valid;
  ew_rowstate_t                                          rowst_held;
  logic         [ EW_ROWS-1:0][EW_M_W-1:0]               bank_m;
  logic         [ EW_ROWS-1:0][      31:0]               bank_l;
  logic         [ EW_ROWS-1:0]                           bank_seen;

  int                                                    errors;

  // Images as sent, accumulators first, and the restore's progress
  ew_wacc_t     [         1:0][      31:0][EW_LANES-1:0] sent;
  int                                                    restore_count;
  int                                                    restore_expect;
  logic                                                  restore_end;
  logic                                                  restore_random;

  ew_susp_store #(
      .CFG(EW_CFG_DEFAULT)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cut_i              (cut),
      .save_valid_i       (save_valid),
      .save_ready_o       (save_ready),
      .save_i             (save),
      .rowst_valid_i      (rowst_valid),
      .rowst_ready_o      (rowst_ready),
      .rowst_i            (rowst),
      .bank_m_i           ('0),
      .bank_l_i           ('0),
      .bank_seen_i        ('0),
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
      .rowst_valid_o      (rowst_held_valid),
      .rowst_o            (rowst_held),
      .bank_m_o           (bank_m),
      .bank_l_o           (bank_l),
      .bank_seen_o        (bank_seen)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog after %0d cycles", WATCHDOG);
  end

  // ===========================================================================
  // Restore check
  // ===========================================================================

  // Every restore beat is compared with the beat sent for the same image,
  // row and accumulator, in save order
  always @(posedge clk) begin
    if (rst_n && restore_valid && restore_ready) begin
      if ((restore_bank != (restore_count >= 32)) || (restore_row != 3'(restore_count[4:2]))
          || (restore_acc != 2'(restore_count)) || (restore_last != (restore_count == restore_expect - 1)))
      begin
        $display("restore beat %0d came as bank %0d, row %0d, accumulator %0d, last %0d",
                 restore_count, restore_bank, restore_row, restore_acc, restore_last);
        errors++;
      end else if (restore_data != sent[restore_count>>5][restore_count[4:0]]) begin
        $display("restore beat %0d (row %0d, accumulator %0d) differs from the saved beat",
                 restore_count, restore_row, restore_acc);
        errors++;
      end
      restore_count <= restore_count + 1;
      restore_end   <= restore_last;
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  // Inputs change at the falling edge, and a handshake is decided by the
  // ready seen just before the rising edge that takes it
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic hold_cut(input logic [EW_CMD_W-1:0] cmd, input logic none);
    @(negedge clk);
    cut       = '0;
    cut.valid = 1'b1;
    cut.cmd   = cmd;
    cut.none  = none;
  endtask

  task automatic clear_cut();
    @(negedge clk);
    cut = '0;
  endtask

  task automatic send_beat(input ew_drain_t beat);
    @(negedge clk);
    save       = beat;
    save_valid = 1'b1;
    #1;
    while (!save_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    save_valid = 1'b0;
  endtask

  // Accumulators of all rows, then the merge bank, then the row state
  task automatic save_images(input logic [EW_CMD_W-1:0] cmd);
    ew_drain_t beat;

    for (int image = 0; image < 2; image++) begin
      for (int index = 0; index < 32; index++) begin
        beat               = '0;
        beat.job.cmd       = cmd;
        beat.job.susp      = 1'b1;
        beat.job.susp_bank = (image == 1);
        beat.row           = 3'(index >> 2);
        beat.acc           = 2'(index);
        beat.last          = (image == 1) && (index == 31);
        for (int n = 0; n < EW_LANES; n++) begin
          beat.data[n] = EW_WACC_W'({$urandom(), $urandom()});
        end
        sent[image][index] = beat.data;
        send_beat(beat);
      end
    end

    @(negedge clk);
    rowst          = '0;
    rowst.job.cmd  = cmd;
    rowst.job.susp = 1'b1;
    rowst_valid    = 1'b1;
    #1;
    while (!rowst_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    rowst_valid = 1'b0;

    while (!save_done) @(negedge clk);
    if ((save_slot != 2'd0) || !save_bank || (save_bank_slot != 2'd1)) begin
      $display("command %0d saved into slots %0d and %0d, expected 0 and 1", cmd, save_slot,
               save_bank_slot);
      errors++;
    end
  endtask

  // With restore_random set, the output array takes about three beats in four
  task automatic restore_images(input logic [EW_CMD_W-1:0] cmd);
    @(negedge clk);
    restore_count              = 0;
    restore_expect             = 64;
    restore_end                = 1'b0;
    restore_req                = '0;
    restore_req.cmd            = cmd;
    restore_req.resume         = 1'b1;
    restore_req.susp_slot      = save_slot;
    restore_req.susp_bank      = 1'b1;
    restore_req.susp_bank_slot = save_bank_slot;
    restore_req_valid          = 1'b1;
    #1;
    while (!restore_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    restore_req_valid = 1'b0;
    restore_ready     = 1'b1;
    while (!restore_end) begin
      @(negedge clk);
      restore_ready = !restore_random || ($urandom_range(3) != 0);
    end
    restore_ready = 1'b0;
    if (restore_count != restore_expect) begin
      $display("restore of command %0d ended after %0d beats", cmd, restore_count);
      errors++;
    end
  endtask

  // A new cut of the restoring command abandons its restore after some beats
  task automatic abandon_restore(input logic [EW_CMD_W-1:0] cmd, input int beats);
    @(negedge clk);
    restore_count              = 0;
    restore_expect             = 64;
    restore_end                = 1'b0;
    restore_req                = '0;
    restore_req.cmd            = cmd;
    restore_req.resume         = 1'b1;
    restore_req.susp_slot      = save_slot;
    restore_req.susp_bank      = 1'b1;
    restore_req.susp_bank_slot = save_bank_slot;
    restore_req_valid          = 1'b1;
    #1;
    while (!restore_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    restore_req_valid = 1'b0;
    while (restore_count < beats) begin
      restore_ready = ($urandom_range(3) != 0);
      @(negedge clk);
    end
    restore_ready = 1'b0;
    cut           = '0;
    cut.valid     = 1'b1;
    cut.cmd       = cmd;
    cut.kept      = 1'b1;
    @(negedge clk);
    if (u_dut.restoring_q || restore_valid) begin
      $display("restore of command %0d still runs after a new cut", cmd);
      errors++;
    end
  endtask

  task automatic finish_page(input logic [EW_CMD_W-1:0] cmd);
    @(negedge clk);
    page_done_job     = '0;
    page_done_job.cmd = cmd;
    page_done         = 1'b1;
    @(negedge clk);
    page_done = 1'b0;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  // A resumed command restores and finishes its last page behind the cut of
  // the next normal command, whose cut has no page and saves nothing. The
  // restore must run to its end, and the images must be released with the
  // page, or the next command's save finds one slot for two.
  initial begin
    errors            = 0;
    rst_n             = 1'b0;
    cut               = '0;
    save_valid        = 1'b0;
    save              = '0;
    rowst_valid       = 1'b0;
    rowst             = '0;
    page_done         = 1'b0;
    page_done_job     = '0;
    restore_req_valid = 1'b0;
    restore_req       = '0;
    restore_ready     = 1'b0;
    restore_random    = 1'b0;
    restore_count     = 0;
    restore_expect    = 0;
    restore_end       = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    // Suspend and save the older command
    hold_cut(CMD_OLD, 1'b0);
    save_images(CMD_OLD);
    wait_cycles(2);
    clear_cut();
    wait_cycles(4);

    // The next command is cut before its first page while the older one
    // restores, and the older one then finishes its last page
    fork
      restore_images(CMD_OLD);
      begin
        wait_cycles(20);
        hold_cut(CMD_NEW, 1'b1);
      end
    join
    finish_page(CMD_OLD);
    if (u_dut.used_q != '0) begin
      $display("slots %b still held after the owner's last page", u_dut.used_q);
      errors++;
    end
    wait_cycles(2);
    clear_cut();

    // The next command runs a page and is suspended with both images
    wait_cycles(4);
    finish_page(CMD_NEW);
    hold_cut(CMD_NEW, 1'b0);
    save_images(CMD_NEW);
    wait_cycles(2);
    clear_cut();
    wait_cycles(4);

    // Its restore is abandoned by a new cut that keeps the images, then runs
    // again from the first beat with the output array stalling
    abandon_restore(CMD_NEW, 9);
    wait_cycles(2);
    clear_cut();
    wait_cycles(4);
    restore_random = 1'b1;
    restore_images(CMD_NEW);
    wait_cycles(4);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
