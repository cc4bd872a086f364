+incdir+rtl/include
rtl/codegen/xt_codegen_gen.v
rtl/codegen/xt_codegen_jump.v
