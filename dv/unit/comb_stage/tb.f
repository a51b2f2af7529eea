dv/unit/comb_stage/tb_comb_stage.sv
