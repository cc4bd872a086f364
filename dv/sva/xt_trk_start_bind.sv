// Lane start checker binding
bind xt_trk_start xt_trk_start_sva #(
    .LINK_W(LINK_W)
) u_sva (.*);
