[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_fifo_packed_formal bsr_ram_1r1w.v bsr_fifo_packed.v bsr_fifo_tags.sv bsr_fifo_packed_formal.sv
prep -top bsr_fifo_packed_formal

[files]
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_fifo_packed.v
formal/common/bsr_fifo_tags.sv
formal/fifo_packed/bsr_fifo_packed_formal.sv
