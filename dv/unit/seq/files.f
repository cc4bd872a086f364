-f rtl/seq/seq.f
-f dv/macros/macros.f
dv/sva/xt_seq_sva.sv
dv/sva/xt_seq_bind.sv
dv/sva/xt_seq_excise_sva.sv
dv/sva/xt_seq_excise_bind.sv
dv/sva/xt_seq_formal_sva.sv
dv/sva/xt_seq_banks_formal_sva.sv
dv/sva/xt_frame_mux_sva.sv
dv/sva/xt_frame_mux_bind.sv
dv/unit/seq/tb_xt_seq.sv
