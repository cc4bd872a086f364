+incdir+rtl/include
rtl/excise/xt_excise_window_rom.v
rtl/excise/xt_excise_window.v
rtl/excise/xt_excise_accum.v
rtl/excise/xt_excise_power.v
rtl/excise/xt_excise_pass.v
rtl/excise/xt_excise_spectrum.v
rtl/excise/xt_excise_pack.v
rtl/excise/xt_excise.v
