[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 4
bound: mode prove
bound: depth 4
cover: mode cover
cover: depth 14
timeout 900

[engines]
prove: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc boolector

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_hoist_fv.sv --top ew_kv_hoist_fv
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_hoist_fv.sv --top ew_kv_hoist_fv
bound: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_hoist_fv.sv --top ew_kv_hoist_fv -G ORDER=0
prep -top ew_kv_hoist_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_kv_fetch_pkg.sv
rtl/ew_skid.sv
rtl/ew_fifo.sv
rtl/ew_kv_fetch_plan.sv
rtl/ew_rd_arb.sv
rtl/ew_rd_tracker.sv
rtl/ew_rd_mgr.sv
rtl/ew_kv_fetch.sv
dv/formal/ew_kv_hoist_fv.sv
