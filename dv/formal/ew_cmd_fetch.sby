[tasks]
prove
slots4
cover

[options]
prove: mode prove
slots4: mode prove
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: abc pdr
slots4: abc pdr
cover: smtbmc boolector

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_cmd_fetch.sv ew_cmd_fetch_fv.sv --top ew_cmd_fetch_fv
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_cmd_fetch.sv ew_cmd_fetch_fv.sv --top ew_cmd_fetch_fv
slots4: read_slang -D FORMAL -D SYNTHESIS -D FV_CFG=EW_CFG_DEFAULT ew_pkg.sv ew_cmd_fetch.sv ew_cmd_fetch_fv.sv --top ew_cmd_fetch_fv
prep -top ew_cmd_fetch_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_cmd_fetch.sv
dv/formal/ew_cmd_fetch_fv.sv
