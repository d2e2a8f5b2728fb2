`verilator_config

// padding bits above WIDTH in the last macro column are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mbst_ram_1*.sv" -match "*'rdata_padded'*"

// the top-level size parameters take their defaults from the package constants of the same name
lint_off -rule VARHIDDEN -file "*rtl/top/mbst_top.sv"

// the last stage of the reset synchronizer is the asynchronous reset of the flops it serves
lint_off -rule SYNCASYNCNET -file "*rtl/common/mbst_reset_sync.sv" -match "*stage_r*"
