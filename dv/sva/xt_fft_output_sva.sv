// Transform engine frame queue checks
module xt_fft_output_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       s_push,
    input logic       pop,
    input logic [1:0] count_reg
);

  // The shift of a frame is queued before its first output beat
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_reg != 2'd0)
  else $error("output frame started before its shift was known");

  assert property (@(posedge clk) disable iff (!rst_n) s_push |-> count_reg != 2'd2 || pop)
  else $error("frame queue overflow");

endmodule
