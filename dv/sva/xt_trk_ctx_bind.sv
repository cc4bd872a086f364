// Context store checker binding
bind xt_trk_ctx xt_trk_ctx_sva #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_sva (.*);
