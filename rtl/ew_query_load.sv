// =============================================================================
// ew_query_load.sv
// Query fetch, row exponent bounds and the two query buffers
// =============================================================================

module ew_query_load
  import ew_pkg::*;
#(
  parameter ew_cfg_t CFG      = EW_CFG_DEFAULT,
  parameter type     pass_t   = ew_pass_t,
  parameter type     qinfo_t  = ew_qinfo_t,
  parameter type     rd_req_t = ew_rd_req_t,
  parameter type     rd_rsp_t = ew_rd_rsp_t
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,

  // Pass requests
  input  logic                                         pass_valid_i,
  output logic                                         pass_ready_o,
  input  pass_t                                        pass_i,

  // Read client
  output logic                                         rd_req_valid_o,
  input  logic                                         rd_req_ready_i,
  output rd_req_t                                      rd_req_o,
  input  logic [1:0]                                   rd_rsp_valid_i,
  input  rd_rsp_t [1:0]                                rd_rsp_i,

  // Current buffer
  output logic                                         q_valid_o,
  output qinfo_t                                       q_info_o,
  input  logic [1:0]                                   q_chunk_sel_i,
  output logic [EW_ROWS-1:0][EW_LANES-1:0][15:0]     q_chunk_o,
  output logic [EW_ROWS-1:0][7:0]                      q_exp_o,
  output logic [EW_ROWS-1:0]                           q_nonfinite_o,
  input  logic [EW_LPAGE_W-1:0]                        mask_lpage_i,
  output logic [EW_ROWS-1:0][EW_TOKENS-1:0]            mask_o,
  input  logic                                         q_release_i,

  // Suspend cut, and the command stopped by a failed query beat, with the
  // failing pass and the beat's response code
  input  ew_cut_t                                      cut_i,
  output logic [(1<<EW_CMD_W)-1:0]                     abort_o,
  output logic [(1<<EW_CMD_W)-1:0][EW_PASS_W-1:0]      abort_pass_o,
  output logic [(1<<EW_CMD_W)-1:0][1:0]                abort_resp_o
);

  localparam int BUFS       = 2;
  localparam int PORTS      = 2;
  localparam int BEAT_ELEMS = EW_DATA_W / 16;             // 32 BF16 per beat
  localparam int BEAT_W     = 6;                          // beat index in a pass
  localparam int COUNT_W    = BEAT_W + 1;
  localparam int BURST_W    = 4;
  localparam int BURST_LEN  = 4;                          // beats per query burst
  localparam int ROW_W      = $clog2(EW_ROWS);
  localparam int LEN_W      = EW_LEN_W;

  if ((CFG.rows != EW_ROWS) || (CFG.lanes != EW_LANES) || (CFG.page_tokens != EW_TOKENS))
  begin : g_shape_check
    $error("ew_query_load: rows, lanes and page tokens are fixed by the stream types");
  end

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_LOAD  = 2'd1,
    BUF_READY = 2'd2
  } buf_state_e;

  typedef logic [BEAT_ELEMS-1:0][15:0] qbeat_t;
  typedef qbeat_t [BURST_LEN-1:0]      qhalf_t;
  typedef qhalf_t [PORTS-1:0]          qrow_t;

  // Store word of one beat, one-hot
  typedef logic [BUFS-1:0][EW_ROWS-1:0][BURST_LEN-1:0] write_sel_t;

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Buffer allocation
  // ===========================================================================

  buf_state_e [BUFS-1:0]              state_q;
  logic       [BUFS-1:0]              setup_done_q;
  logic       [BUFS-1:0][COUNT_W-1:0] count_q;
  ew_status_e [BUFS-1:0]              err_q;
  logic       [BUFS-1:0][31:0]        err_detail_q;
  logic                               alloc_ptr_q;
  logic                               cur_ptr_q;

  logic issue_busy_q;
  logic setup_busy_q;
  logic accept;

  assign pass_ready_o = run_q && !issue_busy_q && !setup_busy_q
                     && (state_q[alloc_ptr_q] == BUF_FREE);
  assign accept       = pass_valid_i && pass_ready_o;

  // Pass fields kept per buffer
  logic [BUFS-1:0][EW_CMD_W-1:0]  cmd_q;
  logic [BUFS-1:0][EW_PASS_W-1:0] pass_q;
  logic [BUFS-1:0][3:0]           rows_q;
  logic [BUFS-1:0][1:0]           dcode_q;
  logic [BUFS-1:0][31:0]          scale_q;
  logic [BUFS-1:0][COUNT_W-1:0]   total_q;
  logic [BUFS-1:0][LEN_W-1:0]     len_q;
  logic [BUFS-1:0][LEN_W-5:0]     new_page_q;
  logic [BUFS-1:0][LEN_W-5:0]     new_next_q;
  logic [BUFS-1:0]                first_port_q;

  logic [COUNT_W-1:0] pass_beats;
  logic [LEN_W-1:0]   pass_new_base;

  // rows x D x 2 bytes in 64-byte beats
  assign pass_beats    = COUNT_W'({pass_i.rows, 1'b0} << pass_i.dcode);
  assign pass_new_base = pass_i.len - LEN_W'(pass_i.tokens);

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q[alloc_ptr_q]        <= pass_i.cmd;
      pass_q[alloc_ptr_q]       <= pass_i.pass;
      rows_q[alloc_ptr_q]       <= pass_i.rows;
      dcode_q[alloc_ptr_q]      <= pass_i.dcode;
      scale_q[alloc_ptr_q]      <= pass_i.scale_c;
      total_q[alloc_ptr_q]      <= pass_beats;
      len_q[alloc_ptr_q]        <= pass_i.len;
      new_page_q[alloc_ptr_q]   <= pass_new_base[LEN_W-1:4];
      new_next_q[alloc_ptr_q]   <= pass_new_base[LEN_W-1:4] + 1'b1;
      first_port_q[alloc_ptr_q] <= pass_i.q_addr[8];
    end
  end

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic                 issue_buf_q;
  logic [EW_ADDR_W-1:0] issue_addr_q;
  logic [BURST_W-1:0]   issue_burst_q;
  logic [COUNT_W-1:0]   issue_left_q;
  logic                 issue_fire;
  logic                 issue_last;

  assign issue_fire = rd_req_valid_o && rd_req_ready_i;
  assign issue_last = (issue_left_q <= COUNT_W'(4));

  assign rd_req_valid_o = issue_busy_q;

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.addr = issue_addr_q;
    rd_req_o.len  = issue_last ? 2'(issue_left_q - COUNT_W'(1)) : 2'd3;
    rd_req_o.tag  = EW_TAG_W'({issue_buf_q, issue_burst_q});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_busy_q  <= 1'b0;
      issue_buf_q   <= 1'b0;
      issue_burst_q <= '0;
      issue_left_q  <= '0;
    end else if (accept) begin
      issue_busy_q  <= 1'b1;
      issue_buf_q   <= alloc_ptr_q;
      issue_burst_q <= '0;
      issue_left_q  <= pass_beats;
    end else if (issue_fire) begin
      issue_busy_q  <= !issue_last;
      issue_burst_q <= issue_burst_q + 1'b1;
      issue_left_q  <= issue_left_q - COUNT_W'(4);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      issue_addr_q <= pass_i.q_addr;
    end else if (issue_fire) begin
      issue_addr_q <= issue_addr_q + EW_ADDR_W'(256);
    end
  end

  // ===========================================================================
  // Row setup: query token, window bound and tree bits
  // ===========================================================================

  logic                 setup_buf_q;
  logic [ROW_W-1:0]     setup_row_q;
  logic [2:0]           setup_tok_q;
  logic [2:0]           setup_head_q;
  logic [3:0]           setup_groups_q;
  ew_mask_mode_e        setup_mode_q;
  logic                 setup_window_en_q;
  logic [LEN_W-1:0]     setup_window_q;
  logic [LEN_W-1:0]     setup_new_base_q;
  logic [7:0][7:0]      setup_tree_q;

  logic [BUFS-1:0][EW_ROWS-1:0][LEN_W-1:0]     window_lo_q;
  logic [BUFS-1:0][EW_ROWS-1:0][EW_TOKENS-1:0] new_first_q;
  logic [BUFS-1:0][EW_ROWS-1:0][EW_TOKENS-1:0] new_second_q;

  logic [7:0]             tree_row;
  logic signed [LEN_W+1:0] window_lo;
  logic [39:0]            tree_span;
  logic [4:0]             first_shift;
  logic [5:0]             second_shift;
  logic                   head_wrap;

  always_comb begin
    case (setup_mode_q)
      EW_MASK_CAUSAL: tree_row = 8'((9'd2 << setup_tok_q) - 9'd1);
      EW_MASK_TREE:   tree_row = setup_tree_q[setup_tok_q];
      default:        tree_row = 8'hFF;
    endcase

    window_lo = signed'({2'b00, setup_new_base_q}) + (LEN_W + 2)'(setup_tok_q)
              + (LEN_W + 2)'(1) - signed'({2'b00, setup_window_q});

    // Bit k of the span is position L - T - 16 + k
    tree_span    = {16'd0, tree_row, 16'hFFFF};
    first_shift  = 5'd16 - 5'(setup_new_base_q[3:0]);
    second_shift = 6'd32 - 6'(setup_new_base_q[3:0]);

    head_wrap = (4'(setup_head_q) + 4'd1 == setup_groups_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_busy_q <= 1'b0;
      setup_buf_q  <= 1'b0;
      setup_row_q  <= '0;
      setup_tok_q  <= '0;
      setup_head_q <= '0;
    end else if (accept) begin
      setup_busy_q <= 1'b1;
      setup_buf_q  <= alloc_ptr_q;
      setup_row_q  <= '0;
      setup_tok_q  <= pass_i.tok0;
      setup_head_q <= pass_i.head0;
    end else if (setup_busy_q) begin
      setup_busy_q <= (setup_row_q != ROW_W'(EW_ROWS - 1));
      setup_row_q  <= setup_row_q + 1'b1;
      setup_head_q <= head_wrap ? 3'd0 : setup_head_q + 3'd1;
      setup_tok_q  <= head_wrap ? setup_tok_q + 3'd1 : setup_tok_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      setup_groups_q    <= pass_i.groups;
      setup_mode_q      <= pass_i.mask_mode;
      setup_window_en_q <= pass_i.window_en;
      setup_window_q    <= pass_i.window;
      setup_new_base_q  <= pass_new_base;
      setup_tree_q      <= pass_i.tree;
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_busy_q) begin
      window_lo_q[setup_buf_q][setup_row_q] <= (setup_window_en_q && (window_lo > 0))
                                             ? LEN_W'(window_lo) : '0;
      new_first_q[setup_buf_q][setup_row_q]  <= EW_TOKENS'(tree_span >> first_shift);
      new_second_q[setup_buf_q][setup_row_q] <= EW_TOKENS'(tree_span >> second_shift);
    end
  end

  // ===========================================================================
  // Response landing and beat bounds
  // ===========================================================================

  // A query burst returns on the port that bit 8 of its address selects, so
  // the bursts of a pass alternate between the ports from the port of burst 0.
  // Each port's beats land in its own half of every row, and every store word
  // has one write source.
  logic [PORTS-1:0]                land0_valid_q;
  logic [PORTS-1:0]                land1_valid_q;
  logic [PORTS-1:0]                land0_buf_q;
  logic [PORTS-1:0]                land1_buf_q;
  logic [PORTS-1:0][ROW_W-1:0]     land0_row_q;
  write_sel_t [PORTS-1:0]          land0_write_q;
  write_sel_t [PORTS-1:0]          land0_keep_q;
  logic [PORTS-1:0][1:0]           land0_resp_q;
  logic [PORTS-1:0][1:0]           land1_resp_q;
  logic [PORTS-1:0][EW_DATA_W-1:0] land0_data_q;
  logic [PORTS-1:0][ROW_W-1:0]     land1_row_q;
  logic [PORTS-1:0][7:0]           land1_exp_q;
  logic [PORTS-1:0]                land1_nonfinite_q;

  // Row and write select of each arriving beat
  logic [PORTS-1:0][ROW_W-1:0] rsp_row;
  write_sel_t [PORTS-1:0]      rsp_write;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic              buf_index;
      logic [BEAT_W-1:0] beat_index;
      buf_index       = rd_rsp_i[port].tag[BURST_W];
      beat_index      = {rd_rsp_i[port].tag[BURST_W-1:0], rd_rsp_i[port].beat};
      rsp_row[port]   = ROW_W'(beat_index >> (dcode_q[buf_index] + 2'd1));
      rsp_write[port] = '0;
      rsp_write[port][buf_index][rsp_row[port]][rd_rsp_i[port].beat]
        = rd_rsp_valid_i[port] && run_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land0_valid_q <= '0;
      land1_valid_q <= '0;
      land0_write_q <= '0;
      land0_keep_q  <= '1;
    end else begin
      land0_valid_q <= rd_rsp_valid_i & {PORTS{run_q}};
      land1_valid_q <= land0_valid_q;
      land0_write_q <= rsp_write;
      land0_keep_q  <= ~rsp_write;
    end
  end

  // Largest exponent field of one beat, as a tree
  function automatic logic [7:0] beat_max_exp(input qbeat_t beat);
    logic [BEAT_ELEMS-1:0][7:0] level;
    for (int n = 0; n < BEAT_ELEMS; n++) level[n] = beat[n][14:7];
    for (int width = BEAT_ELEMS / 2; width >= 1; width /= 2) begin
      for (int n = 0; n < width; n++) begin
        level[n] = (level[2*n] > level[2*n+1]) ? level[2*n] : level[2*n+1];
      end
    end
    return level[0];
  endfunction

  qbeat_t [PORTS-1:0] land_beat;
  logic [PORTS-1:0]   land_nonfinite;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      land_beat[port]      = land0_data_q[port];
      land_nonfinite[port] = 1'b0;
      for (int n = 0; n < BEAT_ELEMS; n++) begin
        land_nonfinite[port] = land_nonfinite[port] | bf16_nonfinite(land_beat[port][n]);
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    always_ff @(posedge clk_i) begin
      if (rd_rsp_valid_i[port]) begin
        land0_buf_q[port]  <= rd_rsp_i[port].tag[BURST_W];
        land0_row_q[port]  <= rsp_row[port];
        land0_resp_q[port] <= rd_rsp_i[port].resp;
        land0_data_q[port] <= rd_rsp_i[port].data;
      end
      if (land0_valid_q[port]) begin
        land1_buf_q[port]       <= land0_buf_q[port];
        land1_row_q[port]       <= land0_row_q[port];
        land1_exp_q[port]       <= beat_max_exp(land_beat[port]);
        land1_nonfinite_q[port] <= land_nonfinite[port];
        land1_resp_q[port]      <= land0_resp_q[port];
      end
    end
  end

  // ===========================================================================
  // Query store and row bounds
  // ===========================================================================

  qrow_t [BUFS-1:0][EW_ROWS-1:0]      store_q;
  logic [BUFS-1:0][EW_ROWS-1:0][7:0]  exp_q;
  logic [BUFS-1:0][EW_ROWS-1:0]       nonfinite_q;

  // Store words by port half, then beat of the burst. The hold select is
  // registered beside the write select rather than inverted from it, so that
  // each store bit maps to one AND-OR cell. ASAP7 has no mux cell, and a hold
  // inverted after the register costs a second cell on every bit.
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BUFS; b++) begin
      for (int row = 0; row < EW_ROWS; row++) begin
        for (int port = 0; port < PORTS; port++) begin
          for (int slot = 0; slot < BURST_LEN; slot++) begin
            store_q[b][row][port][slot] <= ({EW_DATA_W{land0_write_q[port][b][row][slot]}}
                                            & land_beat[port])
                                         | ({EW_DATA_W{land0_keep_q[port][b][row][slot]}}
                                            & store_q[b][row][port][slot]);
          end
        end
      end
    end
  end

  // Bounds restart at allocation. Both ports can land in one row in a cycle.
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BUFS; b++) begin
      for (int row = 0; row < EW_ROWS; row++) begin
        logic [7:0] bound;
        logic       nonfinite;
        bound     = exp_q[b][row];
        nonfinite = nonfinite_q[b][row];
        for (int port = 0; port < PORTS; port++) begin
          if (land1_valid_q[port] && (land1_buf_q[port] == 1'(b))
              && (land1_row_q[port] == ROW_W'(row))) begin
            if (land1_exp_q[port] > bound) bound = land1_exp_q[port];
            nonfinite = nonfinite | land1_nonfinite_q[port];
          end
        end
        if (accept && (alloc_ptr_q == 1'(b))) begin
          exp_q[b][row]       <= '0;
          nonfinite_q[b][row] <= 1'b0;
        end else begin
          exp_q[b][row]       <= bound;
          nonfinite_q[b][row] <= nonfinite;
        end
      end
    end
  end

  // ===========================================================================
  // Buffer state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {BUFS{BUF_FREE}};
      setup_done_q <= '0;
      count_q      <= '0;
      err_q        <= {BUFS{EW_ST_OK}};
      err_detail_q <= '0;
      alloc_ptr_q  <= 1'b0;
      cur_ptr_q    <= 1'b0;
    end else begin
      for (int b = 0; b < BUFS; b++) begin
        logic [COUNT_W-1:0] landed;
        landed = '0;
        for (int port = 0; port < PORTS; port++) begin
          if (land1_valid_q[port] && (land1_buf_q[port] == 1'(b))) begin
            landed = landed + 1'b1;
            if ((land1_resp_q[port] != EW_RESP_OKAY) && (err_q[b] == EW_ST_OK)) begin
              err_q[b]        <= EW_ST_RDERR;
              err_detail_q[b] <= 32'(land1_resp_q[port]);
            end
          end
        end

        if (accept && (alloc_ptr_q == 1'(b))) begin
          state_q[b]      <= BUF_LOAD;
          setup_done_q[b] <= 1'b0;
          count_q[b]      <= '0;
          err_q[b]        <= EW_ST_OK;
          err_detail_q[b] <= '0;
        end else begin
          count_q[b] <= count_q[b] + landed;
          if (setup_busy_q && (setup_buf_q == 1'(b))
              && (setup_row_q == ROW_W'(EW_ROWS - 1))) begin
            setup_done_q[b] <= 1'b1;
          end
          if ((state_q[b] == BUF_LOAD) && setup_done_q[b] && (count_q[b] == total_q[b])) begin
            state_q[b] <= BUF_READY;
          end
          if (q_release_i && (cur_ptr_q == 1'(b))) begin
            state_q[b] <= BUF_FREE;
          end
        end
      end

      if (accept) begin
        alloc_ptr_q <= !alloc_ptr_q;
      end
      if (q_release_i) begin
        cur_ptr_q <= !cur_ptr_q;
      end
    end
  end

  // ===========================================================================
  // Abort
  // ===========================================================================

  // A failed query beat stops its command as a failed page burst does, so no
  // later pass of it is read or written. A pass after the cut of a suspended
  // task is read again after the resume and reports its error then, so a
  // buffer that a cut has reached aborts nothing.
  logic [(1<<EW_CMD_W)-1:0]                abort_q;
  logic [(1<<EW_CMD_W)-1:0][EW_PASS_W-1:0] abort_pass_q;
  logic [(1<<EW_CMD_W)-1:0][1:0]           abort_resp_q;
  logic [BUFS-1:0]                         cut_off_q;
  logic [BUFS-1:0]                         cut_off;
  logic                                    fail0;

  logic unused_cut;
  assign unused_cut = ^{cut_i.kept, cut_i.part, cut_i.lpage, cut_i.part_last, cut_i.pass_last,
                        cut_i.cmd_last};

  always_comb begin
    for (int b = 0; b < BUFS; b++) begin
      cut_off[b] = cut_off_q[b] || (cut_i.valid && (cut_i.cmd == cmd_q[b])
                                    && (cut_i.none || (pass_q[b] > cut_i.pass)));
    end
  end

  assign fail0 = land0_valid_q[0] && (land0_resp_q[0] != EW_RESP_OKAY) && !cut_off[land0_buf_q[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q      <= '0;
      abort_pass_q <= '0;
      abort_resp_q <= '0;
      cut_off_q    <= '0;
    end else begin
      abort_q <= '0;

      // Both ports can fail one command in a cycle. The earlier pass is named,
      // and within a pass port 1's code, as the pass's own detail takes it.
      for (int port = 0; port < PORTS; port++) begin
        if (land0_valid_q[port] && (land0_resp_q[port] != EW_RESP_OKAY)
            && !cut_off[land0_buf_q[port]]) begin
          abort_q[cmd_q[land0_buf_q[port]]] <= 1'b1;
          if ((port == 0) || !fail0 || (cmd_q[land0_buf_q[1]] != cmd_q[land0_buf_q[0]])
              || (pass_q[land0_buf_q[1]] <= pass_q[land0_buf_q[0]])) begin
            abort_pass_q[cmd_q[land0_buf_q[port]]] <= pass_q[land0_buf_q[port]];
            abort_resp_q[cmd_q[land0_buf_q[port]]] <= land0_resp_q[port];
          end
        end
      end
      for (int b = 0; b < BUFS; b++) begin
        cut_off_q[b] <= cut_off[b] && !(accept && (alloc_ptr_q == 1'(b)));
      end
    end
  end

  assign abort_o      = abort_q;
  assign abort_pass_o = abort_pass_q;
  assign abort_resp_o = abort_resp_q;

  // ===========================================================================
  // Current buffer reads
  // ===========================================================================

  assign q_valid_o = (state_q[cur_ptr_q] == BUF_READY);

  always_comb begin
    q_info_o            = '0;
    q_info_o.cmd        = cmd_q[cur_ptr_q];
    q_info_o.pass       = pass_q[cur_ptr_q];
    q_info_o.rows       = rows_q[cur_ptr_q];
    q_info_o.err        = err_q[cur_ptr_q];
    q_info_o.err_detail = err_detail_q[cur_ptr_q];
    q_info_o.scale_c    = scale_q[cur_ptr_q];
  end

  // A chunk is two beats of one burst, so it lies in one port half. Rows
  // beyond the pass read as zero.
  always_comb begin
    for (int row = 0; row < EW_ROWS; row++) begin
      logic                            live;
      logic [1:0]                      dcode;
      logic                            half;
      logic                            pair;
      logic [BUFS-1:0][PORTS-1:0][1:0] pick;

      live  = (4'(row) < rows_q[cur_ptr_q]);
      dcode = dcode_q[cur_ptr_q];
      half  = (dcode == 2'd2) ? q_chunk_sel_i[1] : (dcode == 2'd1) ? 1'(row) : 1'(row >> 1);
      half  = half ^ first_port_q[cur_ptr_q];
      pair  = (dcode == 2'd0) ? 1'(row) : q_chunk_sel_i[0];

      pick                        = '0;
      pick[cur_ptr_q][half][pair] = live;

      q_chunk_o[row] = '0;
      for (int b = 0; b < BUFS; b++) begin
        for (int port = 0; port < PORTS; port++) begin
          for (int k = 0; k < 2; k++) begin
            q_chunk_o[row] = q_chunk_o[row]
                           | ({EW_LANES * 16{pick[b][port][k]}}
                              & {store_q[b][row][port][2*k+1], store_q[b][row][port][2*k]});
          end
        end
      end

      q_exp_o[row]       = live ? exp_q[cur_ptr_q][row] : '0;
      q_nonfinite_o[row] = live && nonfinite_q[cur_ptr_q][row];
    end
  end

  ew_query_mask u_mask (
    .clk_i        (clk_i),
    .lpage_i      (mask_lpage_i),
    .len_i        (len_q[cur_ptr_q]),
    .new_page_i   (new_page_q[cur_ptr_q]),
    .new_next_i   (new_next_q[cur_ptr_q]),
    .rows_i       (rows_q[cur_ptr_q]),
    .window_lo_i  (window_lo_q[cur_ptr_q]),
    .new_first_i  (new_first_q[cur_ptr_q]),
    .new_second_i (new_second_q[cur_ptr_q]),
    .mask_o       (mask_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_reset_quiet : assert property (@(posedge clk_i)
    !run_q |-> (!pass_ready_o && !rd_req_valid_o && !q_valid_o));

  a_pass_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pass_valid_i && !pass_ready_o) |=> (pass_valid_i && $stable(pass_i)));

  a_req_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_req_valid_o && !rd_req_ready_i) |=> (rd_req_valid_o && $stable(rd_req_o)));

  a_release_current : assert property (@(posedge clk_i) disable iff (!rst_ni)
    q_release_i |-> q_valid_o);

  a_pass_shape : assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> ((pass_i.rows != 4'd0) && (pass_i.rows <= 4'(EW_ROWS)) && (pass_i.dcode != 2'd3)
                && (pass_i.groups != 4'd0) && (pass_i.tokens != 4'd0)
                && (pass_i.q_addr[7:0] == 8'd0)));

  for (genvar port = 0; port < PORTS; port++) begin : g_land_check
    a_tag_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i[port] |-> (rd_rsp_i[port].tag[EW_TAG_W-1:BURST_W+1] == '0));

    a_land_loading : assert property (@(posedge clk_i) disable iff (!rst_ni)
      land1_valid_q[port] |-> ((state_q[land1_buf_q[port]] == BUF_LOAD)
                               && (count_q[land1_buf_q[port]] < total_q[land1_buf_q[port]])));

    a_last_beat : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i[port] |-> (rd_rsp_i[port].last
        == ((({rd_rsp_i[port].tag[BURST_W-1:0], rd_rsp_i[port].beat}) + 1'b1)
            == total_q[rd_rsp_i[port].tag[BURST_W]]
            || rd_rsp_i[port].beat == 2'd3)));
  end

  a_keep_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    land0_keep_q == ~land0_write_q);

  for (genvar port = 0; port < PORTS; port++) begin : g_half_check
    a_port_half : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i[port]
      |-> ((rd_rsp_i[port].tag[0] ^ first_port_q[rd_rsp_i[port].tag[BURST_W]]) == 1'(port)));
  end

  a_count_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q[0] <= total_q[0] || state_q[0] == BUF_FREE)
    && (count_q[1] <= total_q[1] || state_q[1] == BUF_FREE));
`endif

endmodule
