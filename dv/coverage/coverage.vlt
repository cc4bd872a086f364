`verilator_config

// Leave generated constant tables out of the coverage build
// Each case item of a table is a line point, so the tables would swamp the count and the build
coverage_off -file "rtl/fft/xt_fft_twiddle_rom.v"
coverage_off -file "rtl/wipe/xt_wipe_sine.v"
