+incdir+dv/top
dv/tb/bsr_tb_pkg.sv
dv/tb/bsr_tb_axi_mem.sv
dv/tb/bsr_tb_mac.sv
dv/tb/bsr_tb_link.sv
dv/tb/bsr_tb_axil_master.sv
dv/top/bsr_rc_model_pkg.sv
dv/top/bsr_host.sv
dv/top/bsr_top_node.sv
dv/top/bsr_top_bind.sv
dv/top/bsr_resp_bind.sv
dv/top/bsr_ord_bind.sv
dv/top/tb_top_b2b.sv
dv/top/tb_top_peer.sv
