dv/unit/dma/dma_axi_mem.sv
dv/unit/dma/tb_bsr_dma.sv
