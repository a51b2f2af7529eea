rtl/prefilter/pyr_pre_pkg.sv
rtl/prefilter/pyr_dfe_mac.sv
rtl/prefilter/pyr_dfe_seq.sv
rtl/prefilter/pyr_dfe_lane.sv
rtl/prefilter/pyr_dfe_solver.sv
rtl/prefilter/pyr_pre_fir.sv
rtl/prefilter/pyr_prefilter.sv
