// Fusion and conjugate product of one lane
module xt_xmul_lane (
    input wire clk,

    input wire [4*32-1:0] s_x,
    input wire [  32-1:0] s_h,
    input wire [ 4*5-1:0] s_align,
    input wire [     3:0] s_term_enable,
    input wire [     5:0] s_shift,

    output wire [31:0] m_data
);

  localparam COMP_W = 16;
  localparam PRE_W = COMP_W + 1;
  localparam PAIR_W = COMP_W + 1;
  localparam FUSED_W = COMP_W + 2;
  localparam MULT_W = FUSED_W + COMP_W;
  localparam PRODUCT_W = MULT_W + 1;
  localparam PPRE_W = PRODUCT_W + 1;
  localparam signed [PRE_W-1:0] PRE_HALF = 1;
  localparam signed [PPRE_W-1:0] PPRE_HALF = 1;

  integer i;

  // Register the returning words
  reg signed [COMP_W-1:0] x_re_reg[0:3];
  reg signed [COMP_W-1:0] x_im_reg[0:3];
  reg [31:0] h_reg[0:4];

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      x_re_reg[i] <= $signed(s_x[i*32+16+:COMP_W]);
      x_im_reg[i] <= $signed(s_x[i*32+:COMP_W]);
    end
    h_reg[0] <= s_h;
    for (i = 1; i < 5; i = i + 1) h_reg[i] <= h_reg[i-1];
  end

  // Shift each term toward the largest exponent, keeping one fraction bit
  // for the rounding
  reg signed [PRE_W-1:0] pre_re_reg[0:3];
  reg signed [PRE_W-1:0] pre_im_reg[0:3];

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      if (!s_term_enable[i]) begin
        pre_re_reg[i] <= {PRE_W{1'b0}};
        pre_im_reg[i] <= {PRE_W{1'b0}};
      end else begin
        pre_re_reg[i] <= $signed({x_re_reg[i], 1'b0}) >>> s_align[i*5+:5];
        pre_im_reg[i] <= $signed({x_im_reg[i], 1'b0}) >>> s_align[i*5+:5];
      end
    end
  end

  // Round the aligned terms
  reg signed [COMP_W-1:0] aligned_re_reg[0:3];
  reg signed [COMP_W-1:0] aligned_im_reg[0:3];
  wire signed [PRE_W-1:0] half_re[0:3];
  wire signed [PRE_W-1:0] half_im[0:3];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_round
      assign half_re[g] = pre_re_reg[g] + PRE_HALF;
      assign half_im[g] = pre_im_reg[g] + PRE_HALF;
    end
  endgenerate

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      aligned_re_reg[i] <= $signed(half_re[i][PRE_W-1:1]);
      aligned_im_reg[i] <= $signed(half_im[i][PRE_W-1:1]);
    end
  end

  // Fuse the terms
  reg signed [ PAIR_W-1:0] pair01_re_reg;
  reg signed [ PAIR_W-1:0] pair01_im_reg;
  reg signed [ PAIR_W-1:0] pair23_re_reg;
  reg signed [ PAIR_W-1:0] pair23_im_reg;
  reg signed [FUSED_W-1:0] fused_re_reg;
  reg signed [FUSED_W-1:0] fused_im_reg;

  always @(posedge clk) begin
    pair01_re_reg <= aligned_re_reg[0] + aligned_re_reg[1];
    pair01_im_reg <= aligned_im_reg[0] + aligned_im_reg[1];
    pair23_re_reg <= aligned_re_reg[2] + aligned_re_reg[3];
    pair23_im_reg <= aligned_im_reg[2] + aligned_im_reg[3];
    fused_re_reg  <= pair01_re_reg + pair23_re_reg;
    fused_im_reg  <= pair01_im_reg + pair23_im_reg;
  end

  // Multiply by the conjugate replica
  wire signed [FUSED_W-1:0] h_re = $signed({{(FUSED_W - COMP_W) {h_reg[4][31]}}, h_reg[4][31:16]});
  wire signed [FUSED_W-1:0] h_im = $signed({{(FUSED_W - COMP_W) {h_reg[4][15]}}, h_reg[4][15:0]});
  reg signed [MULT_W-1:0] zr_hr_reg;
  reg signed [MULT_W-1:0] zi_hi_reg;
  reg signed [MULT_W-1:0] zi_hr_reg;
  reg signed [MULT_W-1:0] zr_hi_reg;
  reg signed [PRODUCT_W-1:0] product_re_reg;
  reg signed [PRODUCT_W-1:0] product_im_reg;

  always @(posedge clk) begin
    zr_hr_reg <= fused_re_reg * h_re;
    zi_hi_reg <= fused_im_reg * h_im;
    zi_hr_reg <= fused_im_reg * h_re;
    zr_hi_reg <= fused_re_reg * h_im;
    product_re_reg <= zr_hr_reg + zi_hi_reg;
    product_im_reg <= zi_hr_reg - zr_hi_reg;
  end

  // Scale the product to 16 bits
  reg signed [PPRE_W-1:0] ppre_re_reg;
  reg signed [PPRE_W-1:0] ppre_im_reg;
  reg [31:0] data_reg;
  wire signed [PPRE_W-1:0] product_re_wide = $signed({product_re_reg, 1'b0});
  wire signed [PPRE_W-1:0] product_im_wide = $signed({product_im_reg, 1'b0});
  wire signed [PPRE_W-1:0] round_re = ppre_re_reg + PPRE_HALF;
  wire signed [PPRE_W-1:0] round_im = ppre_im_reg + PPRE_HALF;

  always @(posedge clk) begin
    ppre_re_reg <= product_re_wide >>> s_shift;
    ppre_im_reg <= product_im_wide >>> s_shift;
    data_reg <= {round_re[COMP_W:1], round_im[COMP_W:1]};
  end

  assign m_data = data_reg;

endmodule
