// =============================================================================
// ew_susp_store_fv.sv
// Formal wrapper and slot properties for the suspend store
// =============================================================================

module ew_susp_store_fv
  import ew_pkg::*;
#(
    parameter ew_cfg_t CFG = EW_CFG_SMALL
) (
    input logic clk_i,
    input logic rst_ni,

    // Store inputs
    input ew_cut_t       cut_i,
    input logic          save_valid_i,
    input logic    [2:0] save_row_i,
    input logic    [1:0] save_acc_i,
    input logic          save_last_i,
    input ew_job_t       save_job_i,
    input logic          rowst_valid_i,
    input ew_job_t       rowst_job_i,
    input logic          page_done_i,
    input ew_job_t       page_done_job_i,
    input logic          restore_req_valid_i,
    input ew_job_t       restore_req_i,
    input logic          restore_ready_i,

    // Choices of the abstract neighbours
    input logic                start_i,
    input logic [EW_CMD_W-1:0] start_cmd_i,
    input logic                marker_i,
    input logic                resume_i,
    input logic                cut_page_i,
    input logic                bank_i
);

  localparam int unsigned SLOTS = 1 << EW_CMD_W;
  localparam int unsigned IMAGES = 3;

  // ===========================================================================
  // Store under test
  // ===========================================================================

  ew_drain_t                               save;
  ew_rowstate_t                            rowst;
  logic                                    save_ready;
  logic                                    rowst_ready;
  logic                                    save_done;
  logic         [         1:0]             save_slot;
  logic                                    save_bank;
  logic         [         1:0]             save_bank_slot;
  logic                                    restore_req_ready;
  logic                                    restore_valid;
  logic                                    restore_bank;
  logic                                    restore_last;
  logic         [         2:0]             restore_row;
  logic         [         1:0]             restore_acc;
  ew_wacc_t     [EW_LANES-1:0]             restore_data;
  ew_status_e                              restore_err;
  logic         [        31:0]             restore_detail;
  logic                                    rowst_valid;
  ew_rowstate_t                            rowst_held;
  logic         [ EW_ROWS-1:0][EW_M_W-1:0] bank_m;
  logic         [ EW_ROWS-1:0][      31:0] bank_l;
  logic         [ EW_ROWS-1:0]             bank_seen;

  // Beat data and row state values play no part in the slot accounting
  always_comb begin
    save      = '0;
    save.job  = save_job_i;
    save.row  = save_row_i;
    save.acc  = save_acc_i;
    save.last = save_last_i;

    rowst     = '0;
    rowst.job = rowst_job_i;
  end

  ew_susp_store #(
      .CFG(CFG)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cut_i              (cut_i),
      .save_valid_i       (save_valid_i),
      .save_ready_o       (save_ready),
      .save_i             (save),
      .rowst_valid_i      (rowst_valid_i),
      .rowst_ready_o      (rowst_ready),
      .rowst_i            (rowst),
      .bank_m_i           ('0),
      .bank_l_i           ('0),
      .bank_seen_i        ('0),
      .save_done_o        (save_done),
      .save_slot_o        (save_slot),
      .save_bank_o        (save_bank),
      .save_bank_slot_o   (save_bank_slot),
      .page_done_i        (page_done_i),
      .page_done_job_i    (page_done_job_i),
      .restore_req_valid_i(restore_req_valid_i),
      .restore_req_ready_o(restore_req_ready),
      .restore_req_i      (restore_req_i),
      .restore_valid_o    (restore_valid),
      .restore_ready_i    (restore_ready_i),
      .restore_bank_o     (restore_bank),
      .restore_last_o     (restore_last),
      .restore_row_o      (restore_row),
      .restore_acc_o      (restore_acc),
      .restore_data_o     (restore_data),
      .restore_err_o      (restore_err),
      .restore_detail_o   (restore_detail),
      .rowst_valid_o      (rowst_valid),
      .rowst_o            (rowst_held),
      .bank_m_o           (bank_m),
      .bank_l_o           (bank_l),
      .bank_seen_o        (bank_seen)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_ni);
`endif

  // ===========================================================================
  // Abstract neighbours
  // ===========================================================================

  // The scheduler's running normal task, and the normal command before it
  // whose pages are still on their way to the output array. A new normal
  // command is taken while the task is not suspended, so the older one can
  // still complete pages, and restore its images, during the new task's cut.
  typedef struct packed {
    logic                live;
    logic [EW_CMD_W-1:0] cmd;
    logic                restore;    // its resume job still needs the images
    logic                acc;        // an accumulator image was saved
    logic                bank;       // a bank image was saved
    logic [1:0]          slot;
    logic [1:0]          bank_slot;
  } task_t;

  typedef enum logic [1:0] {
    PH_RUN,
    PH_CUT,
    PH_SUSP
  } phase_e;

  task_t                  task_q;
  task_t                  old_q;
  task_t                  task_d;
  task_t                  old_d;
  phase_e                 phase_q;
  logic    [   SLOTS-1:0] kept_q;
  ew_cut_t                cut_prev_q;
  logic                   cut_page_q;
  logic                   marker_q;
  logic                   save_need_q;
  logic                   save_seen_q;
  logic                   rowst_sent_q;
  logic    [         1:0] image_q;
  logic                   want_acc_q;
  logic                   want_bank_q;
  logic                   rest_busy_q;
  logic    [EW_CMD_W-1:0] rest_cmd_q;

  logic                   cut_rise;
  logic                   cut_fall;
  logic                   cut_save;
  logic                   page_task;
  logic                   page_old;
  logic                   save_fire;
  logic                   save_first;
  logic                   rowst_fire;
  logic                   restore_fire;
  logic                   restore_end;

  assign cut_rise = cut_i.valid && !cut_prev_q.valid;
  assign cut_fall = !cut_i.valid && cut_prev_q.valid;
  assign cut_save = !(cut_i.none || cut_i.kept || cut_i.pass_last || cut_i.cmd_last);
  assign page_task    = page_done_i && !page_done_job_i.high && task_q.live &&
                        (page_done_job_i.cmd == task_q.cmd);
  assign page_old     = page_done_i && !page_done_job_i.high && old_q.live &&
                        (page_done_job_i.cmd == old_q.cmd);
  assign save_fire = save_valid_i && save_ready;
  assign save_first = (save_row_i == '0) && (save_acc_i == '0);
  assign rowst_fire = rowst_valid_i && rowst_ready;
  assign restore_fire = restore_req_valid_i && restore_req_ready;
  assign restore_end = restore_valid && restore_ready_i && restore_last;

  // Record of the next restore in page order: the older command's, then the task's
  task_t rest_task;
  logic  rest_due;

  always_comb begin
    rest_task = old_q;
    rest_due  = old_q.live && old_q.restore;
    if (!rest_due) begin
      rest_task = task_q;
      rest_due  = task_q.live && task_q.restore && !old_q.live && (phase_q == PH_RUN) &&
                  !cut_i.valid;
    end
  end

  always_comb begin
    task_d = task_q;
    old_d  = old_q;

    // Page completions
    if (page_old && page_done_job_i.cmd_last) begin
      old_d.live = 1'b0;
    end
    if (page_task && page_done_job_i.cmd_last && (phase_q == PH_RUN)) begin
      task_d.live = 1'b0;
    end

    // Save report, cut clear and resume
    if (save_done) begin
      task_d.acc       = want_acc_q;
      task_d.bank      = save_bank;
      task_d.slot      = save_slot;
      task_d.bank_slot = save_bank_slot;
    end
    if (cut_fall) begin
      if (cut_prev_q.cmd_last) begin
        task_d.live = 1'b0;
      end else if (cut_prev_q.none || cut_prev_q.pass_last) begin
        task_d.acc  = 1'b0;
        task_d.bank = 1'b0;
      end
    end
    if (resume_i && (phase_q == PH_SUSP) && !cut_i.valid) begin
      task_d.restore = task_q.acc || task_q.bank;
    end

    // Restore taken to its end
    if (restore_end && rest_busy_q) begin
      if (old_q.live && (old_q.cmd == rest_cmd_q)) begin
        old_d.restore = 1'b0;
      end
      if (task_q.live && (task_q.cmd == rest_cmd_q)) begin
        task_d.restore = 1'b0;
      end
    end

    // A new normal command; the task it replaces keeps completing its pages
    if (start_i) begin
      old_d       = task_d;
      task_d      = '0;
      task_d.live = 1'b1;
      task_d.cmd  = start_cmd_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      task_q       <= '0;
      old_q        <= '0;
      phase_q      <= PH_RUN;
      kept_q       <= '0;
      cut_prev_q   <= '0;
      cut_page_q   <= 1'b0;
      marker_q     <= 1'b0;
      save_need_q  <= 1'b0;
      save_seen_q  <= 1'b0;
      rowst_sent_q <= 1'b0;
      image_q      <= '0;
      want_acc_q   <= 1'b0;
      want_bank_q  <= 1'b0;
      rest_busy_q  <= 1'b0;
      rest_cmd_q   <= '0;
    end else begin
      task_q     <= task_d;
      old_q      <= old_d;
      cut_prev_q <= cut_i;

      // The output array forgets a command's images at its page completion,
      // unless a cut of that command is held
      if (page_done_i && !(cut_prev_q.valid && (cut_prev_q.cmd == page_done_job_i.cmd))) begin
        kept_q[page_done_job_i.cmd] <= 1'b0;
      end

      if (page_task && (phase_q == PH_CUT)) begin
        cut_page_q <= 1'b0;
      end
      if (marker_i && (phase_q == PH_CUT) && !cut_page_q && !old_q.live) begin
        marker_q <= 1'b1;
      end
      if (save_done) begin
        save_seen_q <= 1'b1;
      end
      if (rowst_fire) begin
        rowst_sent_q <= 1'b1;
      end
      if (save_fire) begin
        if (image_q == 2'd0) begin
          image_q <= 2'd1;
        end else if (save_first) begin
          image_q <= 2'd2;
        end
        if (save_last_i) begin
          image_q <= 2'd3;
        end
      end

      if (restore_fire) begin
        rest_busy_q <= 1'b1;
        rest_cmd_q  <= restore_req_i.cmd;
      end
      if (restore_end) begin
        rest_busy_q <= 1'b0;
      end

      if (cut_rise) begin
        phase_q           <= PH_CUT;
        kept_q[cut_i.cmd] <= cut_save || cut_i.kept;
        cut_page_q        <= cut_page_i && !cut_i.kept && !cut_i.none && !page_task;
        marker_q          <= 1'b0;
        save_need_q       <= cut_save;
        save_seen_q       <= 1'b0;
        rowst_sent_q      <= 1'b0;
        image_q           <= '0;
        want_acc_q        <= !cut_i.part_last;
        want_bank_q       <= cut_i.part_last || bank_i;
        // The output array abandons a restore for a new cut of its command
        if (cut_i.cmd == rest_cmd_q) begin
          rest_busy_q <= 1'b0;
        end
      end
      if (cut_fall) begin
        phase_q <= cut_prev_q.cmd_last ? PH_RUN : PH_SUSP;
      end
      if (resume_i && (phase_q == PH_SUSP) && !cut_i.valid) begin
        phase_q <= PH_RUN;
      end
      if (start_i) begin
        phase_q <= PH_RUN;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic start_legal;
  logic page_legal;
  logic cut_legal;
  logic save_legal;
  logic save_hold_legal;
  logic rowst_legal;
  logic restore_legal;
  logic reset_legal;
  logic save_bank_beat;

  assign save_bank_beat = save_job_i.susp_bank;

  // A new normal command only while no task is suspended or being cut
  assign start_legal = !start_i ||
                       (!cut_i.valid && !cut_prev_q.valid && !old_q.live &&
                        (!task_q.live || ((phase_q == PH_RUN) &&
                                          (start_cmd_i != task_q.cmd))));

  // Pages complete in job order: the older command's first, then the task's,
  // each after its restore. The task completes a page while it runs, in the
  // first cycle of its cut (a page whose last token met the suspend request),
  // or once as the cut page.
  always_comb begin
    page_legal = 1'b1;
    if (page_done_i) begin
      if (page_done_job_i.high) begin
        page_legal = !(task_q.live && (page_done_job_i.cmd == task_q.cmd)) &&
                     !(old_q.live && (page_done_job_i.cmd == old_q.cmd));
      end else if (old_q.live && (page_done_job_i.cmd == old_q.cmd)) begin
        page_legal = !old_q.restore;
      end else if (task_q.live && (page_done_job_i.cmd == task_q.cmd)) begin
        page_legal = !old_q.live && !task_q.restore &&
                     (((phase_q == PH_RUN) && !cut_prev_q.valid) ||
                      ((phase_q == PH_CUT) && cut_page_q &&
                       (page_done_job_i.cmd_last == cut_prev_q.cmd_last)));
        if (cut_rise) begin
          page_legal = page_legal && !cut_i.none && !cut_i.kept &&
                       (page_done_job_i.cmd_last == cut_i.cmd_last);
        end
      end else begin
        page_legal = 1'b0;
      end
    end
  end

  // A cut names the running task, is held until the marker has passed and
  // the save has been reported, and is kept exactly when the output array
  // still records the task's images. A cut with a page of its own comes
  // after every page of the older command.
  always_comb begin
    cut_legal = 1'b1;
    if (cut_prev_q.valid) begin
      cut_legal = cut_i.valid ? (cut_i == cut_prev_q) : (marker_q && (save_seen_q || !save_need_q));
    end else if (cut_i.valid) begin
      cut_legal = task_q.live && (phase_q == PH_RUN) && !start_i &&
                  (cut_i.cmd == task_q.cmd) &&
                  (cut_i.kept == (kept_q[task_q.cmd] && !page_task)) &&
                  (!cut_i.kept || !(cut_i.none || cut_i.pass_last || cut_i.cmd_last)) &&
                  (cut_i.none || !old_q.live);
    end
  end

  // Image beats of a saving cut after its page: the accumulators unless the
  // page ended a partition, then the bank when it holds one, each opened by
  // row 0 and accumulator 0, the final beat marked last
  always_comb begin
    save_legal = 1'b1;
    if (save_valid_i) begin
      save_legal = cut_i.valid && (phase_q == PH_CUT) && save_need_q && !cut_page_q &&
                   save_job_i.susp && (save_job_i.cmd == task_q.cmd);
      case (image_q)
        2'd0: begin
          save_legal = save_legal && save_first && !save_last_i && (save_bank_beat == !want_acc_q);
        end
        2'd1: begin
          if (save_first) begin
            save_legal = save_legal && want_acc_q && want_bank_q && save_bank_beat && !save_last_i;
          end else begin
            save_legal = save_legal && (save_bank_beat == !want_acc_q) &&
                         (!save_last_i || !(want_acc_q && want_bank_q));
          end
        end
        2'd2: begin
          save_legal = save_legal && !save_first && save_bank_beat;
        end
        default: begin
          save_legal = 1'b0;
        end
      endcase
    end
  end

  assign rowst_legal = !rowst_valid_i ||
                       (cut_i.valid && (phase_q == PH_CUT) && save_need_q && !rowst_sent_q &&
                        rowst_job_i.susp && (rowst_job_i.cmd == task_q.cmd));

  // The resume job asks for the slots reported with its save, and asks again
  // after a new cut of its command has abandoned the restore
  assign restore_legal = !restore_req_valid_i ||
                         (!rest_busy_q && rest_due && (restore_req_i.cmd == rest_task.cmd) &&
                          (restore_req_i.part_first == !rest_task.acc) &&
                          (restore_req_i.susp_bank == rest_task.bank) &&
                          (restore_req_i.susp_slot == rest_task.slot) &&
                          (restore_req_i.susp_bank_slot == rest_task.bank_slot));

  // A beat on offer stays unchanged until it is taken
  logic          save_wait_q;
  logic    [2:0] save_row_q;
  logic    [1:0] save_acc_q;
  logic          save_last_q;
  ew_job_t       save_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_wait_q <= 1'b0;
    end else begin
      save_wait_q <= save_valid_i && !save_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    save_row_q  <= save_row_i;
    save_acc_q  <= save_acc_i;
    save_last_q <= save_last_i;
    save_job_q  <= save_job_i;
  end

  assign save_hold_legal = !save_wait_q ||
                           (save_valid_i && (save_row_i == save_row_q) && (save_acc_i == save_acc_q) &&
                            (save_last_i == save_last_q) && (save_job_i == save_job_q));

  assign reset_legal = rst_ni || (!cut_i.valid && !save_valid_i && !rowst_valid_i &&
                                  !page_done_i && !restore_req_valid_i && !start_i);

`ifdef FORMAL
  always_comb begin
    m_start_legal : assume (start_legal);
    m_page_legal : assume (page_legal);
    m_cut_legal : assume (cut_legal);
    m_save_legal : assume (save_legal);
    m_save_hold_legal : assume (save_hold_legal);
    m_rowst_legal : assume (rowst_legal);
    m_restore_legal : assume (restore_legal);
    m_reset_legal : assume (reset_legal);
  end
`else
  m_start_legal :
  assume property (@(posedge clk_i) start_legal);
  m_page_legal :
  assume property (@(posedge clk_i) page_legal);
  m_cut_legal :
  assume property (@(posedge clk_i) cut_legal);
  m_save_legal :
  assume property (@(posedge clk_i) save_legal);
  m_save_hold_legal :
  assume property (@(posedge clk_i) save_hold_legal);
  m_rowst_legal :
  assume property (@(posedge clk_i) rowst_legal);
  m_restore_legal :
  assume property (@(posedge clk_i) restore_legal);
  m_reset_legal :
  assume property (@(posedge clk_i) reset_legal);
`endif

  // ===========================================================================
  // Reference slots
  // ===========================================================================

  // A slot is held from the first beat of its image until a page of the
  // owning command completes with no cut of that command held, or in the
  // first cycle of such a cut
  logic [  IMAGES-1:0] ref_used_q;
  logic [EW_CMD_W-1:0] ref_owner_q;
  logic                ref_release;
  logic [         1:0] ref_count;

  assign ref_release = page_done_i && !page_done_job_i.high && (ref_used_q != '0) &&
                       (page_done_job_i.cmd == ref_owner_q) &&
                       !(cut_i.valid && cut_prev_q.valid && (cut_i.cmd == ref_owner_q));
  assign ref_count = 2'(ref_used_q[0]) + 2'(ref_used_q[1]) + 2'(ref_used_q[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_used_q  <= '0;
      ref_owner_q <= '0;
    end else begin
      if (ref_release) begin
        ref_used_q <= '0;
      end
      if (u_dut.alloc) begin
        ref_used_q[u_dut.alloc_slot] <= 1'b1;
        ref_owner_q                  <= save_job_i.cmd;
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A restore and a page completion follow a save by at least 128 cycles, so
  // the release itself lies beyond the cover depth
  logic kept_cut;
  logic bank_request;
  logic old_request;

  assign kept_cut     = cut_rise && cut_i.kept;
  assign bank_request = restore_fire && restore_req_i.susp_bank && !restore_req_i.part_first;
  assign old_request  = restore_fire && cut_i.valid && (restore_req_i.cmd != cut_i.cmd);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      c_two_images : cover (ref_count == 2'd2);
      c_kept_cut : cover (kept_cut && (ref_count == 2'd2));
      c_bank_request : cover (bank_request);
      c_old_request : cover (old_request && (ref_count == 2'd2));
    end
  end
`else
  c_two_images :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ref_count == 2'd2);
  c_kept_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kept_cut && (ref_count == 2'd2));
  c_bank_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_request);
  c_old_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) old_request && (ref_count == 2'd2));
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic reset_quiet;
  logic alloc_free;
  logic one_owner;
  logic write_held;
  logic release_held;
  logic restore_held;
  logic read_held;
  logic restore_kept;

  assign reset_quiet  = !save_ready && !rowst_ready && !restore_req_ready && !restore_valid &&
                        !save_done && !rowst_valid;
  assign alloc_free = !u_dut.alloc || !ref_used_q[u_dut.alloc_slot];
  assign one_owner = !(u_dut.alloc && (ref_used_q != '0)) || (save_job_i.cmd == ref_owner_q);
  assign write_held = !u_dut.save_write || (u_dut.alloc ? (u_dut.write_slot == u_dut.alloc_slot)
                                                         : ref_used_q[u_dut.write_slot]);
  assign release_held = u_dut.release_images == ref_release;
  assign restore_held = !restore_fire ||
                        ((ref_used_q != '0) && (restore_req_i.cmd == ref_owner_q) &&
                         (restore_req_i.part_first || ref_used_q[restore_req_i.susp_slot]) &&
                         (!restore_req_i.susp_bank || ref_used_q[restore_req_i.susp_bank_slot]));
  assign read_held = !u_dut.read_issue || ref_used_q[u_dut.read_slot];
  assign restore_kept = !rest_busy_q || u_dut.restoring_q;

`ifdef FORMAL
  always_comb begin
    if (!rst_ni) begin
      f_reset_quiet : assert (reset_quiet);
    end else begin
      f_used_match : assert (u_dut.used_q == ref_used_q);
      f_two_images : assert (ref_count <= 2'd2);
      f_alloc_free : assert (alloc_free);
      f_one_owner : assert (one_owner);
      f_write_held : assert (write_held);
      f_release_held : assert (release_held);
      f_restore_held : assert (restore_held);
      f_read_held : assert (read_held);
      f_restore_kept : assert (restore_kept);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> reset_quiet);
  a_used_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.used_q == ref_used_q);
  a_two_images :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_count <= 2'd2);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_free);
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_owner);
  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_held);
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_held);
  a_restore_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_held);
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_held);
  a_restore_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_kept);
`endif

endmodule
