// Code length reduction
`include "xt_defs.vh"

module xt_trk_modl #(
    parameter VALUE_W = 50
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [   VALUE_W-1:0] value,
    input  wire [`XT_CODE_W-1:0] length,
    output wire                  done,
    output wire [`XT_CODE_W-1:0] result
);

  localparam COUNT_W = 6;
  localparam REM_W = `XT_CODE_W;
  localparam [COUNT_W-1:0] LAST_STEP = VALUE_W - 1;

  reg [VALUE_W-1:0] value_reg;
  reg [REM_W-1:0] rem_reg;
  reg [`XT_CODE_W-1:0] length_reg;
  reg [COUNT_W-1:0] count_reg;
  reg busy_reg;
  reg done_reg;

  // Shift in one bit and subtract the length when it fits
  wire [REM_W:0] shifted = {rem_reg, value_reg[VALUE_W-1]};
  wire [REM_W+1:0] difference = {1'b0, shifted} - {2'b00, length_reg};
  wire fits = !difference[REM_W+1];
  wire [REM_W-1:0] rem_next = fits ? difference[REM_W-1:0] : shifted[REM_W-1:0];

  // Count the steps
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= {COUNT_W{1'b0}};
      end else if (busy_reg) begin
        count_reg <= count_reg + 1'b1;
        if (count_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  // Hold the operands and the remainder
  always @(posedge clk) begin
    if (start) begin
      value_reg  <= value;
      length_reg <= length;
      rem_reg    <= {REM_W{1'b0}};
    end else if (busy_reg) begin
      value_reg <= {value_reg[VALUE_W-2:0], 1'b0};
      rem_reg   <= rem_next;
    end
  end

  assign done   = done_reg;
  assign result = rem_reg;

endmodule
