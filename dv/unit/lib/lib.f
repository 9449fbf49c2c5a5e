dv/unit/lib/lib_test_end.sv
dv/unit/lib/lib_stream_harness.sv
dv/unit/lib/lib_ram_harness.sv
dv/unit/lib/lib_arb_harness.sv
dv/unit/lib/tb_bsr_fifo.sv
dv/unit/lib/tb_bsr_fifo_ram.sv
dv/unit/lib/tb_bsr_skid.sv
dv/unit/lib/tb_bsr_arb_rr.sv
dv/unit/lib/tb_bsr_ram_1r1w.sv
dv/unit/lib/tb_bsr_ram_sp.sv
dv/unit/lib/tb_bsr_fifo_packed.sv
