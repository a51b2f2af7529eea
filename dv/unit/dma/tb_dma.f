dv/unit/dma/tb_dma.sv
