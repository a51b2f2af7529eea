dv/unit/scheduler/tb_sched_chain.sv
dv/unit/scheduler/tb_sched_chain_mon4.sv
