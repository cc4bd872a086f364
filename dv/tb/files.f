+incdir+dv/tb
-f rtl/xt.f
-f dv/macros/macros.f
dv/sva/xt_progress_sva.sv
dv/sva/xt_progress_bind.sv
dv/sva/xt_verify_modl_sva.sv
dv/sva/xt_verify_modl_bind.sv
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
dv/tb/tb_xt_top.sv
dv/tb/xt_clean_peaks_check.sv
