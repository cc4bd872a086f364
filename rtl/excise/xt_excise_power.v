// Bin powers of one beat
module xt_excise_power (
    input wire clk,

    input  wire [31:0] s_data0,
    input  wire [31:0] s_data1,
    output wire [31:0] m_power0,
    output wire [31:0] m_power1
);

  // Square the components
  wire signed [15:0] re0 = s_data0[31:16];
  wire signed [15:0] im0 = s_data0[15:0];
  wire signed [15:0] re1 = s_data1[31:16];
  wire signed [15:0] im1 = s_data1[15:0];
  wire signed [31:0] re0_square = re0 * re0;
  wire signed [31:0] im0_square = im0 * im0;
  wire signed [31:0] re1_square = re1 * re1;
  wire signed [31:0] im1_square = im1 * im1;

  // Keep 31 bits of a square: it is at most 2^30
  reg [30:0] sq_re0_reg;
  reg [30:0] sq_im0_reg;
  reg [30:0] sq_re1_reg;
  reg [30:0] sq_im1_reg;

  always @(posedge clk) begin
    sq_re0_reg <= re0_square[30:0];
    sq_im0_reg <= im0_square[30:0];
    sq_re1_reg <= re1_square[30:0];
    sq_im1_reg <= im1_square[30:0];
  end

  // Add the pairs
  reg [31:0] power0_reg;
  reg [31:0] power1_reg;

  always @(posedge clk) begin
    power0_reg <= {1'b0, sq_re0_reg} + {1'b0, sq_im0_reg};
    power1_reg <= {1'b0, sq_re1_reg} + {1'b0, sq_im1_reg};
  end

  assign m_power0 = power0_reg;
  assign m_power1 = power1_reg;

endmodule
