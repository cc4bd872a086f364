+incdir+rtl/include
rtl/xmul/xt_specwr.v
rtl/xmul/xt_xmul_records.v
rtl/xmul/xt_xmul_scale.v
rtl/xmul/xt_xmul_lane.v
rtl/xmul/xt_xmul.v
