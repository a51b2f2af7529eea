rtl/scheduler/pyr_scheduler_chk.sv
rtl/scheduler/pyr_burst_memory_chk.sv
rtl/scheduler/pyr_sched_frame_chk.sv
rtl/scheduler/pyr_sched_window_chk.sv
rtl/scheduler/pyr_sched_dispatch_chk.sv
