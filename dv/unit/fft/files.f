-f rtl/fft/fft.f
-f dv/macros/macros.f
dv/unit/fft/tb_xt_fft.sv
