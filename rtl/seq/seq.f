+incdir+rtl/include
rtl/trk/xt_trk_multiply.v
rtl/common/xt_cdc_rate.v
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
