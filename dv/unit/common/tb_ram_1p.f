dv/unit/common/tb_ram_1p.sv
