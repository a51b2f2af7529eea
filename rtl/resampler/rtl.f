rtl/resampler/pyr_resamp_weights.sv
rtl/resampler/pyr_resamp_fir.sv
rtl/resampler/pyr_resampler.sv
