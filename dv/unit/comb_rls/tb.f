dv/unit/comb_rls/tb_comb_rls.sv
