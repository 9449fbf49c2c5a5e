+incdir+rtl
+incdir+dv/unit/qpc
dv/unit/qpc/qpc_host_model.sv
dv/unit/qpc/tb_qpc.sv
