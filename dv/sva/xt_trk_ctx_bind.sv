// Context store checker binding
bind xt_trk_ctx xt_trk_ctx_sva u_sva (.*);
