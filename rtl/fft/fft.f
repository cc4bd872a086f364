+incdir+rtl/include
-f rtl/common/common.f
rtl/fft/xt_fft_twiddle_rom.v
rtl/fft/xt_fft_twiddle.v
rtl/fft/xt_fft_cmul.v
rtl/fft/xt_fft_delay.v
rtl/fft/xt_fft_commutator.v
rtl/fft/xt_fft_entry.v
rtl/fft/xt_fft_butterfly.v
rtl/fft/xt_fft_bound.v
rtl/fft/xt_fft_output.v
rtl/fft/xt_fft.v
