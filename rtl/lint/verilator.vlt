`verilator_config

// The flop form of a RAM wrapper holds no control state, so it never reads rst.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_sp.v" -match "*'rst'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_1r1w.v" -match "*'rst'*"

// Data columns past WIDTH in the last macro column are padding and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_sp_macro.v" -match "*'rd_data_mux'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_1r1w_macro.v" -match "*'rd_data_mux'*"
