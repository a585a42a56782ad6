[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top seq_harness sd_pkg.sv sd_dma_pkg.sv sd_ram_tp.sv sd_ram_model.sv sd_dma_fifo.sv sd_dma_seq.sv seq_harness.sv
prep -top seq_harness

[files]
../../rtl/pkg/sd_pkg.sv
../../rtl/dma/sd_dma_pkg.sv
../../rtl/common/sd_ram_tp.sv
../../rtl/common/sd_ram_model.sv
../../rtl/dma/sd_dma_fifo.sv
../../rtl/dma/sd_dma_seq.sv
seq_harness.sv
