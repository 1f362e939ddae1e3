[tasks]
prove
slots4
cover

[options]
prove: mode prove
prove: depth 2
slots4: mode prove
slots4: depth 2
cover: mode cover
cover: depth 15
timeout 600

[engines]
prove: smtbmc bitwuzla
slots4: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv ew_csr.sv ew_cmd_fetch.sv ew_cmd_check.sv ew_cmd_cpl.sv ew_cmd_proc.sv ew_high_cmd_fv.sv --top ew_high_cmd_fv
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv ew_csr.sv ew_cmd_fetch.sv ew_cmd_check.sv ew_cmd_cpl.sv ew_cmd_proc.sv ew_high_cmd_fv.sv --top ew_high_cmd_fv
slots4: read_slang -D FORMAL -D SYNTHESIS -D FV_CFG=EW_CFG_DEFAULT ew_pkg.sv ew_fifo.sv ew_csr.sv ew_cmd_fetch.sv ew_cmd_check.sv ew_cmd_cpl.sv ew_cmd_proc.sv ew_high_cmd_fv.sv --top ew_high_cmd_fv
prep -top ew_high_cmd_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_fifo.sv
rtl/ew_csr.sv
rtl/ew_cmd_fetch.sv
rtl/ew_cmd_check.sv
rtl/ew_cmd_cpl.sv
rtl/ew_cmd_proc.sv
dv/formal/ew_high_cmd_fv.sv
