// Excision unit checker binding
bind xt_excise xt_excise_sva u_sva (.*);
