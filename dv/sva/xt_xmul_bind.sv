// Product unit checker binding
bind xt_xmul xt_xmul_sva u_sva (
    .*,
    .lane0_round_re(u_lane0.round_re),
    .lane0_round_im(u_lane0.round_im),
    .lane1_round_re(u_lane1.round_re),
    .lane1_round_im(u_lane1.round_im)
);
