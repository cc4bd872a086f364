// Tracker cover points
`include "xt_defs.vh"

module xt_trk_cover #(
    parameter int LINKS  = `XT_LINKS,
    parameter int LINK_W = `XT_LINK_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [LINKS*`XT_TSTATE_W-1:0] link_state,
    input logic                              stop_valid,
    input logic [           LINK_W-1:0] stop_link,
    input logic                              drop_pulse,
    input logic                              overlap_pulse
);

  localparam int TW = `XT_TSTATE_W;

  // Strobe overlap and sample FIFO drop
  c_strobe_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) overlap_pulse);
  c_fifo_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_pulse);

  // Delay the states and stops of every link
  logic [LINKS*TW-1:0] state_reg;
  logic [LINKS-1:0] stop_reg;
  logic [LINKS-1:0] stop_prev_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= '0;
      stop_reg <= '0;
      stop_prev_reg <= '0;
    end else begin
      state_reg <= link_state;
      stop_prev_reg <= stop_reg;
      for (int link = 0; link < LINKS; link++)
      stop_reg[link] <= stop_valid && stop_link == link[LINK_W-1:0];
    end
  end

  // Decode the state changes of any link
  logic moved_0_1;
  logic moved_1_2;
  logic moved_1_4;
  logic moved_2_3;
  logic moved_3_2;
  logic moved_2_4;
  logic moved_3_4;
  logic stopped;
  always_comb begin
    moved_0_1 = 1'b0;
    moved_1_2 = 1'b0;
    moved_1_4 = 1'b0;
    moved_2_3 = 1'b0;
    moved_3_2 = 1'b0;
    moved_2_4 = 1'b0;
    moved_3_4 = 1'b0;
    stopped   = 1'b0;
    for (int link = 0; link < LINKS; link++) begin
      case ({
        state_reg[link*TW+:TW], link_state[link*TW+:TW]
      })
        {`XT_TSTATE_OFF, `XT_TSTATE_HANDOFF} : moved_0_1 = 1'b1;
        {`XT_TSTATE_HANDOFF, `XT_TSTATE_PULL} : moved_1_2 = 1'b1;
        {`XT_TSTATE_HANDOFF, `XT_TSTATE_LOST} : moved_1_4 = 1'b1;
        {`XT_TSTATE_PULL, `XT_TSTATE_TRACK} : moved_2_3 = 1'b1;
        {`XT_TSTATE_TRACK, `XT_TSTATE_PULL} : moved_3_2 = 1'b1;
        {`XT_TSTATE_PULL, `XT_TSTATE_LOST} : moved_2_4 = 1'b1;
        {`XT_TSTATE_TRACK, `XT_TSTATE_LOST} : moved_3_4 = 1'b1;
        default: ;
      endcase
      // A stop reaches the state one cycle after the command
      if (state_reg[link*TW+:TW] != `XT_TSTATE_OFF && link_state[link*TW+:TW] == `XT_TSTATE_OFF &&
          (stop_reg[link] || stop_prev_reg[link]))
        stopped = 1'b1;
    end
  end

  // State changes
  c_trk_0_to_1 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_0_1);
  c_trk_1_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_1_2);
  c_trk_1_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_1_4);
  c_trk_2_to_3 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_2_3);
  c_trk_3_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_3_2);
  c_trk_2_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_2_4);
  c_trk_3_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_3_4);
  c_trk_stop_to_0 :
  cover property (@(posedge clk) disable iff (!rst_n) stopped);

endmodule

bind xt_trk xt_trk_cover #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_trk_cover (
    .clk(clk),
    .rst_n(rst_n),
    .link_state(link_state),
    .stop_valid(stop_valid),
    .stop_link(stop_link),
    .drop_pulse(drop_pulse),
    .overlap_pulse(overlap_pulse)
);
