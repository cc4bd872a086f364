`verilator_config
// The rotator keeps the 16 result bits of the rounded sum; the range of the
// rotation makes the sign bits above them copies, and the fraction is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wipe/xt_wipe_rotator.v" -match "*round_*"
// The search reads one word every four beats, so it takes only the byte
// lane from the shared beat counter.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wipe/xt_wipe.v" -match "*count_beat*"
