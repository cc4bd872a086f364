+incdir+dv/tb
-f dv/macros/macros.f
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
dv/gate/tb_xt_reset_x.sv
