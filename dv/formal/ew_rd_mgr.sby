[tasks]
port0 prove
port1 prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16
timeout 1800

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
port0: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_rd_mgr_fv.sv --top ew_rd_mgr_fv -G PORT=0
port1: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_rd_mgr_fv.sv --top ew_rd_mgr_fv -G PORT=1
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_rd_tracker.sv ew_rd_mgr.sv ew_rd_mgr_fv.sv --top ew_rd_mgr_fv -G PORT=0
prep -top ew_rd_mgr_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_kv_fetch_pkg.sv
rtl/ew_rd_tracker.sv
rtl/ew_rd_mgr.sv
dv/formal/ew_rd_mgr_fv.sv
