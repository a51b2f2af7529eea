dv/bfm/tb_bfm_loopback.sv
