// Wipe checker binding
bind xt_wipe xt_wipe_sva u_sva (.*);
