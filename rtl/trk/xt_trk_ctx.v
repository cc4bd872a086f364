// Link context store
`include "xt_defs.vh"

module xt_trk_ctx #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              ho_valid,
    input  wire                              ho_first,
    input  wire [                LINK_W-1:0] ho_link,
    input  wire [             `XT_CTX_W-1:0] ho_ctx,
    input  wire                              stop_valid,
    input  wire [                LINK_W-1:0] stop_link,
    input  wire                              wr_valid,
    input  wire [                LINK_W-1:0] wr_link,
    input  wire [             `XT_CTX_W-1:0] wr_data,
    output wire                              wr_taken,
    input  wire [                LINK_W-1:0] rd_link_a,
    output wire [             `XT_CTX_W-1:0] rd_data_a,
    input  wire [                LINK_W-1:0] rd_link_b,
    output wire [             `XT_CTX_W-1:0] rd_data_b,
    output wire [    LINKS*`XT_TSTATE_W-1:0] link_state,
    output wire [LINKS*`XT_TRK_STATUS_W-1:0] link_status,
    output wire [   LINKS*`XT_TRK_GEN_W-1:0] link_gen
);

  localparam GEN_W = `XT_TRK_GEN_W;
  localparam SKIP_W = `XT_TRK_SKIP_W;
  localparam [GEN_W-1:0] GEN_ONE = 1;

  reg [`XT_CTX_W-1:0] ctx_reg[0:LINKS-1];
  reg [`XT_CTX_W-1:0] ctx_next[0:LINKS-1];
  reg [`XT_CTX_W-1:0] rd_data_a_reg;
  reg [`XT_CTX_W-1:0] rd_data_b_reg;
  reg [LINKS-1:0] stop_hit;
  reg [LINKS-1:0] ho_hit;
  reg [LINKS-1:0] wr_hit;
  reg [LINKS-1:0] open;
  reg [LINKS-1:0] in_use;

  // Resolve the writes of each link, stop first, then handoff
  integer link;
  always @(*) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      open[link] = ctx_reg[link][`XT_CTX_STATE] != `XT_TSTATE_OFF &&
          ctx_reg[link][`XT_CTX_STATE] != `XT_TSTATE_LOST;
      in_use[link] = ctx_reg[link][`XT_CTX_STATE] != `XT_TSTATE_OFF;
      stop_hit[link] = rst_n && stop_valid && stop_link == link[LINK_W-1:0];

      // A rewrite of the pass context lands only on its own pass
      ho_hit[link] = rst_n && ho_valid && ho_link == link[LINK_W-1:0] && !stop_hit[link] &&
          (ho_first || (ctx_reg[link][`XT_CTX_STATE] == `XT_TSTATE_HANDOFF &&
          ho_ctx[`XT_CTX_GEN] == ctx_reg[link][`XT_CTX_GEN]));

      // Take a loop write only from a run of the current generation
      wr_hit[link] = rst_n && wr_valid && wr_link == link[LINK_W-1:0] && !stop_hit[link] && !ho_hit[link] &&
          open[link] && wr_data[`XT_CTX_GEN] == ctx_reg[link][`XT_CTX_GEN];

      ctx_next[link] = ctx_reg[link];
      if (wr_hit[link]) ctx_next[link] = wr_data;
      if (ho_hit[link]) begin
        ctx_next[link] = ho_ctx;
        ctx_next[link][`XT_CTX_STATE] = `XT_TSTATE_HANDOFF;
        ctx_next[link][`XT_CTX_SKIPPED] = {SKIP_W{1'b0}};
        ctx_next[link][`XT_CTX_GEN] = ho_first ? ctx_reg[link][`XT_CTX_GEN] + GEN_ONE :
            ctx_reg[link][`XT_CTX_GEN];
      end
      if (stop_hit[link]) begin
        ctx_next[link][`XT_CTX_STATE] = `XT_TSTATE_OFF;
        if (in_use[link]) ctx_next[link][`XT_CTX_GEN] = ctx_reg[link][`XT_CTX_GEN] + GEN_ONE;
      end

      // Clear state and status on reset
      if (!rst_n) begin
        ctx_next[link][`XT_CTX_STATE]  = `XT_TSTATE_OFF;
        ctx_next[link][`XT_CTX_CLOCK]  = 1'b0;
        ctx_next[link][`XT_CTX_KLOCK]  = 1'b0;
        ctx_next[link][`XT_CTX_COARSE] = 1'b0;
        ctx_next[link][`XT_CTX_CN0]    = 16'd0;

        // Clear the skipped count and generation
        ctx_next[link][`XT_CTX_SKIPPED] = {SKIP_W{1'b0}};
        ctx_next[link][`XT_CTX_GEN] = {GEN_W{1'b0}};
      end
    end
  end

  assign wr_taken = |wr_hit;

  // Store the contexts
  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < LINKS; entry = entry + 1) ctx_reg[entry] <= ctx_next[entry];
  end

  // Read with this cycle's writes applied
  always @(posedge clk) begin
    rd_data_a_reg <= ctx_next[rd_link_a];
    rd_data_b_reg <= ctx_next[rd_link_b];
  end

  assign rd_data_a = rd_data_a_reg;
  assign rd_data_b = rd_data_b_reg;

  // Export state, status and generation of every link
  genvar index;
  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_link
      assign link_state[index*`XT_TSTATE_W+:`XT_TSTATE_W] = ctx_reg[index][`XT_CTX_STATE];
      assign link_status[index*`XT_TRK_STATUS_W+:`XT_TRK_STATUS_W] = {
        ctx_reg[index][`XT_CTX_SKIPPED],
        ctx_reg[index][`XT_CTX_CN0],
        ctx_reg[index][`XT_CTX_COARSE],
        ctx_reg[index][`XT_CTX_KLOCK],
        ctx_reg[index][`XT_CTX_CLOCK]
      };
      assign link_gen[index*GEN_W+:GEN_W] = ctx_reg[index][`XT_CTX_GEN];
    end
  endgenerate

endmodule
