dv/unit/scheduler/tb_sched_chain.sv
