`verilator_config

// padding bits above WIDTH in the last macro column are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mbst_ram_1*.sv" -match "*'rdata_padded'*"

// the top-level size parameters take their defaults from the package constants of the same name
lint_off -rule VARHIDDEN -file "*rtl/top/mbst_top.sv"

// the boot unit's address width parameter takes its default from the package constant of the same
// name, which the unit imports in its header for its port types
lint_off -rule VARHIDDEN -file "*rtl/boot/mbst_boot*.sv" -match "*'MEM_ADDR_WIDTH'*"

// the last stage of the reset synchronizer is the asynchronous reset of the flops it serves
lint_off -rule SYNCASYNCNET -file "*rtl/common/mbst_reset_sync.sv" -match "*stage_r*"

// TRST only disables the TAP's output assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/jtag/mbst_jtag.sv" -match "*'i_trst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/top/mbst_top.sv" -match "*'i_trst_n'*"

// record_cause reads the two cause fields of a record and nothing else
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mbst_pkg.sv" -match "*'record'*"
