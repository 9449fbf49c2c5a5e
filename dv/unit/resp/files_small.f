+define+BSR_TB_POOL_SIZE=32
+incdir+dv/unit/resp
dv/unit/resp/resp_ref.sv
dv/unit/resp/tb_bsr_resp.sv
