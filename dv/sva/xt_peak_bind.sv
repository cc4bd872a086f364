// Peak search checker binding
bind xt_peak xt_peak_sva u_sva (.*);
