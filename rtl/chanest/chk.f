rtl/chanest/pyr_chanest_chk.sv
rtl/chanest/pyr_chanest_presence_chk.sv
