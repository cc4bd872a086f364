// Leading-one logarithm
module xt_trk_log2 #(
    parameter VALUE_W = 36
) (
    input  wire               clk,
    input  wire [VALUE_W-1:0] s_value,
    output wire [        9:0] m_log
);

  localparam POS_W = 6;
  localparam FRAC_W = 4;
  localparam WIDE_W = (1 << POS_W) + FRAC_W - 1;

  reg [VALUE_W-1:0] value_reg;
  reg [POS_W-1:0] position_reg;
  reg [POS_W+FRAC_W-1:0] log_reg;

  // Find the leading one
  reg [POS_W-1:0] position;
  integer b;
  always @(*) begin
    position = {POS_W{1'b0}};
    for (b = 1; b < VALUE_W; b = b + 1) begin
      if (s_value[b]) position = b[POS_W-1:0];
    end
  end

  always @(posedge clk) begin
    value_reg    <= s_value;
    position_reg <= position;
  end

  // Take the four bits below it
  // Zeros above the value cover every position the register can hold, so the
  // window never passes the end of the vector.
  wire [WIDE_W-1:0] wide = {{(WIDE_W - VALUE_W - FRAC_W) {1'b0}}, value_reg, {FRAC_W{1'b0}}};
  wire [FRAC_W-1:0] fraction = wide[{1'b0, position_reg}+:FRAC_W];

  always @(posedge clk) begin
    log_reg <= {position_reg, fraction};
  end

  assign m_log = log_reg;

endmodule
