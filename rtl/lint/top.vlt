`verilator_config
// Slot starts are decoded again by the tracker from its own stream, so the ingress slot outputs have no consumer
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'slot_*"
// Write-only channels (ingress, engine output) return read data that nobody reads
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'ch_rdata'*"
// The memory keeps no sticky error, so the register block's clear strobe has no consumer
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'bank_err_clear'*"
