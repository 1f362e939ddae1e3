[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv ew_skid.sv ew_write_path.sv ew_write_path_fv.sv --top ew_write_path_fv
prep -top ew_write_path_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_fifo.sv
rtl/ew_skid.sv
rtl/ew_write_path.sv
dv/formal/ew_write_path_fv.sv
