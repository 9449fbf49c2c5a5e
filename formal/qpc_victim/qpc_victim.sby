[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_qpc_victim_formal -I . bsr_arb_rr.v bsr_qpc_victim.v bsr_qpc_victim_formal.sv
prep -top bsr_qpc_victim_formal
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/bsr_defs.vh
rtl/lib/bsr_arb_rr.v
rtl/bsr_qpc_victim.v
formal/qpc_victim/bsr_qpc_victim_formal.sv
