rtl/prefilter/pyr_dfe_mac_chk.sv
rtl/prefilter/pyr_dfe_lane_chk.sv
rtl/prefilter/pyr_dfe_solver_chk.sv
rtl/prefilter/pyr_pre_fir_chk.sv
rtl/prefilter/pyr_prefilter_chk.sv
