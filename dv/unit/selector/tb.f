dv/unit/selector/tb_selector.sv
dv/unit/selector/tb_selector_mon1.sv
dv/unit/selector/tb_selector_a4.sv
