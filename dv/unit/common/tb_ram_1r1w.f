dv/unit/common/tb_ram_1r1w.sv
