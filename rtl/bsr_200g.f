+incdir+rtl
rtl/lib/bsr_arb_rr.v
rtl/lib/bsr_fifo.v
rtl/lib/bsr_fifo_ram.v
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_ram_1r1w_macro.v
rtl/lib/bsr_ram_1r1w_tile.v
rtl/lib/bsr_ram_sp.v
rtl/lib/bsr_ram_sp_macro.v
rtl/lib/bsr_ram_sp_tile.v
rtl/lib/bsr_skid.v
rtl/bsr_dma_rd.v
rtl/bsr_dma_wr.v
rtl/bsr_dma_wdata.v
rtl/bsr_dma_wdone.v
rtl/bsr_dma.v
rtl/bsr_csr_msix.v
rtl/bsr_csr_stats.v
rtl/bsr_csr_out.v
rtl/bsr_csr.v
