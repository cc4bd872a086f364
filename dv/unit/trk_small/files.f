+incdir+rtl/include
-f rtl/trk/trk.f
rtl/codegen/xt_codegen_jump.v
dv/sva/xt_codegen_jump_sva.sv
dv/sva/xt_codegen_jump_bind.sv
-f dv/sva/trk_checkers.f
dv/sva/xt_trk_gen_formal_sva.sv
dv/unit/trk/tb_xt_trk.sv
dv/unit/trk_small/tb_xt_trk_small.sv
