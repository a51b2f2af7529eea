rtl/dma/pyr_dma.sv
