// Strobe measurement checker binding
bind xt_trk_strobe xt_trk_strobe_sva u_sva (.*);
