dv/unit/cc/cc_ref_pkg.sv
dv/unit/cc/tb_bsr_cc.sv
dv/unit/cc/tb_bsr_cc_pace.sv
