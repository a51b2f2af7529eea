rtl/combiner/pyr_comb_rls_chk.sv
