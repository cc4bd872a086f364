+incdir+rtl/include
rtl/common/xt_ram_sp.v
rtl/common/xt_beat_count.v
rtl/trk/xt_trk_multiply.v
rtl/common/xt_cdc_rate.v
rtl/ingress/xt_ingress_quant.v
rtl/ingress/xt_ingress_capture.v
rtl/ingress/xt_ingress.v
rtl/mem/xt_mem_xbar.v
rtl/mem/xt_mem.v
rtl/csr/xt_csr_axil.v
rtl/csr/xt_csr_rec_fifo.v
rtl/csr/xt_csr_trk.v
rtl/csr/xt_csr.v
rtl/codegen/xt_codegen_gen.v
rtl/codegen/xt_codegen_jump.v
rtl/wipe/xt_wipe_sine.v
rtl/wipe/xt_wipe_rotator.v
rtl/wipe/xt_wipe.v
rtl/fold/xt_fold.v
rtl/fft/xt_fft_twiddle_rom.v
rtl/fft/xt_fft_twiddle.v
rtl/fft/xt_fft_cmul.v
rtl/fft/xt_fft_delay.v
rtl/fft/xt_fft_commutator.v
rtl/fft/xt_fft_entry.v
rtl/fft/xt_fft_butterfly.v
rtl/fft/xt_fft_bound.v
rtl/fft/xt_fft_output.v
rtl/fft/xt_fft.v
rtl/xmul/xt_specwr.v
rtl/xmul/xt_xmul_records.v
rtl/xmul/xt_xmul_scale.v
rtl/xmul/xt_xmul_lane.v
rtl/xmul/xt_xmul.v
rtl/peak/xt_peak.v
rtl/verify/xt_verify_modl.v
rtl/verify/xt_verify_frac.v
rtl/verify/xt_verify_corr.v
rtl/verify/xt_verify_decide.v
rtl/verify/xt_verify_ctrl.v
rtl/verify/xt_verify.v
rtl/seq/xt_seq_coverage.v
rtl/seq/xt_seq_queue.v
rtl/seq/xt_seq_setup.v
rtl/seq/xt_seq_cell.v
rtl/seq/xt_seq_budget.v
rtl/seq/xt_seq_banks.v
rtl/seq/xt_seq_sched.v
rtl/seq/xt_seq_excise.v
rtl/seq/xt_seq_control.v
rtl/seq/xt_seq.v
rtl/seq/xt_frame_mux.v
rtl/trk/xt_trk_fifo.v
rtl/trk/xt_trk_lane_acc.v
rtl/trk/xt_trk_lane.v
rtl/trk/xt_trk_cordic.v
rtl/trk/xt_trk_divide.v
rtl/trk/xt_trk_code_error.v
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
rtl/excise/xt_excise_window_rom.v
rtl/excise/xt_excise_window.v
rtl/excise/xt_excise_accum.v
rtl/excise/xt_excise_power.v
rtl/excise/xt_excise_pass.v
rtl/excise/xt_excise_spectrum.v
rtl/excise/xt_excise_pack.v
rtl/excise/xt_excise.v
rtl/top/xt_top.v
