// Spectrum writer checker binding
bind xt_specwr xt_specwr_sva u_sva (.*);
