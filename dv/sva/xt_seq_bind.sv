// Sequencer checker binding
bind xt_seq xt_seq_sva u_sva (.*);
