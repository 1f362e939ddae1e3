[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_cmd_cpl.sv ew_cmd_cpl_fv.sv --top ew_cmd_cpl_fv
prep -top ew_cmd_cpl_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_cmd_cpl.sv
dv/formal/ew_cmd_cpl_fv.sv
