dv/unit/chanest/tb_chanest.sv
dv/unit/chanest/tb_chanest_mon4.sv
dv/unit/chanest/tb_chanest_mon1.sv
