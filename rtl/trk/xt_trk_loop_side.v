// Loop side units
`include "xt_defs.vh"

module xt_trk_loop_side #(
    parameter MAG_W   = 35,
    parameter ANGLE_W = 16,
    parameter Q_W     = 16,
    parameter LOG_W   = 10,
    parameter EXP_W   = 6
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // step in process
    input  wire [`XT_TRK_LOOP_STEP_W-1:0] step,
    input  wire [                    1:0] count,
    input  wire                           cordic_start,
    input  wire                           error_start,
    input  wire                           multiply_start,
    input  wire                           scale_start,
    // operands
    input  wire [         `XT_DUMP_W-1:0] head,
    input  wire [          `XT_CTX_W-1:0] ctx,
    input  wire [                   31:0] aid,
    input  wire [                   31:0] fcw,
    input  wire [                   31:0] scale_value,
    input  wire [                   31:0] recip,
    input  wire [         `XT_TIME_W-1:0] elapsed,
    // prompt vector
    output wire                           cordic_ready,
    output wire [              MAG_W-1:0] cordic_magnitude,
    output wire [            ANGLE_W-1:0] cordic_angle,
    // code discriminator
    output wire                           error_done,
    output wire [                Q_W-1:0] code_error,
    // products
    output wire                           multiply_done,
    output wire                           steady_done,
    output wire [                   32:0] product,
    output wire [                   32:0] steady_aid,
    // logarithm
    output wire [              LOG_W-1:0] log_value,
    output wire [              EXP_W-1:0] log_exp,
    // inputs of the step in place
    output wire                           ready
);

  `include "xt_trk_loop_steps.vh"

  localparam TIME_W = `XT_TIME_W;
  localparam COUNT_W = `XT_TRK_COUNT_W;
  localparam FILTER_W = 36;

  reg cordic_ready_reg;
  reg error_ready_reg;
  reg steady_ready_reg;
  reg aid_ready_reg;

  wire [COUNT_W-1:0] head_count = head[`XT_DUMP_COUNT];
  wire [31:0] pll_int = ctx[`XT_CTX_PLL_INT];

  // Vector the prompt mean
  wire cordic_done;

  xt_trk_cordic u_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (cordic_start),
      .s_x        (head[`XT_DUMP_PI]),
      .s_y        (head[`XT_DUMP_PQ]),
      .done       (cordic_done),
      .m_magnitude(cordic_magnitude),
      .m_angle    (cordic_angle)
  );

  // Project early minus late on the prompt alongside the filters
  // The head entry holds until the write, which keeps the means steady for the discriminator.
  xt_trk_code_error u_code_error (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (error_start),
      .s_early_i (head[`XT_DUMP_EI]),
      .s_early_q (head[`XT_DUMP_EQ]),
      .s_prompt_i(head[`XT_DUMP_PI]),
      .s_prompt_q(head[`XT_DUMP_PQ]),
      .s_late_i  (head[`XT_DUMP_LI]),
      .s_late_q  (head[`XT_DUMP_LQ]),
      .done      (error_done),
      .m_error   (code_error)
  );

  // Note the results of the side units as they finish
  always @(posedge clk) begin
    if (!rst_n) begin
      cordic_ready_reg <= 1'b0;
      error_ready_reg  <= 1'b0;
    end else if (step == ST_LATCH) begin
      cordic_ready_reg <= 1'b0;
      error_ready_reg  <= 1'b0;
    end else begin
      if (cordic_done) cordic_ready_reg <= 1'b1;
      if (error_done) error_ready_reg <= 1'b1;
    end
  end

  // Clear the aiding flags as the products start, because the block's products come first
  always @(posedge clk) begin
    if (!rst_n) begin
      steady_ready_reg <= 1'b0;
      aid_ready_reg    <= 1'b0;
    end else if (step == ST_MULTIPLY) begin
      steady_ready_reg <= 1'b0;
      aid_ready_reg    <= 1'b0;
    end else begin
      if (steady_done) steady_ready_reg <= 1'b1;
      if (multiply_done) aid_ready_reg <= 1'b1;
    end
  end

  // Multiply fcw and pll_int by the aiding ratio side by side
  // One multiplier taking both products in turn would add 33 cycles to every dump the loops take,
  // and a slot start waits for the dumps of its link.
  xt_trk_multiply u_multiply (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (multiply_start || scale_start),
      .s_signed  (multiply_start ? fcw : scale_value),
      .s_unsigned(multiply_start ? aid : recip),
      .done      (multiply_done),
      .m_high    (product)
  );

  xt_trk_multiply u_steady_multiply (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (multiply_start),
      .s_signed  (pll_int),
      .s_unsigned(aid),
      .done      (steady_done),
      .m_high    (steady_aid)
  );

  // Take the logarithms of the count and the gap, then of sig and dev
  reg [TIME_W-1:0] log_input;

  always @(*) begin
    if (step == ST_LOG_GAP) begin
      log_input = (count == 2'd0) ? {{(TIME_W - COUNT_W) {1'b0}}, head_count} : elapsed;
    end else begin
      log_input = (count == 2'd0) ? {{(TIME_W - FILTER_W) {1'b0}}, ctx[`XT_CTX_SIG]} :
          {{(TIME_W - FILTER_W) {1'b0}}, ctx[`XT_CTX_DEV]};
    end
  end


  xt_trk_log2 #(
      .VALUE_W(TIME_W)
  ) u_log2 (
      .clk    (clk),
      .s_value(log_input),
      .m_log  (log_value)
  );

  // Round the logarithm to the nearest power of two
  // Rounding (lg + 8) >> 4 adds one exactly when the bit below the leading one is set.
  assign log_exp = log_value[LOG_W-1:4] + {{(EXP_W - 1) {1'b0}}, log_value[3]};

  assign cordic_ready = cordic_ready_reg;

  // Hold a step until its inputs are there
  assign ready = (step == ST_RATE0) ? steady_ready_reg :
      (step == ST_RATE_AID) ? aid_ready_reg :
      (step == ST_RATE_DLL) ? error_ready_reg : 1'b1;

endmodule
