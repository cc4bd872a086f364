// Code discriminator
module xt_trk_code_error (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [31:0] s_early_i,
    input  wire [31:0] s_early_q,
    input  wire [31:0] s_prompt_i,
    input  wire [31:0] s_prompt_q,
    input  wire [31:0] s_late_i,
    input  wire [31:0] s_late_q,
    output reg         done,
    output wire [15:0] m_error
);

  localparam MEAN_W = 32;
  localparam SHORT_W = 16;
  localparam SHIFT_W = 5;
  localparam EXTENDED_W = (1 << SHIFT_W) + SHORT_W - 1;
  localparam FACTOR_W = 18;
  localparam HALF_W = 8;
  localparam PART_W = FACTOR_W + HALF_W + 1;
  localparam VALUE_W = 36;
  localparam FRACTION_W = 15;

  // Steps after start, one cycle each
  // The four products are issued in steps 3 to 6 and leave the multiplier three steps later.
  localparam STEP_W = 4;
  localparam [STEP_W-1:0] STEP_IDLE = 4'd0;
  localparam [STEP_W-1:0] STEP_SHIFT = 4'd1;
  localparam [STEP_W-1:0] STEP_SUM = 4'd2;
  localparam [STEP_W-1:0] STEP_ISSUE = 4'd3;
  localparam [STEP_W-1:0] STEP_NUM_FIRST = 4'd6;
  localparam [STEP_W-1:0] STEP_NUM = 4'd7;
  localparam [STEP_W-1:0] STEP_DEN_FIRST = 4'd8;
  localparam [STEP_W-1:0] STEP_DEN = 4'd9;
  localparam [STEP_W-1:0] STEP_ABS = 4'd10;
  localparam [STEP_W-1:0] STEP_START = 4'd11;
  localparam [STEP_W-1:0] STEP_DIVIDE = 4'd12;

  reg [STEP_W-1:0] step_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg signed [SHORT_W-1:0] early_i_reg;
  reg signed [SHORT_W-1:0] early_q_reg;
  reg signed [SHORT_W-1:0] prompt_i_reg;
  reg signed [SHORT_W-1:0] prompt_q_reg;
  reg signed [SHORT_W-1:0] late_i_reg;
  reg signed [SHORT_W-1:0] late_q_reg;
  reg signed [FACTOR_W-1:0] diff_i_reg;
  reg signed [FACTOR_W-1:0] diff_q_reg;
  reg signed [FACTOR_W-1:0] sum_i_reg;
  reg signed [FACTOR_W-1:0] sum_q_reg;
  reg signed [FACTOR_W-1:0] factor_reg;
  reg signed [SHORT_W-1:0] weight_reg;
  reg signed [PART_W-1:0] part_low_reg;
  reg signed [PART_W-1:0] part_high_reg;
  reg signed [VALUE_W-1:0] product_reg;
  reg signed [VALUE_W-1:0] first_reg;
  reg signed [VALUE_W-1:0] numerator_reg;
  reg signed [VALUE_W-1:0] denominator_reg;
  reg [VALUE_W-1:0] magnitude_reg;
  reg negative_reg;
  reg positive_reg;
  reg [SHORT_W-1:0] error_reg;

  // Sequence the steps
  wire divide_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= STEP_IDLE;
      done     <= 1'b0;
    end else begin
      done <= 1'b0;
      case (step_reg)
        STEP_IDLE: begin
          if (start) step_reg <= STEP_SHIFT;
        end
        STEP_DIVIDE: begin
          if (divide_done) begin
            step_reg <= STEP_IDLE;
            done     <= 1'b1;
          end
        end
        default: step_reg <= step_reg + 1'b1;
      endcase
    end
  end

  // Find the common shift that brings every mean into 16 bits
  // Bit j of the mask is set when bit 15+j of some mean differs from its sign.
  reg [SHORT_W-1:0] mask;
  reg [SHIFT_W-1:0] shift;
  integer b;
  always @(*) begin
    mask = (s_early_i[30:15] ^ {SHORT_W{s_early_i[31]}}) |
        (s_early_q[30:15] ^ {SHORT_W{s_early_q[31]}}) |
        (s_prompt_i[30:15] ^ {SHORT_W{s_prompt_i[31]}}) |
        (s_prompt_q[30:15] ^ {SHORT_W{s_prompt_q[31]}}) |
        (s_late_i[30:15] ^ {SHORT_W{s_late_i[31]}}) |
        (s_late_q[30:15] ^ {SHORT_W{s_late_q[31]}});
    shift = {SHIFT_W{1'b0}};
    for (b = 0; b < SHORT_W; b = b + 1) begin
      if (mask[b]) shift = b[SHIFT_W-1:0] + 1'b1;
    end
  end

  // Take the shift while the means are first offered
  // The means are read again in the next cycle, so the caller holds them for two cycles.
  always @(posedge clk) begin
    if (step_reg == STEP_IDLE && start) shift_reg <= shift;
  end

  // Shift the means
  // The shift is at most 16, so the window never reaches past the sign bit.
  // Sign bits above the mean cover every value of the shift register as well.
  function [SHORT_W-1:0] shorten;
    input [MEAN_W-1:0] value;
    input [SHIFT_W-1:0] amount;
    reg [EXTENDED_W-1:0] extended;
    begin
      extended = {{(EXTENDED_W - MEAN_W) {value[MEAN_W-1]}}, value};
      shorten  = extended[{1'b0, amount}+:SHORT_W];
    end
  endfunction

  always @(posedge clk) begin
    if (step_reg == STEP_SHIFT) begin
      early_i_reg  <= shorten(s_early_i, shift_reg);
      early_q_reg  <= shorten(s_early_q, shift_reg);
      prompt_i_reg <= shorten(s_prompt_i, shift_reg);
      prompt_q_reg <= shorten(s_prompt_q, shift_reg);
      late_i_reg   <= shorten(s_late_i, shift_reg);
      late_q_reg   <= shorten(s_late_q, shift_reg);
    end
  end

  // Form the early-minus-late differences and the three-tap sums
  function signed [FACTOR_W-1:0] widen;
    input [SHORT_W-1:0] value;
    begin
      widen = {{(FACTOR_W - SHORT_W) {value[SHORT_W-1]}}, value};
    end
  endfunction

  wire signed [FACTOR_W-1:0] early_i = widen(early_i_reg);
  wire signed [FACTOR_W-1:0] early_q = widen(early_q_reg);
  wire signed [FACTOR_W-1:0] prompt_i = widen(prompt_i_reg);
  wire signed [FACTOR_W-1:0] prompt_q = widen(prompt_q_reg);
  wire signed [FACTOR_W-1:0] late_i = widen(late_i_reg);
  wire signed [FACTOR_W-1:0] late_q = widen(late_q_reg);

  always @(posedge clk) begin
    if (step_reg == STEP_SUM) begin
      diff_i_reg <= early_i - late_i;
      diff_q_reg <= early_q - late_q;
      sum_i_reg  <= early_i + prompt_i + late_i;
      sum_q_reg  <= early_q + prompt_q + late_q;
    end
  end

  // Select the four products in turn
  wire [1:0] issue = step_reg[1:0] - STEP_ISSUE[1:0];
  reg signed [FACTOR_W-1:0] factor;
  reg signed [SHORT_W-1:0] weight;

  always @(*) begin
    case (issue)
      2'd0: begin
        factor = diff_i_reg;
        weight = prompt_i_reg;
      end
      2'd1: begin
        factor = diff_q_reg;
        weight = prompt_q_reg;
      end
      2'd2: begin
        factor = sum_i_reg;
        weight = prompt_i_reg;
      end
      default: begin
        factor = sum_q_reg;
        weight = prompt_q_reg;
      end
    endcase
  end

  // Register the operands, multiply by each half of the prompt term, then add the halves
  wire signed [HALF_W:0] weight_low = {1'b0, weight_reg[HALF_W-1:0]};
  wire signed [HALF_W-1:0] weight_high = weight_reg[SHORT_W-1:HALF_W];
  wire signed [PART_W-1:0] part_low = factor_reg * weight_low;
  wire signed [PART_W-1:0] part_high = factor_reg * weight_high;
  wire signed [VALUE_W-1:0] wide_low = {
    {(VALUE_W - PART_W) {part_low_reg[PART_W-1]}}, part_low_reg
  };
  wire signed [VALUE_W-1:0] wide_high = {
    {(VALUE_W - HALF_W - PART_W) {part_high_reg[PART_W-1]}}, part_high_reg, {HALF_W{1'b0}}
  };

  always @(posedge clk) begin
    factor_reg    <= factor;
    weight_reg    <= weight;
    part_low_reg  <= part_low;
    part_high_reg <= part_high;
    product_reg   <= wide_high + wide_low;
  end

  // Add the products in pairs
  wire signed [VALUE_W-1:0] pair_sum = first_reg + product_reg;

  always @(posedge clk) begin
    case (step_reg)
      STEP_NUM_FIRST, STEP_DEN_FIRST: first_reg <= product_reg;
      STEP_NUM: numerator_reg <= pair_sum;
      STEP_DEN: denominator_reg <= pair_sum;
      default: ;
    endcase
  end

  // Take the magnitude of the numerator and test the denominator
  always @(posedge clk) begin
    if (step_reg == STEP_ABS) begin
      magnitude_reg <= numerator_reg[VALUE_W-1] ? -numerator_reg : numerator_reg;
      negative_reg  <= numerator_reg[VALUE_W-1];
      positive_reg  <= !denominator_reg[VALUE_W-1] && (denominator_reg != {VALUE_W{1'b0}});
    end
  end

  // Divide with a saturated 15-bit quotient
  wire [FRACTION_W-1:0] quotient;

  xt_trk_divide #(
      .VALUE_W   (VALUE_W),
      .FRACTION_W(FRACTION_W)
  ) u_divide (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (step_reg == STEP_START),
      .s_numerator  (magnitude_reg),
      .s_denominator(denominator_reg),
      .done         (divide_done),
      .m_quotient   (quotient)
  );

  // Give the sign of the numerator, or zero when the denominator is not positive
  wire [SHORT_W-1:0] magnitude = {1'b0, quotient};

  always @(posedge clk) begin
    if (divide_done) begin
      if (!positive_reg) error_reg <= {SHORT_W{1'b0}};
      else if (negative_reg) error_reg <= -magnitude;
      else error_reg <= magnitude;
    end
  end

  assign m_error = error_reg;

endmodule
