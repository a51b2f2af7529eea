rtl/scheduler/pyr_sched_pkg.sv
rtl/scheduler/pyr_sched_config.sv
rtl/scheduler/pyr_sched_frame.sv
rtl/scheduler/pyr_sched_window.sv
rtl/scheduler/pyr_sched_data.sv
rtl/scheduler/pyr_sched_agc.sv
rtl/scheduler/pyr_sched_dispatch.sv
rtl/scheduler/pyr_burst_memory.sv
rtl/scheduler/pyr_scheduler.sv
