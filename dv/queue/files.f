+incdir+dv/queue
+incdir+dv/tb
-f rtl/xt.f
-f dv/macros/macros.f
-f dv/sva/top_checkers.f
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
dv/queue/xt_queue_pkg.sv
dv/queue/xt_queue_cells_mon.sv
dv/queue/xt_queue_cells_bind.sv
dv/queue/tb_xt_queue.sv
