dv/sva/xt_trk_ctx_sva.sv
dv/sva/xt_trk_ctx_bind.sv
dv/sva/xt_trk_fifo_sva.sv
dv/sva/xt_trk_fifo_bind.sv
dv/sva/xt_trk_fifo_formal_sva.sv
dv/sva/xt_trk_lane_sva.sv
dv/sva/xt_trk_lane_bind.sv
dv/sva/xt_trk_loop_sva.sv
dv/sva/xt_trk_loop_bind.sv
dv/sva/xt_trk_divide_sva.sv
dv/sva/xt_trk_divide_bind.sv
dv/sva/xt_trk_prop_sva.sv
dv/sva/xt_trk_prop_bind.sv
dv/sva/xt_trk_strobe_sva.sv
dv/sva/xt_trk_strobe_bind.sv
dv/sva/xt_trk_start_sva.sv
dv/sva/xt_trk_start_bind.sv
dv/sva/xt_trk_sva.sv
dv/sva/xt_trk_bind.sv
dv/sva/xt_trk_cover.sv
