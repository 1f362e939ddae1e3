# =============================================================================
# units.mk
# Synthesis units and the timing models each level uses
# =============================================================================

# Leaves are timed alone and give the models the levels above use
LEAF_UNITS     := ew_out_mac ew_out_bank ew_score_row ew_score_scale \
                  ew_softmax_exp2 ew_softmax_sum ew_fp8_vscale \
                  ew_merge_lane ew_merge_prep \
                  ew_cmd_proc ew_sched ew_bt_walker ew_kv_fetch ew_kv_stage \
                  ew_susp_store ew_write_path ew_append ew_stats
# Parts of larger leaves and the score conversion's wrapper are timed only
TIMED_UNITS    := ew_fp8_scale ew_csr ew_score_convert_syn
PARENT_UNITS   := ew_score_array ew_out_array ew_softmax ew_merge_fin ew_query_load
TOP_UNITS      := ew_top

# Replicated cells, and the units of the top, as timing models
MODELS_ew_score_array := ew_score_row ew_score_scale
MODELS_ew_out_array   := ew_out_bank ew_out_mac
MODELS_ew_softmax     := ew_softmax_exp2 ew_softmax_sum ew_fp8_vscale
MODELS_ew_merge_fin   := ew_merge_lane ew_merge_prep
MODELS_ew_query_load  :=
MODELS_ew_top         := ew_cmd_proc ew_sched ew_bt_walker ew_kv_fetch ew_kv_stage \
                         ew_query_load ew_score_array ew_softmax ew_out_array \
                         ew_merge_fin ew_susp_store ew_write_path ew_append ew_stats
