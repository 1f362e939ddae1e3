[tasks]
prove
fin_ok
array
array_err
array_bound
array_cover
fin
fin_cover
fin_bmc
bound
cover
bmc

[options]
prove: mode prove
fin_ok: mode prove
array: mode prove
array_err: mode prove
array_bound: mode prove
fin: mode prove
fin_cover: mode cover
fin_cover: depth 30
fin_bmc: mode bmc
fin_bmc: depth 32
bound: mode prove
cover: mode cover
array_cover: mode cover
array_cover: depth 20
cover: depth 30
bmc: mode bmc
bmc: depth 30
timeout 900

[engines]
prove: abc pdr
fin_ok: abc pdr
array: abc pdr
array_err: abc pdr
array_bound: abc pdr
fin: abc pdr
fin_cover: smtbmc boolector
fin_bmc: smtbmc boolector
bound: abc pdr
cover: smtbmc boolector
array_cover: smtbmc boolector
bmc: smtbmc boolector

[script]
prove: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
fin_ok: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_FIN -D OUT_CPL_NOERR ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
fin: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_FIN ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
fin_cover: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_FIN ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
fin_bmc: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_FIN ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
array: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_ARRAY ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
array_bound: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_ARRAY -D OUT_CPL_BOUND ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
array_err: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_ARRAY -D OUT_CPL_ERR ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
array_cover: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_ARRAY ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
cover: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
bmc: read_slang -D FORMAL -D SYNTHESIS ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
bound: read_slang -D FORMAL -D SYNTHESIS -D OUT_CPL_BOUND ew_pkg.sv ew_fifo.sv ew_merge_prep.sv ew_out_mac.sv ew_out_bank.sv ew_merge_lane.sv ew_out_array.sv ew_merge_fin.sv ew_out_cpl_fv.sv --top ew_out_cpl_fv
prep -top ew_out_cpl_fv
memory_map
opt -fast

[files]
rtl/ew_pkg.sv
rtl/ew_fifo.sv
dv/formal/abstract/ew_merge_prep.sv
dv/formal/abstract/ew_out_mac.sv
dv/formal/abstract/ew_out_bank.sv
dv/formal/abstract/ew_merge_lane.sv
rtl/ew_out_array.sv
rtl/ew_merge_fin.sv
dv/formal/ew_merge_fin_ports.svh
dv/formal/ew_out_cpl_fv.sv
