[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top bsr_resp_rx_exec -I . bsr_resp_rx_item.v bsr_resp_rx_exec.v bsr_resp_rx_exec_formal.sv
prep -top bsr_resp_rx_exec

[files]
rtl/bsr_defs.vh
rtl/bsr_resp_rx_item.v
rtl/bsr_resp_rx_exec.v
formal/resp_rx_exec/bsr_resp_rx_exec_formal.sv
