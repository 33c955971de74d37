`verilator_config
// Lint waivers for make lint, each with its reason.

// Package constants serve every configuration; a given configuration uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// Package functions are elaborated per configuration; unused branches are not an error.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
// The assertion macros sample rst_ni in disable iff, which Verilator counts as a synchronous
// use of an asynchronous reset; the reset is used asynchronously in every register.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// Generated register block (PeakRDL regblock). Each per-field always block writes its own
// member of the unpacked structs field_combo and field_storage; no bit has two drivers.
lint_off -rule MULTIDRIVEN -file "*rtl/regs/ori_regs.sv" -match "*field_combo*"
lint_off -rule MULTIDRIVEN -file "*rtl/regs/ori_regs.sv" -match "*field_storage*"
// The generated APB4 interface starts a transfer on psel alone, ignores pprot and
// paddr[1:0] (32-bit registers); is_valid_rw is its unused read/write legality flag.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/ori_regs.sv" -match "*s_apb_penable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/ori_regs.sv" -match "*s_apb_pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/ori_regs.sv" -match "*s_apb_paddr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/ori_regs.sv" -match "*is_valid_rw*"
// The generated decode of the node window (the top half of the 18-bit block address) compares
// against the block's last address, which every address meets.
lint_off -rule CMPCONST -file "*rtl/regs/ori_regs.sv" -match "*18'h20000 + 18'h1ffff*"
// The generated package's block size constant; ori_cfg uses the address width constant.
lint_off -rule UNUSEDPARAM -file "*rtl/regs/ori_regs_pkg.sv" -match "*ORI_REGS_SIZE*"

// ori_axi_cdc's reset assertions sample the endpoint pin reset (top-level name rst_ep_ni),
// which its flops use asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ep_ni'*"
