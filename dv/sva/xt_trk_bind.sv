// Tracker checker binding
bind xt_trk xt_trk_sva u_sva (.*);
