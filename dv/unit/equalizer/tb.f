dv/unit/equalizer/tb_equalizer.sv
