dv/unit/common/tb_div_seq.sv
