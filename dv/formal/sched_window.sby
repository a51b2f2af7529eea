[tasks]
prove
index
cover
bmc

[options]
prove: mode prove
index: mode prove
index: depth 2
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc pdr
index: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices

[script]
prove: read_slang pyr_pkg.sv pyr_sched_pkg.sv pyr_sched_window.sv pyr_sched_window_formal.sv --top pyr_sched_window_formal
index: read_slang -D INDEX_RANGE pyr_pkg.sv pyr_sched_pkg.sv pyr_sched_window.sv pyr_sched_window_formal.sv --top pyr_sched_window_formal
bmc: read_slang -D INDEX_RANGE pyr_pkg.sv pyr_sched_pkg.sv pyr_sched_window.sv pyr_sched_window_formal.sv --top pyr_sched_window_formal
cover: read_slang pyr_pkg.sv pyr_sched_pkg.sv pyr_sched_window.sv pyr_sched_window_formal.sv --top pyr_sched_window_formal
prep -top pyr_sched_window_formal
# The prove task proves the region properties, so the index task may assume them.
index: chformal -assert2assume c:* c:*p_write_in_region c:*h_open_index_below_length %u %d
# The planted run searches for a trace from reset to a write past the region.
bmc: chformal -remove c:* c:*p_write_in_region %d

[files]
../../rtl/common/pyr_pkg.sv
../../rtl/scheduler/pyr_sched_pkg.sv
../../rtl/scheduler/pyr_sched_window.sv
pyr_sched_window_formal.sv
