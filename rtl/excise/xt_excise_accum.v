// Power accumulator with a split carry
module xt_excise_accum (
    input wire clk,

    input wire        add_valid,
    input wire        add_first,
    input wire [32:0] add_value,

    output wire [44:0] sum
);

  localparam LOW_W = 24;
  localparam HIGH_W = 21;

  reg [LOW_W-1:0] low_reg;
  reg [HIGH_W-1:0] high_reg;
  reg carry_reg;

  // Add the low part now and its carry into the high part one cycle later
  wire [LOW_W-1:0] low_base = add_first ? {LOW_W{1'b0}} : low_reg;
  wire [LOW_W:0] low_next = {1'b0, low_base} + {1'b0, add_value[LOW_W-1:0]};
  wire [HIGH_W-1:0] high_value = {{(HIGH_W - 9) {1'b0}}, add_value[32:LOW_W]};
  wire [HIGH_W-1:0] high_carry = {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (add_valid) low_reg <= low_next[LOW_W-1:0];
    carry_reg <= add_valid && low_next[LOW_W];
    if (add_valid && add_first) high_reg <= high_value;
    else if (add_valid) high_reg <= high_reg + high_value + high_carry;
    else high_reg <= high_reg + high_carry;
  end

  // Exact in the cycle after the last add
  assign sum = {high_reg + high_carry, low_reg};

endmodule
