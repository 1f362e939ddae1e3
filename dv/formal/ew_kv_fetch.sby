[tasks]
bmc
cover
hoist
hoist_cover
cut
cut_prove
cut_cover

[options]
bmc: mode bmc
bmc: depth 16
hoist: mode bmc
hoist: depth 16
cover: mode cover
cover: depth 24
hoist_cover: mode cover
hoist_cover: depth 24
cut: mode bmc
cut: depth 10
cut_prove: mode prove
cut_prove: depth 3
cut_cover: mode cover
cut_cover: depth 24
timeout 1800

[engines]
bmc: smtbmc boolector
cover: smtbmc boolector
hoist: smtbmc boolector
hoist_cover: smtbmc boolector
cut_cover: smtbmc boolector
cut: abc bmc3
cut_prove: smtbmc bitwuzla

[script]
bmc: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_fetch_fv.sv --top ew_kv_fetch_fv
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_fetch_fv.sv --top ew_kv_fetch_fv
hoist: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_fetch_fv.sv --top ew_kv_fetch_fv -G HOIST=1
hoist_cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_fetch_fv.sv --top ew_kv_fetch_fv -G HOIST=1
cut: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_fetch_fv.sv --top ew_kv_fetch_fv -G CUT=1
cut_prove: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_fetch_fv.sv --top ew_kv_fetch_fv -G CUT=1
cut_cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_rd_arb.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_kv_fetch.sv ew_kv_fetch_fv.sv --top ew_kv_fetch_fv -G CUT=1
prep -top ew_kv_fetch_fv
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
dv/formal/ew_kv_fetch_fv.sv
