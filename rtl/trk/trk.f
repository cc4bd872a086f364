+incdir+rtl/include
rtl/codegen/xt_codegen_gen.v
rtl/wipe/xt_wipe_sine.v
rtl/trk/xt_trk_fifo.v
rtl/trk/xt_trk_lane_acc.v
rtl/trk/xt_trk_lane.v
rtl/trk/xt_trk_cordic.v
rtl/trk/xt_trk_divide.v
rtl/trk/xt_trk_code_error.v
rtl/trk/xt_trk_multiply.v
rtl/trk/xt_trk_log2.v
rtl/trk/xt_trk_lock.v
rtl/trk/xt_trk_loop_queue.v
rtl/trk/xt_trk_loop_block.v
rtl/trk/xt_trk_loop_adder.v
rtl/trk/xt_trk_loop_side.v
rtl/trk/xt_trk_loop.v
rtl/trk/xt_trk_ctx.v
rtl/trk/xt_trk_modl.v
rtl/trk/xt_trk_prop.v
rtl/trk/xt_trk_strobe.v
rtl/trk/xt_trk_start.v
rtl/trk/xt_trk_live.v
rtl/trk/xt_trk_handoff.v
rtl/trk/xt_trk.v
