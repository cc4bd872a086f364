// Transform engine twiddle generator
`include "xt_defs.vh"

module xt_fft_twiddle #(
    parameter LOG2_MAX = `XT_FFT_LOG2_MAX,
    parameter STAGE    = 1,
    parameter INDEX_W  = LOG2_MAX - STAGE
) (
    input  wire               clk,
    input  wire [INDEX_W-1:0] s_index,
    output wire [       16:0] m_re,
    output wire [       16:0] m_im
);

  // The table holds the 16,384-point circle whatever the largest transform,
  // so a smaller engine steps through it with a stride.
  localparam CIRCLE_LOG2 = 14;
  localparam ANGLE_W = CIRCLE_LOG2 - 1;
  localparam STRIDE_LOG2 = ANGLE_W - INDEX_W;

  wire [ANGLE_W-1:0] angle;
  reg                mirror_reg;
  reg                rotate_reg;
  reg  [       16:0] re_reg;
  reg  [       16:0] im_reg;
  wire [       31:0] rdata;

  // Place the index on the 16,384-point circle
  generate
    if (STRIDE_LOG2 == 0) begin : g_full
      assign angle = s_index;
    end else begin : g_scaled
      assign angle = {s_index, {STRIDE_LOG2{1'b0}}};
    end
  endgenerate

  // Fold the quadrant into the first octant
  wire [11:0] offset = angle[11:0];
  wire        mirror = offset > 12'd2048;
  wire [11:0] addr = mirror ? (~offset + 1'b1) : offset;

  xt_fft_twiddle_rom u_rom (
      .clk  (clk),
      .addr (addr),
      .rdata(rdata)
  );

  always @(posedge clk) begin
    mirror_reg <= mirror;
    rotate_reg <= angle[12];
  end

  // Unfold into the twiddle cos - j sin, times -j in the second quadrant
  wire [16:0] cos_value = {1'b0, mirror_reg ? rdata[15:0] : rdata[31:16]};
  wire [16:0] sin_value = {1'b0, mirror_reg ? rdata[31:16] : rdata[15:0]};

  always @(posedge clk) begin
    re_reg <= rotate_reg ? -sin_value : cos_value;
    im_reg <= rotate_reg ? -cos_value : -sin_value;
  end

  assign m_re = re_reg;
  assign m_im = im_reg;

endmodule
