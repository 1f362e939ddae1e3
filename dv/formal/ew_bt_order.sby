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
read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_bt_walker.sv ew_bt_order_fv.sv --top ew_bt_order_fv
prep -top ew_bt_order_fv

[files]
rtl/ew_pkg.sv
rtl/ew_bt_walker.sv
dv/formal/ew_bt_order_fv.sv
