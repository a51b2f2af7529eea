rtl/resampler/pyr_resampler_chk.sv
