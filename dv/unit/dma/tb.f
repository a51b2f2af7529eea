dv/unit/dma/tb_dma_smoke.sv
