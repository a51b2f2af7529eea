[tasks]
prove
index
cover

[options]
prove: mode prove
index: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
index: abc pdr
cover: smtbmc yices

[script]
prove: read_slang pyr_pkg.sv pyr_sched_pkg.sv pyr_sched_window.sv pyr_sched_window_formal.sv --top pyr_sched_window_formal
index: read_slang -D INDEX_RANGE pyr_pkg.sv pyr_sched_pkg.sv pyr_sched_window.sv pyr_sched_window_formal.sv --top pyr_sched_window_formal
cover: read_slang pyr_pkg.sv pyr_sched_pkg.sv pyr_sched_window.sv pyr_sched_window_formal.sv --top pyr_sched_window_formal
prep -top pyr_sched_window_formal

[files]
../../rtl/common/pyr_pkg.sv
../../rtl/scheduler/pyr_sched_pkg.sv
../../rtl/scheduler/pyr_sched_window.sv
pyr_sched_window_formal.sv
