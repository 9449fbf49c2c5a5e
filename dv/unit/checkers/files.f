dv/unit/checkers/tb_bsr_cqe_order_chk.sv
dv/unit/checkers/tb_bsr_csr_port_reset.sv
