dv/unit/resampler/tb_resampler.sv
