// Sample component requantizer
`include "xt_defs.vh"

module xt_ingress_quant (
    input  wire [ `XT_SAMPLE_W-1:0] x,
    input  wire [              2:0] shift,
    output reg  [`XT_QSAMPLE_W-1:0] q,
    output reg                      sat
);

  localparam SUM_W = `XT_SAMPLE_W + 1;
  localparam signed [SUM_W-1:0] Q_MAX = 7;
  localparam signed [SUM_W-1:0] Q_MIN = -7;

  reg signed [SUM_W-1:0] wide;
  reg signed [SUM_W-1:0] rounded;

  always @(*) begin
    // Add half an output step, then shift
    wide = {x[`XT_SAMPLE_W-1], x};
    case (shift)
      3'd0: rounded = wide;
      3'd1: rounded = (wide + 9'sd1) >>> 1;
      3'd2: rounded = (wide + 9'sd2) >>> 2;
      3'd3: rounded = (wide + 9'sd4) >>> 3;
      default: rounded = (wide + 9'sd8) >>> 4;
    endcase

    // Clip to the symmetric 4-bit range
    sat = (rounded > Q_MAX) || (rounded < Q_MIN);
    if (rounded > Q_MAX) q = 4'sd7;
    else if (rounded < Q_MIN) q = -4'sd7;
    else q = rounded[`XT_QSAMPLE_W-1:0];
  end

endmodule
