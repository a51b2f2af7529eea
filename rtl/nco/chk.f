rtl/nco/pyr_loop_hold_chk.sv
rtl/nco/pyr_nco_chk.sv
