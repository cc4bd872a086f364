// Loop processor checker binding
bind xt_trk_loop xt_trk_loop_sva #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_sva (.*);
