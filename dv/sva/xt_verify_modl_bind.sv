// Modulo reducer checker binding
bind xt_verify_modl xt_verify_modl_sva u_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .busy (busy),
    .done (done)
);
