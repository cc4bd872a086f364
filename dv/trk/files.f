+incdir+dv/tb
-f rtl/xt.f
-f dv/macros/macros.f
-f dv/sva/top_checkers.f
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
-f dv/sva/trk_checkers.f
dv/trk/xt_trk_tb_pkg.sv
dv/trk/xt_trk_gate_probe.sv
dv/trk/tb_xt_trk_top.sv
