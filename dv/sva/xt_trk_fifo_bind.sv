// Tracker sample FIFO checker binding
bind xt_trk_fifo xt_trk_fifo_sva u_sva (.*);
