dv/unit/req_tx/tb_bsr_req_tx.sv
