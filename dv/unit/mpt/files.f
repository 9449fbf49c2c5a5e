+incdir+dv/unit/mpt
dv/unit/mpt/tb_bsr_mpt.sv
