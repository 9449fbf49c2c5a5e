dv/unit/resp_rd/tb_resp_rd_smoke.sv
