[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: smtbmc boolector
cover: smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv fakeregfile_32x46.sv fakeregfile_64x64.sv ew_rf_1r1w.sv ew_append_quant.sv ew_append_beat.sv ew_append.sv ew_append_fv.sv --top ew_append_fv
prep -top ew_append_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_fifo.sv
dv/sim/fakeregfile_32x46.sv
dv/sim/fakeregfile_64x64.sv
rtl/ew_rf_1r1w.sv
rtl/ew_append_quant.sv
rtl/ew_append_beat.sv
rtl/ew_append.sv
dv/formal/ew_append_fv.sv
