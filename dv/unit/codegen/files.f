-f rtl/codegen/codegen.f
-f dv/macros/macros.f
dv/unit/codegen/tb_xt_codegen.sv
