// Tracker checker binding
bind xt_trk xt_trk_sva #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_sva (.*);
