// Transform engine complex multiplier
module xt_fft_cmul #(
    parameter DATA_W = 18
) (
    input  wire              clk,
    input  wire [DATA_W-1:0] s_re,
    input  wire [DATA_W-1:0] s_im,
    input  wire [      16:0] s_tw_re,
    input  wire [      16:0] s_tw_im,
    output wire [DATA_W-1:0] m_re,
    output wire [DATA_W-1:0] m_im
);

  localparam PART_W = DATA_W + 9;
  localparam PROD_W = DATA_W + 17;
  localparam SUM_W = DATA_W + 18;
  localparam KEEP_W = SUM_W - 14;

  reg signed  [PART_W-1:0] rr_high_reg;
  reg signed  [PART_W-1:0] rr_low_reg;
  reg signed  [PART_W-1:0] ii_high_reg;
  reg signed  [PART_W-1:0] ii_low_reg;
  reg signed  [PART_W-1:0] ri_high_reg;
  reg signed  [PART_W-1:0] ri_low_reg;
  reg signed  [PART_W-1:0] ir_high_reg;
  reg signed  [PART_W-1:0] ir_low_reg;
  reg         [PROD_W-1:0] rr_reg;
  reg         [PROD_W-1:0] ii_reg;
  reg         [PROD_W-1:0] ri_reg;
  reg         [PROD_W-1:0] ir_reg;
  reg         [KEEP_W-1:0] re_sum_reg;
  reg         [KEEP_W-1:0] im_sum_reg;
  reg         [DATA_W-1:0] re_reg;
  reg         [DATA_W-1:0] im_reg;

  wire signed [PART_W-1:0] data_re = $signed({{9{s_re[DATA_W-1]}}, s_re});
  wire signed [PART_W-1:0] data_im = $signed({{9{s_im[DATA_W-1]}}, s_im});
  wire signed [PART_W-1:0] tw_re_high = $signed({{(PART_W - 9) {s_tw_re[16]}}, s_tw_re[16:8]});
  wire signed [PART_W-1:0] tw_re_low = $signed({{(PART_W - 8) {1'b0}}, s_tw_re[7:0]});
  wire signed [PART_W-1:0] tw_im_high = $signed({{(PART_W - 9) {s_tw_im[16]}}, s_tw_im[16:8]});
  wire signed [PART_W-1:0] tw_im_low = $signed({{(PART_W - 8) {1'b0}}, s_tw_im[7:0]});

  // Multiply by the twiddle bytes
  always @(posedge clk) begin
    rr_high_reg <= data_re * tw_re_high;
    rr_low_reg  <= data_re * tw_re_low;
    ii_high_reg <= data_im * tw_im_high;
    ii_low_reg  <= data_im * tw_im_low;
    ri_high_reg <= data_re * tw_im_high;
    ri_low_reg  <= data_re * tw_im_low;
    ir_high_reg <= data_im * tw_re_high;
    ir_low_reg  <= data_im * tw_re_low;
  end

  // Add the byte products
  always @(posedge clk) begin
    rr_reg <= {rr_high_reg, 8'd0} + {{8{rr_low_reg[PART_W-1]}}, rr_low_reg};
    ii_reg <= {ii_high_reg, 8'd0} + {{8{ii_low_reg[PART_W-1]}}, ii_low_reg};
    ri_reg <= {ri_high_reg, 8'd0} + {{8{ri_low_reg[PART_W-1]}}, ri_low_reg};
    ir_reg <= {ir_high_reg, 8'd0} + {{8{ir_low_reg[PART_W-1]}}, ir_low_reg};
  end

  // Form the real and imaginary sums, keeping the rounding bit and above
  wire [SUM_W-1:0] re_sum = {rr_reg[PROD_W-1], rr_reg} - {ii_reg[PROD_W-1], ii_reg};
  wire [SUM_W-1:0] im_sum = {ri_reg[PROD_W-1], ri_reg} + {ir_reg[PROD_W-1], ir_reg};

  always @(posedge clk) begin
    re_sum_reg <= re_sum[SUM_W-1:14];
    im_sum_reg <= im_sum[SUM_W-1:14];
  end

  // Round half up by 15 bits. The result always fits the data width, because
  // the twiddle magnitude is at most one.
  wire [KEEP_W-1:0] re_round = {re_sum_reg[KEEP_W-1], re_sum_reg[KEEP_W-1:1]} + {{(KEEP_W - 1) {1'b0}}, re_sum_reg[0]};
  wire [KEEP_W-1:0] im_round = {im_sum_reg[KEEP_W-1], im_sum_reg[KEEP_W-1:1]} + {{(KEEP_W - 1) {1'b0}}, im_sum_reg[0]};

  always @(posedge clk) begin
    re_reg <= re_round[DATA_W-1:0];
    im_reg <= im_round[DATA_W-1:0];
  end

  assign m_re = re_reg;
  assign m_im = im_reg;

endmodule
