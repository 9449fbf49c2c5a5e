[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bsr_cmd_merge_formal -I . bsr_cmd_merge.v bsr_cmd_merge_formal.sv
prep -top bsr_cmd_merge_formal

[files]
rtl/bsr_defs.vh
rtl/bsr_cmd_merge.v
formal/cmd_merge/bsr_cmd_merge_formal.sv
