+incdir+dv/unit/cq
dv/unit/cq/tb_bsr_cq.sv
