// Tracker context generation checker
`include "xt_defs.vh"

module xt_trk_gen_formal_sva #(
    parameter int LINKS  = `XT_LINKS,
    parameter int LINK_W = `XT_LINK_W,
    // Links followed: all of them, or the one given by XT_TRK_GEN_LINK in a proof task
`ifdef XT_TRK_GEN_LINK
    parameter int FIRST_LINK = `XT_TRK_GEN_LINK,
    parameter int LAST_LINK  = `XT_TRK_GEN_LINK
`else
    parameter int FIRST_LINK = 0,
    parameter int LAST_LINK  = LINKS - 1
`endif
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ho_valid,
    input logic                       ho_first,
    input logic [           LINK_W-1:0] ho_link,
    input logic [      `XT_CTX_W-1:0] ho_ctx,
    input logic                       stop_valid,
    input logic [           LINK_W-1:0] stop_link,
    input logic                       wr_valid,
    input logic [           LINK_W-1:0] wr_link,
    input logic [      `XT_CTX_W-1:0] wr_data,
    input logic                       wr_taken,
    input logic [ LINKS*`XT_TSTATE_W-1:0] link_state,
    input logic [LINKS*`XT_TRK_GEN_W-1:0] link_gen,
    input logic [      `XT_CTX_W-1:0] ctx_reg   [0:LINKS-1]
);

  localparam int GEN_W = `XT_TRK_GEN_W;
  localparam int SW = `XT_TSTATE_W;

  // Any taken write hits one followed link or one outside
  logic [LINKS-1:0] taken_link;
  always_comb begin
    taken_link = '0;
    if (wr_taken) taken_link[wr_link] = 1'b1;
  end

  genvar link;
  generate
    for (link = FIRST_LINK; link <= LAST_LINK; link = link + 1) begin : g_link
      logic [GEN_W-1:0] gen;
      logic [SW-1:0] state;
      logic in_use;
      logic open;
      logic stop_here;
      logic ho_here;
      logic ho_lands;
      logic wr_here;
      logic current;

      assign gen = link_gen[link*GEN_W+:GEN_W];
      assign state = link_state[link*SW+:SW];
      assign in_use = state != `XT_TSTATE_OFF;
      assign open = in_use && state != `XT_TSTATE_LOST;
      assign stop_here = rst_n && stop_valid && stop_link == link;
      assign ho_here = rst_n && ho_valid && ho_link == link && !stop_here;
      assign ho_lands = ho_here && (ho_first || (state == `XT_TSTATE_HANDOFF &&
                                                  ho_ctx[`XT_CTX_GEN] == gen));
      assign wr_here = rst_n && wr_valid && wr_link == link && !stop_here && !ho_lands;
      assign current = wr_data[`XT_CTX_GEN] == gen;

      // Generation the rule gives: one up at a stop of a link in use and at a new pass
      logic [GEN_W-1:0] gen_model_reg;
      logic live_reg;

      always_ff @(posedge clk) begin
        live_reg <= rst_n;
        if (!rst_n) gen_model_reg <= '0;
        else if (stop_here ? in_use : (ho_here && ho_first)) gen_model_reg <= gen_model_reg + 1'b1;
      end

      // Remember the context and what was asked of it
      logic [`XT_CTX_W-1:0] ctx_past_reg;
      logic [`XT_CTX_W-1:0] wr_data_reg;
      logic stale_reg;
      logic rewrite_stale_reg;
      logic taken_reg;
      logic quiet_reg;

      always_ff @(posedge clk) begin
        ctx_past_reg <= ctx_reg[link];
        wr_data_reg <= wr_data;
        stale_reg <= wr_here && !(current && open);
        rewrite_stale_reg <= ho_here && !ho_lands && !(wr_here && current && open);
        taken_reg <= wr_here && current && open;
        quiet_reg <= rst_n && !stop_here && !ho_lands && !wr_here;
      end

      a_gen_rule :
      assert property (@(posedge clk) !rst_n || !live_reg || gen == gen_model_reg);

      // A loop write is taken exactly when it carries the current generation of an open link
      a_taken_current :
      assert property (@(posedge clk) !rst_n || taken_link[link] == (wr_here && current && open));
      a_taken_applied :
      assert property (@(posedge clk) !rst_n || !live_reg || !taken_reg || ctx_reg[link] === wr_data_reg);

      // A stale write, and no write at all, leave the context as it was
      a_stale_ignored :
      assert property (@(posedge clk) !rst_n || !live_reg || !stale_reg || ctx_reg[link] === ctx_past_reg);
      a_rewrite_stale :
      assert property (@(posedge clk) !rst_n || !live_reg || !rewrite_stale_reg ||
                       ctx_reg[link] === ctx_past_reg);
      a_idle_kept :
      assert property (@(posedge clk) !rst_n || !live_reg || !quiet_reg || ctx_reg[link] === ctx_past_reg);
    end
  endgenerate

endmodule

`ifndef FORMAL
bind xt_trk_ctx xt_trk_gen_formal_sva #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_formal_sva (.*);
`endif
