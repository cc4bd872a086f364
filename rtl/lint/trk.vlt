`verilator_config
// The lane rounds the rotated sample to its top bits, so the low bits of the rotation are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_lane.v" -match "*rot_*"
// Each module of the loop processor includes every step code and uses some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/xt_trk_loop_steps.vh" -match "*ST_*"
// The block update and the shared adder take the dump, the context and the settings whole and
// read only their own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop_block.v" -match "*'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop_block.v" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop_adder.v" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop_adder.v" -match "*'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop_adder.v" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop_side.v" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop_side.v" -match "*'ctx'*"
// The loop processor's checker reads the done pulses of the code discriminator and the steady
// multiplier, whose ready flags are kept by the side units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop.v" -match "*'error_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_loop.v" -match "*'steady_done'*"
