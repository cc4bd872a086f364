// Serial aiding product
module xt_trk_multiply (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [31:0] s_signed,
    input  wire [31:0] s_unsigned,
    output reg         done,
    output wire [32:0] m_high
);

  localparam WORD_W = 32;
  localparam ACC_W = 34;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] LAST_STEP = 5'd31;

  reg busy_reg;
  reg [COUNT_W-1:0] step_reg;
  reg signed [WORD_W-1:0] multiplicand_reg;
  reg [WORD_W-1:0] multiplier_reg;
  reg signed [ACC_W-1:0] acc_reg;

  // Sequence one partial product per cycle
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

  // Add the multiplicand for each set bit and shift the dropped bits out
  wire signed [ACC_W-1:0] addend = multiplier_reg[0] ?
      {{(ACC_W - WORD_W) {multiplicand_reg[WORD_W-1]}}, multiplicand_reg} : {ACC_W{1'b0}};
  wire signed [ACC_W-1:0] acc_sum = acc_reg + addend;

  always @(posedge clk) begin
    if (start) begin
      multiplicand_reg <= s_signed;
      multiplier_reg   <= s_unsigned;
      acc_reg          <= {ACC_W{1'b0}};
    end else if (busy_reg) begin
      multiplier_reg <= multiplier_reg >> 1;
      acc_reg        <= acc_sum >>> 1;
    end
  end

  assign m_high = acc_reg[WORD_W:0];

endmodule
