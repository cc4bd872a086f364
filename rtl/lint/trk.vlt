`verilator_config
// The lane rounds the rotated sample to its top bits, so the low bits of the rotation are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/xt_trk_lane.v" -match "*rot_*"
