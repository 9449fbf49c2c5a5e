[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top bsr_mpt_check_formal -I . bsr_mpt_check.v bsr_mpt_check_formal.sv
prep -top bsr_mpt_check_formal

[files]
rtl/bsr_defs.vh
rtl/bsr_mpt_check.v
formal/mpt_check/bsr_mpt_check_formal.sv
