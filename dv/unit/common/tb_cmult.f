dv/unit/common/tb_cmult.sv
