-f rtl/codegen/codegen.f
-f dv/macros/macros.f
dv/sva/xt_codegen_jump_sva.sv
dv/sva/xt_codegen_jump_bind.sv
dv/unit/codegen/tb_xt_codegen.sv
dv/sva/xt_codegen_jump_formal_sva.sv
