`verilator_config

// The package serves every unit, so any one build leaves most of its parameters unused.
lint_off -rule UNUSEDPARAM -file "*rtl/ugr_pkg.sv"

// Bound checkers sample rst_n at the clock in their disable conditions.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The reset synchronizer checker samples the raw reset input at the clock on purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_reset_sync.sv" -match "*'rst_n_in'*"

// The last macro column is wider than the word, so its top read bits are left open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_ram_sp.sv" -match "*'rdata_padded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_ram_1r1w.sv" -match "*'rd_data_padded'*"
