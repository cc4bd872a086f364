-f rtl/xt.f
-f dv/macros/macros.f
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
dv/tb/tb_xt_top.sv
