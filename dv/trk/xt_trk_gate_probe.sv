// Gate closures and indicator counts of the loop processor's context writes
`include "xt_defs.vh"

module xt_trk_gate_probe #(
    parameter int LINK_W = `XT_LINK_W
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctx_wr_valid,
    input logic                 ctx_wr_taken,
    input logic [   LINK_W-1:0] ctx_wr_link,
    input logic [`XT_CTX_W-1:0] ctx_wr_data
);
  import xt_trk_tb_pkg::*;

  bit gate_written[8];

  // Count a taken write that shuts the gate of a link outside its handoff pass
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (gate_written[link]) gate_written[link] = 1'b0;
      foreach (gate_closures[link]) gate_closures[link] = 0;
      foreach (slots_written[link]) slots_written[link] = 0;
    end else if (ctx_wr_valid && ctx_wr_taken) begin
      if (gate_written[ctx_wr_link] && !ctx_wr_data[`XT_CTX_GATE] &&
          ctx_wr_data[`XT_CTX_STATE] != `XT_TSTATE_HANDOFF)
        gate_closures[ctx_wr_link]++;
      gate_written[ctx_wr_link] = ctx_wr_data[`XT_CTX_GATE];
      slots_written[ctx_wr_link] = int'(ctx_wr_data[`XT_CTX_SLOTS]);
    end
  end
endmodule

bind xt_trk_loop xt_trk_gate_probe #(
    .LINK_W(LINK_W)
) u_gate_probe (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_wr_valid(ctx_wr_valid),
    .ctx_wr_taken(ctx_wr_taken),
    .ctx_wr_link(ctx_wr_link),
    .ctx_wr_data(ctx_wr_data)
);
