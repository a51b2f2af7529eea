dv/unit/common/tb_skid.sv
