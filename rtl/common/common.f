rtl/common/pyr_pkg.sv
rtl/common/pyr_rst_sync.sv
rtl/common/pyr_ram_1p.sv
rtl/common/pyr_ram_1r1w.sv
rtl/common/pyr_fifo.sv
rtl/common/pyr_skid.sv
rtl/common/pyr_div_seq.sv
rtl/common/pyr_cmult.sv
rtl/common/pyr_rsqrt.sv
rtl/common/pyr_log2db.sv
rtl/common/pyr_cordic_vec.sv
