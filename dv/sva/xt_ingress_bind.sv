// Sample ingress checker binding
bind xt_ingress xt_ingress_sva u_sva (.*);
