// Protocol checkers on every engine

`include "bsr_defs.vh"

bind bsr_top bsr_axi_checker #(.DATA_W(`BSR_DATA_W)) u_axi_check (.*);
bind bsr_top bsr_axil_checker u_axil_check (.*);
bind bsr_top bsr_cqe_order_chk #(.DATA_W(`BSR_DATA_W)) u_cqe_order (.*);
bind bsr_top bsr_reset_port_checker #(.DATA_W(`BSR_DATA_W)) u_reset_check (.*);
