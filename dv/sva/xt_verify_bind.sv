// Verifier checker binding
bind xt_verify xt_verify_sva u_sva (.*);
