dv/tb/bsr_tb_pkg.sv
dv/unit/parse/tb_parse.sv
