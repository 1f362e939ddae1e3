rtl/ew_pkg.sv
rtl/ew_kv_fetch_pkg.sv
rtl/ew_softmax_pkg.sv
rtl/ew_append_beat.sv
rtl/ew_append.sv
rtl/ew_append_quant.sv
rtl/ew_bt_walker.sv
rtl/ew_cmd_check.sv
rtl/ew_cmd_cpl.sv
rtl/ew_cmd_fetch.sv
rtl/ew_cmd_proc.sv
rtl/ew_csr.sv
rtl/ew_exp2_coarse_table.sv
rtl/ew_exp2_fine_table.sv
rtl/ew_fifo.sv
rtl/ew_fp8_scale.sv
rtl/ew_fp8_vscale.sv
rtl/ew_fp_add32.sv
rtl/ew_fp_rescale.sv
rtl/ew_kv_fetch.sv
rtl/ew_kv_fetch_plan.sv
rtl/ew_kv_stage.sv
rtl/ew_kv_stage_e4m3.sv
rtl/ew_kv_stage_kexp.sv
rtl/ew_kv_stage_side.sv
rtl/ew_log2_table.sv
rtl/ew_merge_fin.sv
rtl/ew_merge_lane.sv
rtl/ew_merge_prep.sv
rtl/ew_out_array.sv
rtl/ew_out_bank.sv
rtl/ew_out_mac.sv
rtl/ew_query_load.sv
rtl/ew_query_mask.sv
rtl/ew_rd_arb.sv
rtl/ew_rd_mgr.sv
rtl/ew_rd_tracker.sv
rtl/ew_recip_table.sv
rtl/ew_rf_1r1w.sv
rtl/ew_rst_sync.sv
rtl/ew_sched.sv
rtl/ew_score_array.sv
rtl/ew_score_convert.sv
rtl/ew_score_cs.sv
rtl/ew_score_row.sv
rtl/ew_score_scale.sv
rtl/ew_skid.sv
rtl/ew_softmax.sv
rtl/ew_softmax_exp2.sv
rtl/ew_softmax_read.sv
rtl/ew_softmax_row.sv
rtl/ew_softmax_sum.sv
rtl/ew_softmax_write.sv
rtl/ew_sram_1p.sv
rtl/ew_stats.sv
rtl/ew_susp_store.sv
rtl/ew_top.sv
rtl/ew_wacc_add.sv
rtl/ew_write_path.sv
