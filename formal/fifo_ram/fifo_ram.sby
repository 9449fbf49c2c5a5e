[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_fifo_ram_formal bsr_ram_1r1w.v bsr_fifo_ram.v bsr_fifo_tags.sv bsr_fifo_ram_formal.sv
prep -top bsr_fifo_ram_formal

[files]
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_fifo_ram.v
formal/common/bsr_fifo_tags.sv
formal/fifo_ram/bsr_fifo_ram_formal.sv
