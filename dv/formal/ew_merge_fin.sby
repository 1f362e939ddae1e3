[tasks]
prove
records
cover

[options]
prove: mode prove
records: mode prove
records: depth 3
cover: mode cover
cover: depth 27
timeout 900

[engines]
prove: abc pdr
records: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -D MERGE_FIN_PASSES=4 ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_merge_lane.sv ew_merge_fin.sv ew_merge_fin_fv.sv --top ew_merge_fin_fv
records: read_slang -D FORMAL -D SYNTHESIS -D MERGE_FIN_RECORDS ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_merge_lane.sv ew_merge_fin.sv ew_merge_fin_fv.sv --top ew_merge_fin_fv
cover: read_slang -D FORMAL -D SYNTHESIS -D MERGE_FIN_RECORDS ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_merge_lane.sv ew_merge_fin.sv ew_merge_fin_fv.sv --top ew_merge_fin_fv
prep -top ew_merge_fin_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_fifo.sv
dv/formal/abstract/ew_merge_prep.sv
dv/formal/abstract/ew_merge_lane.sv
rtl/ew_merge_fin.sv
dv/formal/ew_merge_fin_ports.svh
dv/formal/ew_merge_fin_fv.sv
