dv/bfm/pyr_ant_source_bfm.sv
dv/bfm/pyr_axil_master_bfm.sv
dv/bfm/pyr_axi_mem_bfm.sv
dv/top/top_check_pkg.sv
dv/top/tb_mon4.sv
