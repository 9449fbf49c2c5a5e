-f dv/tb/tb.f
dv/unit/tb_selftest/tb_link_selftest.sv
