[tasks]
fill
first
save
room
cover

[options]
fill: mode prove
fill: depth 2
first: mode prove
save: mode prove
save: depth 2
room: mode bmc
room: depth 50
cover: mode cover
cover: depth 40
timeout 600

[engines]
fill: smtbmc bitwuzla
first: abc pdr
save: smtbmc bitwuzla
room: smtbmc yices
cover: smtbmc yices

[script]
fill: read_slang -D FORMAL -D SYNTHESIS -D FILL ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
first: read_slang -D FORMAL -D SYNTHESIS -D FIRST ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
save: read_slang -D FORMAL -D SYNTHESIS -D SAVE ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
room: read_slang -D FORMAL -D SYNTHESIS -D SAVE -D ROOM ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
prep -top ew_softmax_row_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_fifo.sv
rtl/ew_softmax_pkg.sv
dv/formal/abstract/ew_softmax_sum.sv
rtl/ew_softmax_row.sv
dv/formal/ew_softmax_row_fv.sv
