[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_sched_fifo_formal bsr_ram_1r1w.v bsr_sched_fifo.v bsr_fifo_tags.sv bsr_sched_fifo_formal.sv
prep -top bsr_sched_fifo_formal

[files]
rtl/lib/bsr_ram_1r1w.v
rtl/bsr_sched_fifo.v
formal/common/bsr_fifo_tags.sv
formal/sched_fifo/bsr_sched_fifo_formal.sv
