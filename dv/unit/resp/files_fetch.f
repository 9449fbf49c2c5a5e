+define+BSR_TB_FETCH_READS=16
+incdir+dv/unit/resp
dv/unit/resp/resp_ref.sv
dv/unit/resp/tb_bsr_resp.sv
