+incdir+dv/tb
-f rtl/xt.f
-f dv/macros/macros.f
dv/sva/xt_progress_sva.sv
dv/sva/xt_progress_bind.sv
dv/sva/xt_csr_sva.sv
dv/sva/xt_csr_bind.sv
dv/sva/xt_fft_sva.sv
dv/sva/xt_fft_butterfly_sva.sv
dv/sva/xt_fft_output_sva.sv
dv/sva/xt_fft_bind.sv
dv/sva/xt_frame_mux_sva.sv
dv/sva/xt_frame_mux_bind.sv
dv/sva/xt_ingress_sva.sv
dv/sva/xt_ingress_bind.sv
dv/sva/xt_mem_sva.sv
dv/sva/xt_mem_bind.sv
dv/sva/xt_peak_sva.sv
dv/sva/xt_peak_bind.sv
dv/sva/xt_seq_sva.sv
dv/sva/xt_seq_bind.sv
dv/sva/xt_specwr_sva.sv
dv/sva/xt_specwr_bind.sv
dv/sva/xt_verify_sva.sv
dv/sva/xt_verify_bind.sv
dv/sva/xt_wipe_sva.sv
dv/sva/xt_wipe_bind.sv
dv/sva/xt_xmul_sva.sv
dv/sva/xt_xmul_bind.sv
dv/sva/xt_codegen_jump_sva.sv
dv/sva/xt_codegen_jump_bind.sv
dv/sva/xt_fold_sva.sv
dv/sva/xt_fold_bind.sv
dv/sva/xt_verify_modl_sva.sv
dv/sva/xt_verify_modl_bind.sv
dv/tb/xt_tb_if.sv
dv/tb/xt_tb_pkg.sv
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
dv/sva/xt_trk_sva.sv
dv/sva/xt_trk_bind.sv
dv/trk/xt_trk_tb_pkg.sv
dv/trk/tb_xt_trk_top.sv
