dv/unit/common/tb_cordic_vec.sv
