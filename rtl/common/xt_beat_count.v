// Frame beat counter
`include "xt_defs.vh"

module xt_beat_count #(
    parameter BEAT_W = `XT_LOG2N_MAX
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                   start,
    input wire [`XT_LOG2N_W-1:0] log2n,

    output wire              valid,
    output wire              first,
    output wire              last,
    output wire [BEAT_W-1:0] beat
);

  reg valid_reg;
  reg first_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] end_reg;

  assign valid = valid_reg;
  assign first = first_reg;
  assign last  = (beat_reg == end_reg);
  assign beat  = beat_reg;

  // Run for 2^log2n beats from start
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= 1'b0;
      first_reg <= 1'b0;
    end else if (start) begin
      valid_reg <= 1'b1;
      first_reg <= 1'b1;
    end else begin
      valid_reg <= valid_reg && !last;
      first_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      beat_reg <= {BEAT_W{1'b0}};
      end_reg  <= ({{(BEAT_W - 1) {1'b0}}, 1'b1} << log2n) - 1'b1;
    end else begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

endmodule
