`verilator_config
// Lint waivers for make lint, each with its reason.

// Package constants serve every configuration; a given configuration uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// Package functions are elaborated per configuration; unused branches are not an error.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
// The assertion macros sample rst_ni in disable iff, which Verilator counts as a synchronous
// use of an asynchronous reset; the reset is used asynchronously in every register.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
