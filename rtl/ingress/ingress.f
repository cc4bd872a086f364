+incdir+rtl/include
rtl/ingress/xt_ingress_quant.v
rtl/ingress/xt_ingress_capture.v
rtl/ingress/xt_ingress.v
