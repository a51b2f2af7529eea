dv/unit/common/tb_rsqrt.sv
