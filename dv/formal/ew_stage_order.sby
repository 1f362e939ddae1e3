[tasks]
keys
values
cover

[options]
keys: mode prove
keys: depth 3
values: mode prove
values: depth 3
cover: mode cover
cover: depth 24
timeout 900

[engines]
keys: smtbmc bitwuzla
values: smtbmc bitwuzla
cover: smtbmc boolector

[script]
keys: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_sram_1p.sv fakeram7_64x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv ew_rf_1r1w.sv ew_kv_stage_e4m3.sv ew_kv_stage_kexp.sv ew_kv_stage_side.sv ew_stage_order_fv.sv --top ew_stage_order_fv
values: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_sram_1p.sv fakeram7_64x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv ew_rf_1r1w.sv ew_kv_stage_e4m3.sv ew_kv_stage_kexp.sv ew_kv_stage_side.sv ew_stage_order_fv.sv --top ew_stage_order_fv -G SIDE=1
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_sram_1p.sv fakeram7_64x256.sv fakeregfile_32x46.sv fakeregfile_64x64.sv ew_rf_1r1w.sv ew_kv_stage_e4m3.sv ew_kv_stage_kexp.sv ew_kv_stage_side.sv ew_stage_order_fv.sv --top ew_stage_order_fv
prep -top ew_stage_order_fv

[files]
rtl/ew_pkg.sv
rtl/ew_kv_fetch_pkg.sv
rtl/ew_sram_1p.sv
dv/sim/fakeram7_64x256.sv
dv/sim/fakeregfile_32x46.sv
dv/sim/fakeregfile_64x64.sv
rtl/ew_rf_1r1w.sv
rtl/ew_kv_stage_e4m3.sv
rtl/ew_kv_stage_kexp.sv
rtl/ew_kv_stage_side.sv
dv/formal/ew_stage_order_fv.sv
