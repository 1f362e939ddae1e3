[tasks]
depth2
depth3

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -D SYNTHESIS ew_fifo.sv ew_fifo_fv.sv --top ew_fifo_fv -G DEPTH=2
depth3: read_slang -D FORMAL -D SYNTHESIS ew_fifo.sv ew_fifo_fv.sv --top ew_fifo_fv -G DEPTH=3
prep -top ew_fifo_fv

[files]
rtl/ew_fifo.sv
dv/formal/ew_fifo_fv.sv
