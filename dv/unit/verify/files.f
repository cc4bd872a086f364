-f rtl/verify/verify.f
-f dv/macros/macros.f
dv/sva/xt_verify_sva.sv
dv/sva/xt_verify_bind.sv
dv/sva/xt_verify_modl_sva.sv
dv/sva/xt_verify_modl_bind.sv
dv/unit/verify/tb_xt_verify.sv
