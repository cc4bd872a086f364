-f rtl/wipe/wipe.f
-f dv/macros/macros.f
dv/sva/xt_wipe_sva.sv
dv/sva/xt_wipe_bind.sv
dv/unit/wipe/tb_xt_wipe.sv
