// Excision stage checker binding
bind xt_seq_excise xt_seq_excise_sva #(.FRAMES(FRAMES)) u_sva (.*);
