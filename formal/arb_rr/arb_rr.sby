[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_arb_rr_formal bsr_arb_rr.v bsr_arb_rr_formal.sv
prep -top bsr_arb_rr_formal

[files]
rtl/lib/bsr_arb_rr.v
formal/arb_rr/bsr_arb_rr_formal.sv
