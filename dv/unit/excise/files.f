-f rtl/excise/excise.f
dv/unit/excise/tb_xt_excise.sv
