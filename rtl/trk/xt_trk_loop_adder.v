// Loop shared adder
`include "xt_defs.vh"

module xt_trk_loop_adder #(
    parameter ALU_W       = 38,
    parameter SHIFT_W     = 7,
    parameter MAG_W       = 35,
    parameter ANGLE_W     = 16,
    parameter PHASE_ERR_W = 15,
    parameter Q_W         = 16,
    parameter LOG_W       = 10
) (
    input  wire                                  clk,
    // step in process
    input  wire        [`XT_TRK_LOOP_STEP_W-1:0] step,
    input  wire                                  phase,
    input  wire                                  ready,
    // dump, context and settings
    input  wire        [         `XT_DUMP_W-1:0] head,
    input  wire        [          `XT_CTX_W-1:0] ctx,
    input  wire        [      `XT_TRK_CFG_W-1:0] cfg,
    input  wire                                  live_dump,
    input  wire                                  live_first,
    input  wire                                  pair_dump,
    input  wire                                  level_only,
    input  wire                                  filters_restart,
    // terms of the dump
    input  wire                                  borrow,
    input  wire                                  take,
    input  wire        [            ANGLE_W-1:0] angle,
    input  wire        [              MAG_W-1:0] prompt,
    input  wire signed [        PHASE_ERR_W-1:0] phi,
    input  wire signed [        PHASE_ERR_W-1:0] dphi,
    input  wire        [                Q_W-1:0] code_error,
    input  wire        [                    4:0] base_shift,
    input  wire        [            SHIFT_W-1:0] integrator_shift,
    input  wire signed [              ALU_W-1:0] scratch,
    input  wire signed [              ALU_W-1:0] meas,
    input  wire signed [              ALU_W-1:0] sig_diff,
    input  wire        [              LOG_W-1:0] log_sig,
    input  wire        [              LOG_W-1:0] log_dev,
    input  wire        [                   31:0] pll_old,
    input  wire        [                   32:0] steady_aid,
    input  wire        [                   32:0] product,
    input  wire        [     `XT_TRK_RATE_W-1:0] rate,
    input  wire        [                   31:0] block_total,
    input  wire        [     `XT_TRK_STEP_W-1:0] block_pending,
    // sum, written in the second cycle of a step
    output wire signed [              ALU_W-1:0] result,
    output wire                                  write
);

  `include "xt_trk_loop_steps.vh"

  localparam RATE_W = `XT_TRK_RATE_W;
  localparam TIME_W = `XT_TIME_W;
  localparam HALF_TIME_W = TIME_W / 2;
  localparam PHASE_STEP_W = `XT_TRK_STEP_W;
  localparam [SHIFT_W-1:0] SHIFT_MAX = ALU_W - 1;
  localparam [SHIFT_W-1:0] FILTER_SHIFT = 7'd3;

  // Operand registers
  reg signed [ALU_W-1:0] operand_a_reg;
  reg signed [ALU_W-1:0] operand_b_reg;
  reg carry_reg;

  // Dump, context and settings fields
  wire [3:0] log2t = head[`XT_DUMP_LOG2T];
  wire [TIME_W-1:0] head_time = head[`XT_DUMP_TIME];
  wire [PHASE_STEP_W-1:0] head_step = head[`XT_DUMP_STEP];
  wire [31:0] fcw_used = head[`XT_DUMP_FCW_USED];
  wire [31:0] fcw_before = head[`XT_DUMP_FCW_BEFORE];
  wire [31:0] head_cphase = head[`XT_DUMP_CPHASE];
  wire [TIME_W-1:0] ctx_time = ctx[`XT_CTX_TIME];
  wire [1:0] log2k = ctx[`XT_CTX_LOG2K];
  wire [31:0] pll_int = ctx[`XT_CTX_PLL_INT];
  wire [31:0] freq = ctx[`XT_CTX_FREQ];
  wire [3:0] cfg_kd = cfg[`XT_TCFG_KD];
  wire [3:0] cfg_kp = cfg[`XT_TCFG_KP];
  wire [3:0] cfg_kf = cfg[`XT_TCFG_KF];
  wire [3:0] cfg_kf_live = cfg[`XT_TCFG_KF_LIVE];
  wire [RATE_W-1:0] nominal_rate = {2'b01, 32'd0} >> log2k;

  // Take the live FLL gain, where 0 gives the pass gain
  wire [3:0] kf_live = (cfg_kf_live != 4'd0) ? cfg_kf_live : cfg_kf;

  // Scale the discriminator terms
  wire signed [ALU_W-1:0] phi_scaled = {
    {(ALU_W - PHASE_ERR_W - 16) {phi[PHASE_ERR_W-1]}}, phi, 16'd0
  };
  wire signed [ALU_W-1:0] dphi_scaled = {
    {(ALU_W - PHASE_ERR_W - 16) {dphi[PHASE_ERR_W-1]}}, dphi, 16'd0
  };
  wire signed [ALU_W-1:0] q_scaled = {{(ALU_W - Q_W - 17) {code_error[Q_W-1]}}, code_error, 17'd0};

  // Sign-extend the words to the adder width
  wire signed [ALU_W-1:0] freq_wide = {{(ALU_W - 32) {freq[31]}}, freq};
  wire signed [ALU_W-1:0] pll_int_wide = {{(ALU_W - 32) {pll_int[31]}}, pll_int};
  wire signed [ALU_W-1:0] pll_int_doubled = {{(ALU_W - 33) {pll_int[31]}}, pll_int, 1'b0};
  wire signed [ALU_W-1:0] pll_old_wide = {{(ALU_W - 32) {pll_old[31]}}, pll_old};
  wire signed [ALU_W-1:0] fcw_before_wide = {{(ALU_W - 32) {fcw_before[31]}}, fcw_before};
  wire signed [ALU_W-1:0] fcw_used_wide = {{(ALU_W - 32) {fcw_used[31]}}, fcw_used};
  wire signed [ALU_W-1:0] steady_aid_wide = {{(ALU_W - 33) {steady_aid[32]}}, steady_aid};
  wire signed [ALU_W-1:0] product_wide = {{(ALU_W - 33) {product[32]}}, product};
  wire signed [ALU_W-1:0] total_wide = {{(ALU_W - 32) {block_total[31]}}, block_total};
  wire signed [ALU_W-1:0] pending_wide = {
    {(ALU_W - PHASE_STEP_W) {block_pending[PHASE_STEP_W-1]}}, block_pending
  };
  wire signed [ALU_W-1:0] step_wide = {
    {(ALU_W - PHASE_STEP_W) {head_step[PHASE_STEP_W-1]}}, head_step
  };

  // Select the adder operands of each step
  reg alu_step;
  reg signed [ALU_W-1:0] alu_a;
  reg signed [ALU_W-1:0] alu_b;
  reg [SHIFT_W-1:0] alu_shift;
  reg alu_sub;
  reg alu_carry;

  always @(*) begin
    alu_step  = 1'b1;
    alu_a     = {ALU_W{1'b0}};
    alu_b     = {ALU_W{1'b0}};
    alu_shift = {SHIFT_W{1'b0}};
    alu_sub   = 1'b0;
    alu_carry = 1'b0;
    case (step)
      ST_PENDING: begin
        alu_a     = pending_wide;
        alu_b     = step_wide;
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_GAP_LOW: begin
        alu_a     = {{(ALU_W - HALF_TIME_W) {1'b0}}, head_time[HALF_TIME_W-1:0]};
        alu_b     = {{(ALU_W - HALF_TIME_W) {1'b0}}, ctx_time[HALF_TIME_W-1:0]};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_GAP_HIGH: begin
        alu_a     = {{(ALU_W - HALF_TIME_W) {1'b0}}, head_time[TIME_W-1:HALF_TIME_W]};
        alu_b     = {{(ALU_W - HALF_TIME_W) {1'b0}}, ctx_time[TIME_W-1:HALF_TIME_W]};
        alu_sub   = 1'b1;
        alu_carry = !borrow;
      end
      ST_PHI: begin
        alu_a     = {{(ALU_W - ANGLE_W) {1'b0}}, angle};
        alu_b     = live_dump ? pending_wide : {ALU_W{1'b0}};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_DPHI_STEP: begin
        alu_a = {{(ALU_W - ANGLE_W) {1'b0}}, angle};
        alu_b = step_wide;
      end
      ST_DPHI: begin
        alu_a     = scratch;
        alu_b     = {{(ALU_W - ANGLE_W) {1'b0}}, ctx[`XT_CTX_ANGLE]};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_WORDS: begin
        alu_a = fcw_before_wide;
        alu_b = fcw_used_wide;
      end
      ST_WORDS_PLL: begin
        alu_a     = scratch;
        alu_b     = pll_int_doubled;
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_HALF: begin
        alu_b     = scratch;
        alu_shift = 7'd1;
      end
      ST_MEAS: begin
        alu_a     = scratch;
        alu_b     = dphi_scaled;
        alu_shift = {3'd0, log2t};
      end
      ST_TOTAL: begin
        alu_a = total_wide;
        alu_b = pair_dump ? meas : {ALU_W{1'b0}};
      end
      ST_FREQ_DIFF: begin
        alu_a     = meas;
        alu_b     = freq_wide;
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_FREQ: begin
        alu_a     = freq_wide;
        alu_b     = pair_dump ? scratch : {ALU_W{1'b0}};
        alu_shift = {3'd0, cfg_kf};
      end
      ST_PLL_P: begin
        alu_a     = pll_int_wide;
        alu_b     = take ? phi_scaled : {ALU_W{1'b0}};
        alu_shift = integrator_shift;
      end
      ST_PLL_F: begin
        alu_a     = pll_int_wide;
        alu_b     = pair_dump ? meas : {ALU_W{1'b0}};
        alu_shift = {3'd0, cfg_kf};
      end
      ST_FREQ_ADD: begin
        alu_a = freq_wide;
        alu_b = pll_old_wide;
      end
      ST_FREQ_SUB: begin
        alu_a     = scratch;
        alu_b     = pll_int_wide;
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_BLOCK_DIFF: begin
        alu_a     = meas;
        alu_b     = freq_wide;
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_BLOCK_FREQ: begin
        alu_a = freq_wide;
        alu_b = scratch;
      end
      ST_BLOCK_ABS: begin
        alu_b     = freq_wide;
        alu_sub   = freq[31];
        alu_carry = freq[31];
      end
      ST_BLOCK_PLL: begin
        alu_a     = pll_int_wide;
        alu_b     = meas;
        alu_shift = {3'd0, kf_live};
      end
      ST_BLOCK_FLL: begin
        alu_a     = freq_wide;
        alu_b     = meas;
        alu_shift = {3'd0, kf_live};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_FCW: begin
        alu_a     = pll_int_wide;
        alu_b     = live_first ? {ALU_W{1'b0}} : phi_scaled;
        alu_shift = {2'd0, base_shift} + {3'd0, cfg_kp};
      end
      ST_RATE0: begin
        alu_a = {{(ALU_W - RATE_W) {1'b0}}, nominal_rate};
        alu_b = steady_aid_wide;
      end
      ST_RATE_AID: begin
        alu_a = {{(ALU_W - RATE_W) {1'b0}}, nominal_rate};
        alu_b = product_wide;
      end
      ST_RATE_DLL: begin
        alu_a     = {{(ALU_W - RATE_W) {1'b0}}, rate};
        alu_b     = q_scaled;
        alu_shift = {2'd0, base_shift} + {3'd0, cfg_kd};
      end
      ST_SIG_DIFF: begin
        alu_a     = {{(ALU_W - MAG_W) {1'b0}}, prompt};
        alu_b     = {2'd0, ctx[`XT_CTX_SIG]};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_SIG: begin
        alu_a = level_only ? {{(ALU_W - MAG_W) {1'b0}}, prompt} : {2'd0, ctx[`XT_CTX_SIG]};
        alu_b = level_only ? {ALU_W{1'b0}} : sig_diff;
        alu_shift = FILTER_SHIFT;
      end
      ST_SIG_ABS: begin
        alu_b     = sig_diff;
        alu_sub   = sig_diff[ALU_W-1];
        alu_carry = sig_diff[ALU_W-1];
      end
      ST_DEV_DIFF: begin
        alu_a     = scratch;
        alu_b     = {2'd0, ctx[`XT_CTX_DEV]};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_DEV: begin
        alu_a     = filters_restart ? {ALU_W{1'b0}} : {2'd0, ctx[`XT_CTX_DEV]};
        alu_b     = level_only ? {ALU_W{1'b0}} : scratch;
        alu_shift = FILTER_SHIFT;
      end
      ST_CN0_LOG: begin
        alu_a     = {{(ALU_W - LOG_W - 1) {1'b0}}, log_sig, 1'b0};
        alu_b     = {{(ALU_W - LOG_W - 1) {1'b0}}, log_dev, 1'b0};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_CN0: begin
        alu_a     = scratch;
        alu_b     = {{(ALU_W - 8) {1'b0}}, log2t, 4'd0};
        alu_sub   = 1'b1;
        alu_carry = 1'b1;
      end
      ST_CPHASE: begin
        alu_a = {{(ALU_W - 32) {1'b0}}, head_cphase};
        alu_b = live_dump ? {{(ALU_W - 32) {1'b0}}, block_pending, 16'd0} : {ALU_W{1'b0}};
      end
      default: alu_step = 1'b0;
    endcase
  end

  // Register the shifted and inverted operands, then add in the next cycle
  // A shift past the width gives the sign alone, so the amount is held at 37.
  wire [SHIFT_W-1:0] shift_amount = (alu_shift > SHIFT_MAX) ? SHIFT_MAX : alu_shift;
  wire signed [ALU_W-1:0] shifted_b = alu_b >>> shift_amount;

  always @(posedge clk) begin
    if (alu_step && !phase && ready) begin
      operand_a_reg <= alu_a;
      operand_b_reg <= alu_sub ? ~shifted_b : shifted_b;
      carry_reg <= alu_carry;
    end
  end

  assign result = operand_a_reg + operand_b_reg + {{(ALU_W - 1) {1'b0}}, carry_reg};
  assign write  = alu_step && phase;
endmodule
