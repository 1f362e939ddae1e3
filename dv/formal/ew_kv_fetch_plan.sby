[tasks]
base
cut

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
base: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_kv_fetch_plan_fv.sv --top ew_kv_fetch_plan_fv
cut: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_kv_fetch_pkg.sv ew_skid.sv ew_fifo.sv ew_kv_fetch_plan.sv ew_kv_fetch_plan_fv.sv --top ew_kv_fetch_plan_fv -G CUT=1
prep -top ew_kv_fetch_plan_fv

[files]
rtl/ew_pkg.sv
rtl/ew_kv_fetch_pkg.sv
rtl/ew_skid.sv
rtl/ew_fifo.sv
rtl/ew_kv_fetch_plan.sv
dv/formal/ew_kv_fetch_plan_fv.sv
