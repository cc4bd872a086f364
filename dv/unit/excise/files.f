-f rtl/excise/excise.f
dv/sva/xt_excise_sva.sv
dv/sva/xt_excise_bind.sv
dv/unit/excise/tb_xt_excise.sv
