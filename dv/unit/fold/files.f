-f rtl/fold/fold.f
-f dv/macros/macros.f
dv/sva/xt_codegen_jump_sva.sv
dv/sva/xt_codegen_jump_bind.sv
dv/sva/xt_fold_sva.sv
dv/sva/xt_fold_bind.sv
dv/unit/fold/tb_xt_fold.sv
