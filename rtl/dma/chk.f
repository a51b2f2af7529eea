rtl/dma/pyr_dma_chk.sv
