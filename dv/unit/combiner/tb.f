dv/unit/combiner/comb_tb_pkg.sv
dv/unit/combiner/comb_load_bfm.sv
dv/unit/combiner/comb_pre_sink.sv
dv/unit/combiner/tb_combiner.sv
