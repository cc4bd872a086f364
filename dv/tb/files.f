+incdir+dv/tb
-f rtl/xt.f
-f dv/macros/macros.f
-f dv/sva/top_checkers.f
-f dv/sva/trk_checkers.f
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
dv/tb/tb_xt_top.sv
dv/tb/xt_clean_peaks_check.sv
