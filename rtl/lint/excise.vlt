`verilator_config
// The window and pack rounding keep the 16 result bits; the bits above are
// sign copies and the fraction is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/excise/*.v" -match "*round_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/excise/xt_excise_power.v" -match "*_square*"
// The unit takes the phase, frame, kind and direction of a frame from the
// descriptor, and places a frame by phase and frame number, not by K or the
// engine's output index.
lint_off -rule UNUSEDSIGNAL -file "*rtl/excise/xt_excise.v" -match "*s_eng_desc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/excise/xt_excise.v" -match "*s_eng_index*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/excise/xt_excise.v" -match "*s_cmd_log2k*"
// The shift lies in 0 to 15 by the limits of the gain.
lint_off -rule UNUSEDSIGNAL -file "*rtl/excise/xt_excise.v" -match "*shift_next*"
