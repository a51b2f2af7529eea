dv/unit/comb_ref/tb_comb_ref.sv
