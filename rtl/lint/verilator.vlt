`verilator_config

// The package serves every unit, so any one build leaves most of its parameters unused.
lint_off -rule UNUSEDPARAM -file "*rtl/ugr_pkg.sv"

// Each RAM wrapper reads the macro table of its own kind only, and the reset synchronizer shares
// the file list of the wrappers without using the package.
lint_off -rule UNUSEDPARAM -file "*rtl/ugr_ram_pkg.sv"

// Bound checkers that sample rst_n in their disable conditions make the reset net of the lint top
// both synchronous and asynchronous. Verilator reports this at the rst_n port of the top, so the
// waiver names the top file of every lint run that holds such a checker. A checker armed through
// ugr_chk_arm samples armed instead, which raises no warning, so ugr_chk_arm.sv needs no waiver.
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_bf.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_code.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_drain_fifo.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_intake.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_llr.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_ms.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_regs.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_sbuf.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_seq.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_top.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_track.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_verify.sv" -match "*'rst_n'*"

// The reset synchronizer checker samples the raw reset input at the clock on purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_reset_sync.sv" -match "*'rst_n_in'*"

// The last macro column is wider than the word, so its top read bits are left open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_ram_sp.sv" -match "*'rdata_padded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_ram_1r1w.sv" -match "*'rd_data_padded'*"

// DATA_BASE and META_BASE are aligned by taking their low bits as zero, and with one AXI ID the write
// responses are matched by order, so BID carries nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_out.sv" -match "*'regs_out_data_base'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_out.sv" -match "*'regs_out_meta_base'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_out.sv" -match "*'axi_bid'*"

// The tag and first bits of the load stream are checked only by the bound checker, which in turn
// takes whole structs and reads only their control fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_bf_load.sv" -match "*'llr_bf_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ugr_bf_chk.sv"

// The synchronized reset drives the asynchronous resets of the flops and the disable conditions of
// the bound checkers.
lint_off -rule SYNCASYNCNET -file "*rtl/ugr_reset_sync.sv" -match "*'*sync_q'*"
