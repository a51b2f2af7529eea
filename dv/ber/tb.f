dv/unit/combiner/comb_tb_pkg.sv
dv/unit/combiner/comb_load_bfm.sv
dv/ber/tb_ber.sv
