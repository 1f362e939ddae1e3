[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 17
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_sched.sv ew_sched_fv.sv --top ew_sched_fv
prep -top ew_sched_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_sched.sv
dv/formal/ew_sched_fv.sv
