// Strobe measurement checker binding
bind xt_trk_strobe xt_trk_strobe_sva #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_sva (.*);
