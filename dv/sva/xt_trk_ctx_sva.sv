// Context store checker
`include "xt_defs.vh"

module xt_trk_ctx_sva #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          ho_valid,
    input wire                          ho_first,
    input wire [              LINK_W-1:0] ho_link,
    input wire [         `XT_CTX_W-1:0] ho_ctx,
    input wire                          stop_valid,
    input wire [              LINK_W-1:0] stop_link,
    input wire                          wr_valid,
    input wire [              LINK_W-1:0] wr_link,
    input wire [         `XT_CTX_W-1:0] wr_data,
    input wire                          wr_taken,
    input wire [              LINK_W-1:0] rd_link_a,
    input wire [         `XT_CTX_W-1:0] rd_data_a,
    input wire [              LINK_W-1:0] rd_link_b,
    input wire [         `XT_CTX_W-1:0] rd_data_b,
    input wire [    LINKS*`XT_TSTATE_W-1:0] link_state,
    input wire [LINKS*`XT_TRK_STATUS_W-1:0] link_status,
    input wire [   LINKS*`XT_TRK_GEN_W-1:0] link_gen,
    input wire [         `XT_CTX_W-1:0] ctx_reg    [0:LINKS-1]
);

  localparam GEN_W = `XT_TRK_GEN_W;
  localparam SKIP_W = `XT_TRK_SKIP_W;
  localparam [`XT_TSTATE_W-1:0] STATE_OFF = `XT_TSTATE_OFF;
  localparam [`XT_TSTATE_W-1:0] STATE_HANDOFF = `XT_TSTATE_HANDOFF;

  // Mask the fields that a stop changes
  function automatic [`XT_CTX_W-1:0] kept(input [`XT_CTX_W-1:0] value);
    kept = value;
    kept[`XT_CTX_STATE] = STATE_OFF;
    kept[`XT_CTX_GEN] = {GEN_W{1'b0}};
  endfunction

  // Pass context as the store must hold it
  function automatic [`XT_CTX_W-1:0] pass(input [`XT_CTX_W-1:0] value, input [GEN_W-1:0] gen);
    pass = value;
    pass[`XT_CTX_STATE] = STATE_HANDOFF;
    pass[`XT_CTX_SKIPPED] = {SKIP_W{1'b0}};
    pass[`XT_CTX_GEN] = gen;
  endfunction

  // Read one cycle after the address
  reg [LINK_W-1:0] rd_link_a_reg;
  reg [LINK_W-1:0] rd_link_b_reg;
  reg read_live_reg;

  always @(posedge clk) begin
    rd_link_a_reg <= rd_link_a;
    rd_link_b_reg <= rd_link_b;
    read_live_reg <= rst_n;
  end

  a_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_live_reg |-> rd_data_a === ctx_reg[rd_link_a_reg]);

  a_read_b :
  assert property (@(posedge clk) disable iff (!rst_n) read_live_reg |-> rd_data_b === ctx_reg[rd_link_b_reg]);

  // Write only legal states
  a_write_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_data[`XT_CTX_STATE] <= `XT_TSTATE_LOST);

  a_taken_written :
  assert property (@(posedge clk) disable iff (!rst_n) wr_taken |-> wr_valid);

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      wire [`XT_CTX_W-1:0] ctx = ctx_reg[link];
      wire [`XT_TSTATE_W-1:0] state = ctx[`XT_CTX_STATE];
      wire [GEN_W-1:0] gen = ctx[`XT_CTX_GEN];
      wire closed = state == `XT_TSTATE_OFF || state == `XT_TSTATE_LOST;
      wire stop_here = stop_valid && stop_link == link;
      wire ho_here = ho_valid && ho_link == link && !stop_here;
      wire ho_new = ho_here && ho_first;
      wire ho_again = ho_here && !ho_first && state == `XT_TSTATE_HANDOFF &&
          ho_ctx[`XT_CTX_GEN] == gen;
      wire wr_here = wr_valid && wr_link == link && !stop_here && !ho_new && !ho_again;
      wire wr_match = !closed && wr_data[`XT_CTX_GEN] == gen;

      // Remember the last cycle's access and context. A reset cycle compares nothing in the
      // next, because the store clears its context then, whatever the inputs.
      reg stop_reg;
      reg ho_new_reg;
      reg ho_again_reg;
      reg land_reg;
      reg untouched_reg;
      reg [`XT_CTX_W-1:0] ctx_past_reg;
      reg [`XT_CTX_W-1:0] ho_ctx_reg;
      reg [`XT_CTX_W-1:0] wr_data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          stop_reg <= 1'b0;
          ho_new_reg <= 1'b0;
          ho_again_reg <= 1'b0;
          land_reg <= 1'b0;
          untouched_reg <= 1'b0;
        end else begin
          stop_reg <= stop_here;
          ho_new_reg <= ho_new;
          ho_again_reg <= ho_again;
          land_reg <= wr_here && wr_match;
          untouched_reg <= !stop_here && !ho_new && !ho_again && !(wr_here && wr_match);
        end
        ctx_past_reg <= ctx;
        ho_ctx_reg <= ho_ctx;
        wr_data_reg <= wr_data;
      end

      // Keep the state codes legal
      a_state_code :
      assert property (@(posedge clk) disable iff (!rst_n) state <= `XT_TSTATE_LOST);

      // Stop clears the state, advances the generation of a link in use and keeps the rest
      a_stop_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
          stop_reg |-> state == `XT_TSTATE_OFF &&
          gen == ctx_past_reg[`XT_CTX_GEN] + (ctx_past_reg[`XT_CTX_STATE] != `XT_TSTATE_OFF));

      a_stop_keeps :
      assert property (@(posedge clk) disable iff (!rst_n) stop_reg |-> kept(
          ctx
      ) === kept(
          ctx_past_reg
      ));

      // Handoff writes the pass context in state 1 with a new generation
      a_handoff_writes :
      assert property (@(posedge clk) disable iff (!rst_n) ho_new_reg |-> ctx === pass(
          ho_ctx_reg, ctx_past_reg[`XT_CTX_GEN] + 1'b1
      ));

      a_handoff_rewrites :
      assert property (@(posedge clk) disable iff (!rst_n) ho_again_reg |-> ctx === pass(
          ho_ctx_reg, ctx_past_reg[`XT_CTX_GEN]
      ));

      // Loop writes land only on their own generation of an open link, and say so
      a_write_lands :
      assert property (@(posedge clk) disable iff (!rst_n) land_reg |-> ctx === wr_data_reg);

      a_untouched :
      assert property (@(posedge clk) disable iff (!rst_n) untouched_reg |-> ctx === ctx_past_reg);

      a_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_valid && wr_link == link |-> wr_taken == (wr_here && wr_match));

      // Export state, status and generation
      a_state_out :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_state[link*`XT_TSTATE_W+:`XT_TSTATE_W] === state);

      a_status_out :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_status[link*`XT_TRK_STATUS_W+:`XT_TRK_STATUS_W] === {
        ctx[`XT_CTX_SKIPPED], ctx[`XT_CTX_CN0], ctx[`XT_CTX_COARSE], ctx[`XT_CTX_KLOCK], ctx[`XT_CTX_CLOCK]
      });

      a_gen_out :
      assert property (@(posedge clk) disable iff (!rst_n) link_gen[link*GEN_W+:GEN_W] === gen);

      // Leave reset with every link off, its status and generation cleared
      a_reset_off :
      assert property (@(posedge clk)
          !rst_n |=> state == `XT_TSTATE_OFF && gen == {GEN_W{1'b0}} &&
          ctx[`XT_CTX_SKIPPED] == {SKIP_W{1'b0}} && ctx[`XT_CTX_CN0] == 16'd0 &&
          !ctx[`XT_CTX_COARSE] && !ctx[`XT_CTX_KLOCK] && !ctx[`XT_CTX_CLOCK]);
    end
  endgenerate

endmodule
