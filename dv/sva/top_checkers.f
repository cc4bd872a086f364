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
dv/sva/xt_seq_excise_sva.sv
dv/sva/xt_seq_excise_bind.sv
dv/sva/xt_excise_sva.sv
dv/sva/xt_excise_bind.sv
dv/sva/xt_excise_cover.sv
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
dv/sva/xt_top_cover.sv
