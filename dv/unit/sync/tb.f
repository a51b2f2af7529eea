dv/unit/sync/tb_sync.sv
