rtl/dma/sd_dma.sv
