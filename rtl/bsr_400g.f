+incdir+rtl
+define+BSR_BUILD_400G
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
