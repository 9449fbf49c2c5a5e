[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_fifo_formal bsr_fifo.v bsr_fifo_tags.sv bsr_fifo_formal.sv
prep -top bsr_fifo_formal

[files]
rtl/lib/bsr_fifo.v
formal/common/bsr_fifo_tags.sv
formal/fifo/bsr_fifo_formal.sv
