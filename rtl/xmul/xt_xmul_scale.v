// Product scaling from the spectrum records
`include "xt_defs.vh"

module xt_xmul_scale (
    input wire clk,

    input wire                      load,
    input wire [   `XT_LOG2K_W-1:0] s_log2kp,
    input wire [4*`XT_FR_EXP_W-1:0] s_x_exp,
    input wire [          4*16-1:0] s_x_max,
    input wire [  `XT_FR_EXP_W-1:0] s_h_exp,
    input wire [              15:0] s_h_max,

    output wire [         4*5-1:0] m_align,
    output wire [             5:0] m_shift,
    output wire [`XT_FR_EXP_W-1:0] m_exp
);

  localparam EXP_W = `XT_FR_EXP_W;
  localparam SHIFT_W = 5;
  localparam [SHIFT_W-1:0] ALIGN_MAX = 5'd16;
  localparam [5:0] FULL_SCALE_BITS = 6'd14;

  // Highest set bit, counted from one
  function automatic [SHIFT_W-1:0] bit_count(input [17:0] value);
    integer b;
    begin
      bit_count = {SHIFT_W{1'b0}};
      for (b = 0; b < 18; b = b + 1) if (value[b]) bit_count = b[SHIFT_W-1:0] + 1'b1;
    end
  endfunction

  reg signed [EXP_W-1:0] x_exp_reg[0:3];
  reg [15:0] x_max_reg[0:3];
  reg signed [EXP_W-1:0] h_exp_reg;
  reg [15:0] h_max_reg;
  reg signed [EXP_W-1:0] max01_reg;
  reg signed [EXP_W-1:0] max23_reg;
  reg [SHIFT_W-1:0] h_bits_reg;
  reg signed [EXP_W-1:0] top_exp_reg;
  reg [SHIFT_W-1:0] align_reg[0:3];
  reg [EXP_W-1:0] base_exp_reg;
  reg [16:0] max_pre_reg[0:3];
  reg [15:0] max_round_reg[0:3];
  reg [16:0] pair01_reg;
  reg [16:0] pair23_reg;
  reg [17:0] bound_reg;
  reg [SHIFT_W-1:0] z_bits_reg;
  reg [5:0] shift_reg;
  reg [EXP_W-1:0] exp_reg;
  integer i;

  // Take the records, unused terms at the lowest exponent
  always @(posedge clk) begin
    if (load) begin
      for (i = 0; i < 4; i = i + 1) begin
        if (i < (1 << s_log2kp)) begin
          x_exp_reg[i] <= $signed(s_x_exp[i*EXP_W+:EXP_W]);
          x_max_reg[i] <= s_x_max[i*16+:16];
        end else begin
          x_exp_reg[i] <= $signed({1'b1, {(EXP_W - 1) {1'b0}}});
          x_max_reg[i] <= 16'd0;
        end
      end
      h_exp_reg <= $signed(s_h_exp);
      h_max_reg <= s_h_max;
    end
  end

  // Find the largest exponent
  always @(posedge clk) begin
    max01_reg   <= (x_exp_reg[0] > x_exp_reg[1]) ? x_exp_reg[0] : x_exp_reg[1];
    max23_reg   <= (x_exp_reg[2] > x_exp_reg[3]) ? x_exp_reg[2] : x_exp_reg[3];
    h_bits_reg  <= bit_count({2'b00, h_max_reg});
    top_exp_reg <= (max01_reg > max23_reg) ? max01_reg : max23_reg;
  end

  // Alignment shifts
  wire [EXP_W:0] gap[0:3];
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_gap
      assign gap[g] = {top_exp_reg[EXP_W-1], top_exp_reg} - {x_exp_reg[g][EXP_W-1], x_exp_reg[g]};
    end
  endgenerate

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      align_reg[i] <= (gap[i] > {4'b0, ALIGN_MAX}) ? ALIGN_MAX : gap[i][SHIFT_W-1:0];
    end
    base_exp_reg <= $unsigned(top_exp_reg + h_exp_reg);
  end

  // Bound of the fused sum
  wire [17:0] max_sum[0:3];
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_max_sum
      assign max_sum[g] = {1'b0, max_pre_reg[g]} + 18'd1;
    end
  endgenerate

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      max_pre_reg[i] <= (align_reg[i] == 0) ? {x_max_reg[i], 1'b0} :
          {1'b0, x_max_reg[i]} >> (align_reg[i] - 1'b1);
      max_round_reg[i] <= max_sum[i][16:1];
    end
    pair01_reg <= {1'b0, max_round_reg[0]} + {1'b0, max_round_reg[1]};
    pair23_reg <= {1'b0, max_round_reg[2]} + {1'b0, max_round_reg[3]};
    bound_reg  <= {1'b0, pair01_reg} + {1'b0, pair23_reg};
    z_bits_reg <= bit_count(bound_reg);
  end

  // Product shift and exponent
  wire [5:0] product_bits = {1'b0, z_bits_reg} + {1'b0, h_bits_reg};
  wire [5:0] product_excess = product_bits - FULL_SCALE_BITS;

  always @(posedge clk) begin
    shift_reg <= (product_bits > FULL_SCALE_BITS) ? product_excess : 6'd0;
    exp_reg   <= base_exp_reg + {{(EXP_W - 6) {1'b0}}, shift_reg};
  end

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_align
      assign m_align[g*SHIFT_W+:SHIFT_W] = align_reg[g];
    end
  endgenerate

  assign m_shift = shift_reg;
  assign m_exp   = exp_reg;

endmodule
