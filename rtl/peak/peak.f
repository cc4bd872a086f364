+incdir+rtl/include
rtl/peak/xt_peak.v
