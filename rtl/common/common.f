+incdir+rtl/include
rtl/common/xt_ram_sp.v
