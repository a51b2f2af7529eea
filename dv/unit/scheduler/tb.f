dv/unit/scheduler/tb_scheduler.sv
dv/unit/scheduler/tb_scheduler_mon1.sv
