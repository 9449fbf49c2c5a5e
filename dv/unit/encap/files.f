dv/tb/bsr_tb_pkg.sv
dv/unit/encap/tb_encap.sv
