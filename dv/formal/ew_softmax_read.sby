[tasks]
record
cover

[options]
record: mode prove
cover: mode cover
cover: depth 40
timeout 600

[engines]
record: abc pdr
cover: smtbmc yices

[script]
record: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_softmax_pkg.sv ew_softmax_exp2.sv ew_fp8_vscale.sv ew_softmax_read.sv ew_softmax_read_fv.sv --top ew_softmax_read_fv
cover: read_slang -D FORMAL -D SYNTHESIS -D COVER ew_pkg.sv ew_softmax_pkg.sv ew_softmax_exp2.sv ew_fp8_vscale.sv ew_softmax_read.sv ew_softmax_read_fv.sv --top ew_softmax_read_fv
prep -top ew_softmax_read_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_softmax_pkg.sv
dv/formal/abstract/ew_softmax_exp2.sv
dv/formal/abstract/ew_fp8_vscale.sv
rtl/ew_softmax_read.sv
dv/formal/ew_softmax_read_fv.sv
