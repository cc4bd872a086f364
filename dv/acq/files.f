+incdir+dv/tb
-f rtl/xt.f
-f dv/macros/macros.f
-f dv/sva/top_checkers.f
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
dv/acq/tb_xt_acq.sv
