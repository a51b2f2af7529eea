rtl/combiner/pyr_comb_rls_chk.sv
rtl/combiner/pyr_comb_ref_chk.sv
rtl/combiner/pyr_combiner_chk.sv
