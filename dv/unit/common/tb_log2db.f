dv/unit/common/tb_log2db.sv
