+incdir+rtl/include
-f rtl/codegen/codegen.f
rtl/fold/xt_fold.v
