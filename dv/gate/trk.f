+incdir+dv/tb
-f dv/macros/macros.f
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
dv/trk/xt_trk_tb_pkg.sv
dv/trk/tb_xt_trk_top.sv
