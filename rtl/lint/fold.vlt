`verilator_config
// The fold takes only F from the job bus.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fold/xt_fold.v" -match "*'job'*"
// Each segment steps one chip per cycle, so the second chip and the phase of
// the generators are not used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fold/xt_fold.v" -match "*segment_chips*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fold/xt_fold.v" -match "*segment_phase*"
