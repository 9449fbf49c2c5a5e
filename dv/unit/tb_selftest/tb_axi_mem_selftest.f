-f dv/tb/tb.f
dv/unit/tb_selftest/tb_axi_mem_selftest.sv
