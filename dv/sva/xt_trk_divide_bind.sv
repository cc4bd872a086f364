// Quotient checker binding
bind xt_trk_divide xt_trk_divide_sva #(
    .VALUE_W(VALUE_W),
    .FRACTION_W(FRACTION_W)
) u_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .done (done)
);
