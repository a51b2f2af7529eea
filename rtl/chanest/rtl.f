rtl/chanest/pyr_chanest_pkg.sv
rtl/chanest/pyr_chanest_lane.sv
rtl/chanest/pyr_chanest_seq.sv
rtl/chanest/pyr_chanest_sum.sv
rtl/chanest/pyr_chanest_search.sv
rtl/chanest/pyr_chanest_cov.sv
rtl/chanest/pyr_chanest_post.sv
rtl/chanest/pyr_chanest_presence.sv
rtl/chanest/pyr_chanest_fetch.sv
rtl/chanest/pyr_chanest.sv
