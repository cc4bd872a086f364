// Propagator checker binding
bind xt_trk_prop xt_trk_prop_sva u_sva (.*);
