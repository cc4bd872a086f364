// Folded replica source checker binding
bind xt_fold xt_fold_sva u_sva (.*);
