dv/tb/bsr_tb_pkg.sv
dv/tb/bsr_tb_axi_mem.sv
dv/tb/bsr_tb_mac.sv
dv/tb/bsr_tb_link.sv
dv/tb/bsr_tb_pcap.sv
dv/tb/bsr_tb_axil_master.sv
dv/checkers/bsr_axi_checker.sv
dv/checkers/bsr_axil_checker.sv
dv/checkers/bsr_axis_checker.sv
