dv/unit/demapper/tb_demapper.sv
