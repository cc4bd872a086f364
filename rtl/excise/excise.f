+incdir+rtl/include
rtl/excise/xt_excise.v
