+incdir+rtl/include
rtl/wipe/xt_wipe_sine.v
rtl/wipe/xt_wipe_rotator.v
rtl/wipe/xt_wipe.v
