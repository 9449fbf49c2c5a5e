[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top bsr_qpc_park_formal -I . bsr_fifo_ram.v bsr_ram_1r1w.v bsr_arb_rr.v bsr_qpc_park.v bsr_qpc_park_formal.sv
prep -top bsr_qpc_park_formal
memory_map

[files]
rtl/bsr_defs.vh
rtl/lib/bsr_fifo_ram.v
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_arb_rr.v
rtl/bsr_qpc_park.v
formal/qpc_park/bsr_qpc_park_formal.sv
