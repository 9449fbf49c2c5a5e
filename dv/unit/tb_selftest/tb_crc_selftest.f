-f dv/tb/tb.f
dv/unit/tb_selftest/tb_crc_selftest.sv
