// Register block checker binding
bind xt_csr xt_csr_sva u_sva (.*);
