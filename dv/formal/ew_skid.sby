[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS ew_skid.sv ew_skid_fv.sv --top ew_skid_fv
prep -top ew_skid_fv

[files]
rtl/ew_skid.sv
dv/formal/ew_skid_fv.sv
