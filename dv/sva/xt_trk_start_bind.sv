// Lane start checker binding
bind xt_trk_start xt_trk_start_sva u_sva (.*);
