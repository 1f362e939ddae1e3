[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv fakeram7_64x256.sv ew_sram_1p.sv ew_susp_store.sv ew_susp_store_fv.sv --top ew_susp_store_fv
prep -top ew_susp_store_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
dv/sim/fakeram7_64x256.sv
rtl/ew_sram_1p.sv
rtl/ew_susp_store.sv
dv/formal/ew_susp_store_fv.sv
