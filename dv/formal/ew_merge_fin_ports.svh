// =============================================================================
// ew_merge_fin_ports.svh
// Merge and finalize connections shared by two formal wrappers
// =============================================================================

      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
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
      .wr_ready_i        (wr_ready_i),
      .wr_o              (wr),
      .susp_valid_o      (susp_valid),
      .susp_ready_i      (susp_ready_i),
      .susp_o            (susp),
      .susp_rowst_valid_o(susp_rowst_valid),
      .susp_rowst_ready_i(susp_rowst_ready_i),
      .susp_rowst_o      (susp_rowst),
      .susp_bank_m_o     (susp_bank_m),
      .susp_bank_l_o     (susp_bank_l),
      .susp_bank_seen_o  (susp_bank_seen)
