+incdir+rtl/include
-f rtl/codegen/codegen.f
rtl/trk/xt_trk_multiply.v
rtl/common/xt_cdc_rate.v
rtl/verify/xt_verify_modl.v
rtl/verify/xt_verify_frac.v
rtl/verify/xt_verify_corr.v
rtl/verify/xt_verify_decide.v
rtl/verify/xt_verify_ctrl.v
rtl/verify/xt_verify.v
