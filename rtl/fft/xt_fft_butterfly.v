// Transform engine butterfly and twiddle
`include "xt_defs.vh"

module xt_fft_butterfly #(
    parameter LOG2_MAX = `XT_FFT_LOG2_MAX,
    parameter STAGE    = 1,
    parameter IN_W     = STAGE + 16,
    parameter OUT_W    = STAGE + 17
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    input  wire               s_first,
    input  wire               s_last,
    input  wire [ 2*IN_W-1:0] s_upper,
    input  wire [ 2*IN_W-1:0] s_lower,
    output wire               m_valid,
    output wire               m_first,
    output wire               m_last,
    output wire [2*OUT_W-1:0] m_upper,
    output wire [2*OUT_W-1:0] m_lower
);

  // Cycles from the butterfly input to the stage output
  localparam LAST_MULTIPLY = LOG2_MAX - 2;
  localparam ROTATE = LOG2_MAX - 1;
  localparam LATENCY = (STAGE <= LAST_MULTIPLY) ? 6 : (STAGE == ROTATE) ? 2 : 1;
  localparam MARK_W = 3;

  wire [IN_W-1:0] upper_re = s_upper[2*IN_W-1:IN_W];
  wire [IN_W-1:0] upper_im = s_upper[IN_W-1:0];
  wire [IN_W-1:0] lower_re = s_lower[2*IN_W-1:IN_W];
  wire [IN_W-1:0] lower_im = s_lower[IN_W-1:0];

  reg [OUT_W-1:0] sum_re_reg;
  reg [OUT_W-1:0] sum_im_reg;
  reg [OUT_W-1:0] diff_re_reg;
  reg [OUT_W-1:0] diff_im_reg;
  reg [MARK_W-1:0] marks_reg[0:LATENCY-1];
  integer i;

  // Add and subtract with one bit of growth
  always @(posedge clk) begin
    sum_re_reg  <= {upper_re[IN_W-1], upper_re} + {lower_re[IN_W-1], lower_re};
    sum_im_reg  <= {upper_im[IN_W-1], upper_im} + {lower_im[IN_W-1], lower_im};
    diff_re_reg <= {upper_re[IN_W-1], upper_re} - {lower_re[IN_W-1], lower_re};
    diff_im_reg <= {upper_im[IN_W-1], upper_im} - {lower_im[IN_W-1], lower_im};
  end

  // Carry the beat marks
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LATENCY; i = i + 1) begin
        marks_reg[i] <= {MARK_W{1'b0}};
      end
    end else begin
      marks_reg[0] <= {s_valid, s_valid && s_first, s_valid && s_last};
      for (i = 1; i < LATENCY; i = i + 1) begin
        marks_reg[i] <= marks_reg[i-1];
      end
    end
  end

  assign m_valid = marks_reg[LATENCY-1][2];
  assign m_first = marks_reg[LATENCY-1][1];
  assign m_last  = marks_reg[LATENCY-1][0];

  generate
    if (STAGE <= LAST_MULTIPLY) begin : g_multiply
      localparam INDEX_W = LOG2_MAX - STAGE;
      reg  [INDEX_W-1:0] index_reg;
      wire [INDEX_W-1:0] index_now = (s_valid && s_first) ? {INDEX_W{1'b0}} : index_reg;
      wire [       16:0] tw_re;
      wire [       16:0] tw_im;
      reg  [  OUT_W-1:0] align_re_reg;
      reg  [  OUT_W-1:0] align_im_reg;
      reg  [2*OUT_W-1:0] upper_reg                                                      [0:4];
      wire [  OUT_W-1:0] product_re;
      wire [  OUT_W-1:0] product_im;

      // Count the position inside the sub-transform
      always @(posedge clk) begin
        if (!rst_n) begin
          index_reg <= {INDEX_W{1'b0}};
        end else begin
          index_reg <= index_now + 1'b1;
        end
      end

      xt_fft_twiddle #(
          .LOG2_MAX(LOG2_MAX),
          .STAGE(STAGE)
      ) u_twiddle (
          .clk(clk),
          .s_index(index_now),
          .m_re(tw_re),
          .m_im(tw_im)
      );

      // Wait one cycle for the twiddle table
      always @(posedge clk) begin
        align_re_reg <= diff_re_reg;
        align_im_reg <= diff_im_reg;
      end

      xt_fft_cmul #(
          .DATA_W(OUT_W)
      ) u_cmul (
          .clk(clk),
          .s_re(align_re_reg),
          .s_im(align_im_reg),
          .s_tw_re(tw_re),
          .s_tw_im(tw_im),
          .m_re(product_re),
          .m_im(product_im)
      );

      // Delay the upper path to match
      always @(posedge clk) begin
        upper_reg[0] <= {sum_re_reg, sum_im_reg};
        for (i = 1; i < 5; i = i + 1) begin
          upper_reg[i] <= upper_reg[i-1];
        end
      end

      assign m_upper = upper_reg[4];
      assign m_lower = {product_re, product_im};
    end else if (STAGE == ROTATE) begin : g_rotate
      reg               rotate_reg;
      reg [2*OUT_W-1:0] upper_reg;
      reg [  OUT_W-1:0] lower_re_reg;
      reg [  OUT_W-1:0] lower_im_reg;

      // Rotate every second point by -j
      always @(posedge clk) begin
        if (!rst_n) begin
          rotate_reg <= 1'b0;
        end else begin
          rotate_reg <= !(s_valid && s_first) && !rotate_reg;
        end
      end

      always @(posedge clk) begin
        upper_reg    <= {sum_re_reg, sum_im_reg};
        lower_re_reg <= rotate_reg ? diff_im_reg : diff_re_reg;
        lower_im_reg <= rotate_reg ? -diff_re_reg : diff_im_reg;
      end

      assign m_upper = upper_reg;
      assign m_lower = {lower_re_reg, lower_im_reg};
    end else begin : g_plain
      assign m_upper = {sum_re_reg, sum_im_reg};
      assign m_lower = {diff_re_reg, diff_im_reg};
    end
  endgenerate

endmodule
