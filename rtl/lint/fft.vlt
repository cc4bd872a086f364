`verilator_config
// The complex multiplier rounds away the low 14 bits of each sum and keeps
// the data width of the rounded result, which the twiddle magnitude bounds.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/xt_fft_cmul.v" -match "*re_sum*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/xt_fft_cmul.v" -match "*im_sum*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/xt_fft_cmul.v" -match "*re_round*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fft/xt_fft_cmul.v" -match "*im_round*"
