// Fraction quotient by shift and subtract
module xt_verify_frac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [33:0] num,
    input  wire [34:0] den,
    output wire        done,
    output wire [ 7:0] quotient
);

  localparam REM_W = 36;

  reg [REM_W-1:0] rem_reg;
  reg [34:0] den_reg;
  reg [7:0] quot_reg;
  reg [3:0] count_reg;
  reg busy_reg;
  reg done_reg;
  reg zero_reg;

  // Double the remainder and subtract the divisor when it fits
  wire [REM_W-1:0] doubled = {rem_reg[REM_W-2:0], 1'b0};
  wire [REM_W-1:0] den_wide = {1'b0, den_reg};
  wire fits = (doubled >= den_wide);
  wire unused_top = rem_reg[REM_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= 4'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= 4'd0;
      end else if (busy_reg) begin
        count_reg <= count_reg + 4'd1;
        if (count_reg == 4'd7) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rem_reg  <= ({1'b0, num} > den) ? {1'b0, den} : {2'b00, num};
      den_reg  <= den;
      zero_reg <= (den == 35'd0);
      quot_reg <= 8'd0;
    end else if (busy_reg) begin
      rem_reg  <= fits ? (doubled - den_wide) : doubled;
      quot_reg <= {quot_reg[6:0], fits && !zero_reg};
    end
  end

  assign done = done_reg;
  assign quotient = quot_reg;

endmodule
