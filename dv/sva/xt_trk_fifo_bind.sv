// Tracker sample FIFO checker binding
bind xt_trk_fifo xt_trk_fifo_sva #(
    .LINK_W(LINK_W)
) u_sva (.*);
