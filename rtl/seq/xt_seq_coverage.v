// Search coverage per step
`include "xt_defs.vh"

module xt_seq_coverage (
    input  wire [    `XT_F_W-1:0] f,
    input  wire [  `XT_NTH_W-1:0] nth,
    input  wire [`XT_LOG2N_W-1:0] log2n,
    input  wire [`XT_LOG2P_W-1:0] log2p,
    output reg  [            4:0] segments,
    output reg  [            4:0] fold_segments,
    output wire [           19:0] coverage,
    output wire [           19:0] fold_coverage
);

  // Twice the fold factor
  wire [5:0] double_p = 6'd2 << log2p;

  // Count the covered segments without folding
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

  // Count them at the job's fold factor, F - 2P for P of 2 or 4 and Nth of 1 or 2
  wire [4:0] fold_left = f[4:0] - double_p[4:0];
  always @(*) begin
    if (log2p == 2'd0) fold_segments = segments;
    else if (log2p <= `XT_LOG2P_MAX && nth >= 3'd1 && nth <= 3'd2 && f > double_p && f <= 6'd32)
      fold_segments = fold_left;
    else fold_segments = 5'd0;
  end

  assign coverage = {15'd0, segments} << log2n;
  assign fold_coverage = {15'd0, fold_segments} << log2n;

endmodule
