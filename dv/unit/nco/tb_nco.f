dv/unit/nco/tb_nco.sv
