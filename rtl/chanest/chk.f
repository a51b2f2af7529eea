rtl/chanest/pyr_chanest_chk.sv
