[tasks]
fill
first
save
kept
room
room_cover
cover

[options]
fill: mode prove
fill: depth 2
first: mode prove
save: mode prove
save: depth 2
kept: mode prove
kept: depth 2
room: mode bmc
room: depth 40
room_cover: mode cover
room_cover: depth 40
cover: mode cover
cover: depth 40
timeout 600

[engines]
fill: smtbmc bitwuzla
first: abc pdr
save: smtbmc bitwuzla
kept: smtbmc bitwuzla
room: smtbmc yices
room_cover: smtbmc yices
cover: smtbmc yices

[script]
fill: read_slang -D FORMAL -D SYNTHESIS -D FILL ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
first: read_slang -D FORMAL -D SYNTHESIS -D FIRST ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
save: read_slang -D FORMAL -D SYNTHESIS -D SAVE -D NO_HOLD ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
kept: read_slang -D FORMAL -D SYNTHESIS -D SAVE -D KEPT ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
room: read_slang -D FORMAL -D SYNTHESIS -D SAVE -D KEPT -D NO_HOLD -D ROOM ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
room_cover: read_slang -D FORMAL -D SYNTHESIS -D ROOM ew_pkg.sv ew_fifo.sv ew_softmax_pkg.sv ew_softmax_sum.sv ew_softmax_row.sv ew_softmax_row_fv.sv --top ew_softmax_row_fv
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
