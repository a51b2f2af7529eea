`verilator_config

// Checkers sample rst_n in "disable iff", which Verilator counts as a
// synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET

// The shared package serves every unit, and one unit uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/common/pyr_pkg.sv"

// Unit packages serve several modules, and a unit linted alone uses part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/*/pyr_*_pkg.sv"

// Register words are merged and decoded field by field; reserved bits are
// never stored, so parts of the merged words and byte-address bits go unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/*" -match "*Bits of*"

// RAM checkers arm themselves at the first clock edge from a declaration initial
// value. Checkers are simulation-only, so the initial value is intended.
lint_off -rule PROCASSINIT -file "*rtl/common/pyr_ram_*_chk.sv"
