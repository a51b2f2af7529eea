rtl/dma/pyr_dma_chk.sv
rtl/dma/pyr_dma_ring_chk.sv
