`verilator_config
// The records take only the kind and the bank of the base from the engine
// descriptor; the other fields belong to the other consumers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/xmul/xt_xmul_records.v" -match "*s_eng_desc*"
// The product rounding keeps the 16 result bits; the shift rule bounds the
// product, so the bits above are sign copies, and the fraction is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/xmul/xt_xmul_lane.v" -match "*round_*"
