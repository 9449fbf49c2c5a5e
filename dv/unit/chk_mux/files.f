dv/unit/chk_mux/tb_bsr_chk_mux.sv
