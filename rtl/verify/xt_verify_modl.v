// Serial reduction modulo the code length
`include "xt_defs.vh"

module xt_verify_modl (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [          27:0] value,
    input  wire [`XT_CODE_W-1:0] length,
    output wire                  busy,
    output wire                  done,
    output wire [`XT_CODE_W-1:0] result
);

  localparam VALUE_W = 28;
  localparam REM_W = `XT_CODE_W + 1;

  reg [VALUE_W-1:0] value_reg;
  reg [REM_W-1:0] rem_reg;
  reg [4:0] count_reg;
  reg busy_reg;
  reg done_reg;

  // Shift in one bit and subtract the length when it fits
  wire [REM_W:0] shifted = {rem_reg, value_reg[VALUE_W-1]};
  wire [REM_W:0] length_wide = {2'b00, length};
  wire fits = (shifted >= length_wide);
  wire unused_top;
  wire [REM_W:0] reduced = fits ? (shifted - length_wide) : shifted;
  assign unused_top = reduced[REM_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= 5'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= 5'd0;
      end else if (busy_reg) begin
        count_reg <= count_reg + 5'd1;
        if (count_reg == VALUE_W - 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      value_reg <= value;
      rem_reg   <= {REM_W{1'b0}};
    end else if (busy_reg) begin
      value_reg <= {value_reg[VALUE_W-2:0], 1'b0};
      rem_reg   <= reduced[REM_W-1:0];
    end
  end

  assign busy   = busy_reg;
  assign done   = done_reg;
  assign result = rem_reg[`XT_CODE_W-1:0];

endmodule
