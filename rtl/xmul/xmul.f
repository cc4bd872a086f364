+incdir+rtl/include
rtl/common/xt_beat_count.v
rtl/xmul/xt_specwr.v
rtl/xmul/xt_xmul_records.v
rtl/xmul/xt_xmul_scale.v
rtl/xmul/xt_xmul_lane.v
rtl/xmul/xt_xmul.v
