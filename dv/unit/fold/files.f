-f rtl/fold/fold.f
-f dv/macros/macros.f
dv/unit/fold/tb_xt_fold.sv
