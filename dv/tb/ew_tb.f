-Idv/tb
dv/tb/ew_tb_pkg.sv
dv/tb/ew_tb_axi_if.sv
dv/tb/ew_tb_axil_if.sv
dv/tb/tb_top.sv
dv/tb/ew_tb_cover.sv
dv/tb/ew_tb_props.sv
