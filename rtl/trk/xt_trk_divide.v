// Saturating fraction quotient
module xt_trk_divide #(
    parameter VALUE_W = 36,
    parameter FRACTION_W = 15
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [   VALUE_W-1:0] s_numerator,
    input  wire [   VALUE_W-1:0] s_denominator,
    output reg                   done,
    output wire [FRACTION_W-1:0] m_quotient
);

  localparam REM_W = VALUE_W + 1;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] LAST_STEP = FRACTION_W;

  reg busy_reg;
  reg [COUNT_W-1:0] step_reg;
  reg [REM_W-1:0] remainder_reg;
  reg [VALUE_W-1:0] denominator_reg;
  reg [FRACTION_W:0] quotient_reg;

  // Sequence the integer bit and the fraction bits
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= {COUNT_W{1'b0}};
      done     <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= {COUNT_W{1'b0}};
      end else if (busy_reg) begin
        step_reg <= step_reg + 1'b1;
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
          done     <= 1'b1;
        end
      end
    end
  end

  // Shift and subtract, one quotient bit per cycle
  // The remainder is kept already doubled, so no shift select sits before the subtract.
  wire [REM_W:0] trial = {1'b0, remainder_reg} - {2'b00, denominator_reg};
  wire fits = !trial[REM_W];
  wire [VALUE_W-1:0] kept = fits ? trial[VALUE_W-1:0] : remainder_reg[VALUE_W-1:0];

  always @(posedge clk) begin
    if (start) begin
      remainder_reg   <= {1'b0, s_numerator};
      denominator_reg <= s_denominator;
    end else if (busy_reg) begin
      remainder_reg <= {kept, 1'b0};
      quotient_reg  <= {quotient_reg[FRACTION_W-1:0], fits};
    end
  end

  // Saturate when the integer bit is set
  assign m_quotient = quotient_reg[FRACTION_W] ? {FRACTION_W{1'b1}} : quotient_reg[FRACTION_W-1:0];

endmodule
