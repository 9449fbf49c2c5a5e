dv/unit/csr/tb_bsr_csr.sv
