dv/unit/common/tb_rst_sync.sv
