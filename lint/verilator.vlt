`verilator_config
// Waivers for Verilator -Wall, each with its reason.

// The interface types of ita_pkg are sized for the largest configuration, and the packages
// hold constants for every unit; a configuration's top need not use all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// Package functions take the whole configuration record and read only some of its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*.sv"
// "queue" is the domain term for an egress queue field; Verilator only notes that the word
// is also a C++ library name, which its generated model renames safely.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/ita_pkg.sv" -match "*queue*"
// A domain's synchronized reset also asserts, asynchronously, the reset synchronizers of the
// domains coupled to it (a reset of either side of a crossing resets both); the output of one
// ita_reset_sync feeding the asynchronous input of another is that designed coupling.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ita_reset_sync.sv"
