rtl/combiner/pyr_comb_pkg.sv
rtl/combiner/pyr_comb_rls_mul.sv
rtl/combiner/pyr_comb_rls_rsqrt.sv
rtl/combiner/pyr_comb_rls.sv
