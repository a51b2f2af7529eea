dv/unit/prefilter/tb_dfe_solver.sv
