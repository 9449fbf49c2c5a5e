+incdir+dv/unit/resp_rd_spec
dv/unit/resp_rd_spec/resp_rd_spec_pkg.sv
dv/unit/resp_rd_spec/tb_resp_rd_spec.sv
