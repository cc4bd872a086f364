// Engine input merge checker
module xt_frame_mux_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] s_fr_valid,
    input logic [2:0] s_fr_first,
    input logic [2:0] s_fr_last
);

  // At most one source drives the engine
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_fr_valid));
  a_flags_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ((s_fr_first | s_fr_last) & ~s_fr_valid) == 3'b000);

endmodule
