+incdir+dv/unit/req_comp
dv/unit/req_comp/req_comp_model_pkg.sv
dv/unit/req_comp/tb_bsr_req_comp.sv
