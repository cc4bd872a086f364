// Loop processor checker binding
bind xt_trk_loop xt_trk_loop_sva u_sva (.*);
