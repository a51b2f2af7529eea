-f rtl/combiner/rls.f
-f rtl/combiner/ref.f
rtl/combiner/pyr_comb_stage_pkg.sv
rtl/combiner/pyr_comb_dot.sv
rtl/combiner/pyr_comb_slicer.sv
rtl/combiner/pyr_comb_scale.sv
rtl/combiner/pyr_comb_resid.sv
rtl/combiner/pyr_comb_power.sv
rtl/combiner/pyr_comb_recomb.sv
rtl/combiner/pyr_comb_seq.sv
rtl/combiner/pyr_combiner.sv
