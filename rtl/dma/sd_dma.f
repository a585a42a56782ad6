rtl/dma/sd_dma_pkg.sv
rtl/dma/sd_dma_fifo.sv
rtl/dma/sd_dma_pack.sv
rtl/dma/sd_dma_seq.sv
rtl/dma/sd_dma_axi.sv
rtl/dma/sd_dma.sv
