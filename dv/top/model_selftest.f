dv/tb/bsr_tb_pkg.sv
dv/top/bsr_rc_model_pkg.sv
dv/top/tb_rc_model_selftest.sv
