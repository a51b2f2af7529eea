rtl/common/pyr_rst_sync_chk.sv
rtl/common/pyr_ram_1p_chk.sv
rtl/common/pyr_ram_1r1w_chk.sv
rtl/common/pyr_fifo_chk.sv
rtl/common/pyr_skid_chk.sv
rtl/common/pyr_div_seq_chk.sv
rtl/common/pyr_cmult_chk.sv
rtl/common/pyr_rsqrt_chk.sv
rtl/common/pyr_log2db_chk.sv
rtl/common/pyr_cordic_vec_chk.sv
