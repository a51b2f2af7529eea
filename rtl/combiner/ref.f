rtl/combiner/pyr_comb_ref_pkg.sv
rtl/combiner/pyr_comb_ref_lane.sv
rtl/combiner/pyr_comb_ref_seq.sv
rtl/combiner/pyr_comb_ref.sv
