// Progress checker binding
bind xt_top xt_progress_sva u_progress_sva (.*);
