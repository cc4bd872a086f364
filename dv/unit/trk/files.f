+incdir+rtl/include
-f rtl/trk/trk.f
rtl/codegen/xt_codegen_jump.v
dv/sva/xt_codegen_jump_sva.sv
dv/sva/xt_codegen_jump_bind.sv
dv/sva/xt_trk_fifo_sva.sv
dv/sva/xt_trk_fifo_bind.sv
dv/sva/xt_trk_fifo_formal_sva.sv
dv/sva/xt_trk_lane_sva.sv
dv/sva/xt_trk_lane_bind.sv
dv/sva/xt_trk_loop_sva.sv
dv/sva/xt_trk_loop_bind.sv
dv/sva/xt_trk_divide_sva.sv
dv/sva/xt_trk_divide_bind.sv
dv/sva/xt_trk_ctx_sva.sv
dv/sva/xt_trk_ctx_bind.sv
dv/sva/xt_trk_prop_sva.sv
dv/sva/xt_trk_prop_bind.sv
dv/sva/xt_trk_strobe_sva.sv
dv/sva/xt_trk_strobe_bind.sv
dv/sva/xt_trk_sva.sv
dv/sva/xt_trk_bind.sv
dv/unit/trk/tb_xt_trk.sv
