`verilator_config

// Fill counts of the DMA FIFOs that nothing reads, and the sequencer's pop
// outputs, which feed assertions only.
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/sd_dma.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/sd_dma_axi.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/sd_dma_seq.sv"

// The staged item and word carry fields that only other units or the other
// half of the word use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/sd_dma_pack.sv" -match "*i_rd_word*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/sd_dma_pack.sv" -match "*s3_item_r*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/sd_dma_pack.sv" -match "*word_hi*"

// Each header conversion leaves out the fields that the next unit does not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/sd_pkg.sv" -match "*'hdr'*"

// Queue slots are indexed by the low two bits of the sequence number.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/sd_dma_seq.sv" -match "*'seq'*"

// Shared constants that only the testbenches use.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sd_pkg.sv" -match "*SEG_LEN*"
