-f dv/tb/tb.f
dv/unit/tb_selftest/tb_axil_selftest.sv
