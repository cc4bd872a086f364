`verilator_config
// Tracking is not built yet: the strobe, the tracker sample stream, slot starts and the tracker's jump client have no consumer
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'time_strobe'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'trk_*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'slot_*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'jreq_ready'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'jresp_valid'*"
// Write-only channels (ingress, engine output) and the idle tracker channel return read data that nobody reads
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'ch_rdata'*"
// The memory keeps no sticky error, so the register block's clear strobe has no consumer
lint_off -rule UNUSEDSIGNAL -file "rtl/top/xt_top.v" -match "*'bank_err_clear'*"
