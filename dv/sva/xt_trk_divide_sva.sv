// Quotient handshake checker
module xt_trk_divide_sva #(
    parameter VALUE_W = 36,
    parameter FRACTION_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic done
);

  // Follow one request from its start to its result
  logic asked_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) asked_reg <= 1'b0;
    else if (start) asked_reg <= 1'b1;
    else if (done) asked_reg <= 1'b0;
  end

  // A result answers a request, once
  a_done_asked :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> asked_reg);

  // A result comes one step per quotient bit after its start
  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start ##1 (!start) [* FRACTION_W + 1] |=> done);

endmodule
