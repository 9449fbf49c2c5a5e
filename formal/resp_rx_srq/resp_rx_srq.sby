[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top bsr_resp_rx_pipe -G SRQ_W=4 -G SRQ_WINDOW=1 -G ENTRY_W=4 -G POOL_SIZE=4 -G POOL_W=2 -G NUM_SLOTS=2 -G NUM_SRQ=1024 -I . bsr_ram_1r1w.v bsr_slice_fill.v bsr_slice_port.v bsr_resp_rx_pipe.v bsr_resp_rx_srq_formal.sv
prep -top bsr_resp_rx_pipe

[files]
rtl/bsr_defs.vh
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_slice_fill.v
rtl/lib/bsr_slice_port.v
rtl/bsr_resp_rx_pipe.v
formal/resp_rx_srq/bsr_resp_rx_srq_formal.sv
