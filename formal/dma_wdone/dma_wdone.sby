[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang --top bsr_dma_wdone_formal -I . bsr_ram_1r1w.v bsr_dma_wdone.v bsr_dma_wdone_formal.sv
prep -top bsr_dma_wdone_formal
memory_map
opt -fast

[files]
rtl/bsr_defs.vh
rtl/lib/bsr_ram_1r1w.v
rtl/bsr_dma_wdone.v
formal/dma_wdone/bsr_dma_wdone_formal.sv
