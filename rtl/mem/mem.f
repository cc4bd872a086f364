+incdir+rtl/include
-f rtl/common/common.f
rtl/mem/xt_mem_xbar.v
rtl/mem/xt_mem.v
