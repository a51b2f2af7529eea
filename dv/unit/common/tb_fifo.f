dv/unit/common/tb_fifo.sv
