dv/unit/prefilter/tb_prefilter.sv
