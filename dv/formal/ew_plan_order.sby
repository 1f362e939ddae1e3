[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_plan_order_fv.sv --top ew_plan_order_fv
prep -top ew_plan_order_fv

[files]
rtl/ew_pkg.sv
rtl/ew_kv_fetch_pkg.sv
rtl/ew_skid.sv
rtl/ew_fifo.sv
rtl/ew_kv_fetch_plan.sv
dv/formal/ew_plan_order_fv.sv
