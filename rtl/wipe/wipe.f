+incdir+rtl/include
rtl/common/xt_beat_count.v
rtl/wipe/xt_wipe_sine.v
rtl/wipe/xt_wipe_rotator.v
rtl/wipe/xt_wipe.v
