dv/bfm/pyr_ant_source_bfm.sv
dv/bfm/pyr_axil_master_bfm.sv
dv/bfm/pyr_rec_sink_bfm.sv
dv/top/top_check_pkg.sv
dv/top/tb_mon1.sv
