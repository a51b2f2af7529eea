dv/formal/pyr_sched_window_proof_chk.sv
