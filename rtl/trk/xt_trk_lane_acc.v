// Correlator lane accumulator
`include "xt_defs.vh"

module xt_trk_lane_acc (
    input wire clk,
    input wire rst_n,

    input wire signed [15:0] sample,
    input wire signed [13:0] replica,

    input wire       product_valid,
    input wire       product_first,
    input wire       product_dump,
    input wire       carry_valid,
    input wire       carry_first,
    input wire [3:0] log2t,
    input wire       round_valid,

    output wire signed [`XT_TRK_MEAN_W-1:0] mean
);

  localparam ACC_W = `XT_TRK_ACC_W;
  localparam HALF_W = ACC_W / 2;
  localparam PRODUCT_W = 30;
  localparam MEAN_W = `XT_TRK_MEAN_W;
  localparam SHIFT_W = MEAN_W + 1;
  localparam LOW_SKIP = `XT_TRK_LOG2TP_MIN - 1;

  reg signed [    PRODUCT_W-1:0] product_reg;
  reg        [       HALF_W-1:0] low_reg;
  reg                            carry_reg;
  reg        [       HALF_W-1:0] upper_reg;
  reg        [       HALF_W-1:0] high_reg;
  reg        [HALF_W-1:LOW_SKIP] dump_low_reg;
  reg        [      SHIFT_W-1:0] shifted_reg;
  reg        [       MEAN_W-1:0] mean_reg;

  // Multiply by the replica
  always @(posedge clk) begin
    product_reg <= sample * replica;
  end

  // Add the lower half, and keep the carry and the upper half of the product
  wire [ ACC_W-1:0] product_wide = {{(ACC_W - PRODUCT_W) {product_reg[PRODUCT_W-1]}}, product_reg};
  wire [HALF_W-1:0] low_base = product_first ? {HALF_W{1'b0}} : low_reg;
  wire [  HALF_W:0] low_sum = {1'b0, low_base} + {1'b0, product_wide[HALF_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      low_reg   <= {HALF_W{1'b0}};
      carry_reg <= 1'b0;
      upper_reg <= {HALF_W{1'b0}};
    end else if (product_valid) begin
      low_reg   <= low_sum[HALF_W-1:0];
      carry_reg <= low_sum[HALF_W];
      upper_reg <= product_wide[ACC_W-1:HALF_W];
    end
  end

  // Keep the lower half of the dump's sum. A slot closed without a sample
  // dumps the sum as it stands.
  always @(posedge clk) begin
    if (product_dump) begin
      dump_low_reg <= product_valid ? low_sum[HALF_W-1:LOW_SKIP] : low_reg[HALF_W-1:LOW_SKIP];
    end
  end

  // Add the upper half one cycle later
  wire [HALF_W-1:0] high_base = carry_first ? {HALF_W{1'b0}} : high_reg;

  always @(posedge clk) begin
    if (!rst_n) high_reg <= {HALF_W{1'b0}};
    else if (carry_valid) high_reg <= high_base + upper_reg + {{(HALF_W - 1) {1'b0}}, carry_reg};
  end

  // Shift the sum by t - 1, then round off the last bit
  wire [ACC_W-LOW_SKIP-2:0] sum = {high_reg[HALF_W-2:0], dump_low_reg};

  always @(posedge clk) begin
    case (log2t)
      4'd9:    shifted_reg <= sum[1+SHIFT_W-1:1];
      4'd10:   shifted_reg <= sum[2+SHIFT_W-1:2];
      4'd11:   shifted_reg <= sum[3+SHIFT_W-1:3];
      4'd12:   shifted_reg <= sum[4+SHIFT_W-1:4];
      4'd13:   shifted_reg <= sum[5+SHIFT_W-1:5];
      4'd14:   shifted_reg <= sum[6+SHIFT_W-1:6];
      4'd15:   shifted_reg <= sum[7+SHIFT_W-1:7];
      default: shifted_reg <= sum[SHIFT_W-1:0];
    endcase
  end

  // Hold the mean of a dump until the next one
  always @(posedge clk) begin
    if (round_valid) mean_reg <= shifted_reg[SHIFT_W-1:1] + {{(MEAN_W - 1) {1'b0}}, shifted_reg[0]};
  end

  assign mean = mean_reg;

endmodule
