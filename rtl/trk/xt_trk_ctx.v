// Link context store
`include "xt_defs.vh"

module xt_trk_ctx (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          ho_valid,
    input  wire [                   2:0] ho_link,
    input  wire [         `XT_CTX_W-1:0] ho_ctx,
    input  wire                          stop_valid,
    input  wire [                   2:0] stop_link,
    input  wire                          wr_valid,
    input  wire [                   2:0] wr_link,
    input  wire [         `XT_CTX_W-1:0] wr_data,
    input  wire [                   2:0] rd_link_a,
    output wire [         `XT_CTX_W-1:0] rd_data_a,
    input  wire [                   2:0] rd_link_b,
    output wire [         `XT_CTX_W-1:0] rd_data_b,
    output wire [    8*`XT_TSTATE_W-1:0] link_state,
    output wire [8*`XT_TRK_STATUS_W-1:0] link_status
);

  localparam LINKS = 8;

  reg [`XT_CTX_W-1:0] ctx_reg[0:LINKS-1];
  reg [`XT_CTX_W-1:0] ctx_next[0:LINKS-1];
  reg [`XT_CTX_W-1:0] rd_data_a_reg;
  reg [`XT_CTX_W-1:0] rd_data_b_reg;
  reg [LINKS-1:0] stop_hit;
  reg [LINKS-1:0] ho_hit;
  reg [LINKS-1:0] wr_hit;

  // Resolve the writes of each link, stop first, then handoff
  integer link;
  always @(*) begin
    for (link = 0; link < LINKS; link = link + 1) begin
      stop_hit[link] = rst_n && stop_valid && stop_link == link[2:0];
      ho_hit[link] = rst_n && ho_valid && ho_link == link[2:0] && !stop_hit[link];
      wr_hit[link] = rst_n && wr_valid && wr_link == link[2:0] && !stop_hit[link] && !ho_hit[link] &&
          ctx_reg[link][`XT_CTX_STATE] != `XT_TSTATE_OFF &&
          ctx_reg[link][`XT_CTX_STATE] != `XT_TSTATE_LOST;
      ctx_next[link] = ctx_reg[link];
      if (wr_hit[link]) ctx_next[link] = wr_data;
      if (ho_hit[link]) begin
        ctx_next[link] = ho_ctx;
        ctx_next[link][`XT_CTX_STATE] = `XT_TSTATE_HANDOFF;
      end
      if (stop_hit[link]) ctx_next[link][`XT_CTX_STATE] = `XT_TSTATE_OFF;

      // Clear state and status on reset
      if (!rst_n) begin
        ctx_next[link][`XT_CTX_STATE]  = `XT_TSTATE_OFF;
        ctx_next[link][`XT_CTX_CLOCK]  = 1'b0;
        ctx_next[link][`XT_CTX_KLOCK]  = 1'b0;
        ctx_next[link][`XT_CTX_COARSE] = 1'b0;
        ctx_next[link][`XT_CTX_CN0]    = 16'd0;
      end
    end
  end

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

  // Export state and status of every link
  genvar index;
  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_link
      assign link_state[index*`XT_TSTATE_W+:`XT_TSTATE_W] = ctx_reg[index][`XT_CTX_STATE];
      assign link_status[index*`XT_TRK_STATUS_W+:`XT_TRK_STATUS_W] = {
        ctx_reg[index][`XT_CTX_CN0],
        ctx_reg[index][`XT_CTX_COARSE],
        ctx_reg[index][`XT_CTX_KLOCK],
        ctx_reg[index][`XT_CTX_CLOCK]
      };
    end
  endgenerate

endmodule
