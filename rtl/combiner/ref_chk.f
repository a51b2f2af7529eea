rtl/combiner/pyr_comb_ref_chk.sv
