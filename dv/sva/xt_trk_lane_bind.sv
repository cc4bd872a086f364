// Correlator lane checker binding
bind xt_trk_lane xt_trk_lane_sva u_sva (.*);
