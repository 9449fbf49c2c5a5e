[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_qpc_pins_formal -I . bsr_arb_rr.v bsr_qpc_pins.v bsr_qpc_pins_formal.sv
prep -top bsr_qpc_pins_formal

[files]
rtl/bsr_defs.vh
rtl/lib/bsr_arb_rr.v
rtl/bsr_qpc_pins.v
formal/qpc_pins/bsr_qpc_pins_formal.sv
