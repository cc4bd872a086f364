-f rtl/ingress/ingress.f
-f dv/macros/macros.f
dv/sva/xt_ingress_sva.sv
dv/sva/xt_ingress_bind.sv
dv/unit/ingress/tb_xt_ingress.sv
dv/sva/xt_ingress_formal_sva.sv
