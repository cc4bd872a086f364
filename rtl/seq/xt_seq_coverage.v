// Search coverage per step
`include "xt_defs.vh"

module xt_seq_coverage (
    input  wire [    `XT_F_W-1:0] f,
    input  wire [  `XT_NTH_W-1:0] nth,
    input  wire [`XT_LOG2N_W-1:0] log2n,
    output reg  [            4:0] segments,
    output wire [           19:0] coverage
);

  // Count the covered segments
  always @(*) begin
    segments = 5'd0;
    if (nth == 3'd4) begin
      if (f >= 6'd5 && f <= 6'd32) segments = f[4:0] - 5'd4;
    end else if (nth >= 3'd1 && nth <= 3'd3) begin
      if (f >= 6'd3 && f <= 6'd32) segments = f[4:0] - 5'd2;
      else if (f == 6'd2 && nth <= 3'd2) segments = 5'd1;
      else if (f == 6'd1 && nth == 3'd1) segments = 5'd1;
    end
  end

  assign coverage = {15'd0, segments} << log2n;

endmodule
