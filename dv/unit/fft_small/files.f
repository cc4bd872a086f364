-f rtl/fft/fft.f
-f dv/macros/macros.f
dv/sva/xt_fft_sva.sv
dv/sva/xt_fft_butterfly_sva.sv
dv/sva/xt_fft_output_sva.sv
dv/sva/xt_fft_bind.sv
dv/unit/fft/tb_xt_fft.sv
dv/unit/fft_small/tb_xt_fft_small.sv
dv/unit/fft_small/tb_xt_fft_medium.sv
