// Code-Doppler rate of one bin
`include "xt_defs.vh"

module xt_cdc_rate (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [                31:0] s_fcw,
    input  wire [       `XT_AID_W-1:0] s_aid,
    input  wire [     `XT_LOG2K_W-1:0] s_log2k,
    output wire                        busy,
    output reg                         done,
    output reg  [       `XT_EPS_W-1:0] m_eps,
    output reg                         m_over,
    output reg  [                31:0] m_rot
);

  localparam WORD_W = 32;
  localparam HIGH_W = WORD_W + 1;
  localparam FULL_W = HIGH_W + 2;
  localparam EPS_W = `XT_EPS_W;

  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_RATE = 2'd1;
  localparam [1:0] C_ROT = 2'd2;
  localparam [1:0] C_DONE = 2'd3;

  reg [1:0] state_reg;
  reg [WORD_W-1:0] fcw_reg;
  reg [WORD_W-1:0] aid_reg;
  reg [`XT_LOG2K_W-1:0] log2k_reg;
  reg mul_start_reg;

  wire mul_done;
  wire [HIGH_W-1:0] mul_high;

  // Scale the aiding product to samples per sample
  wire signed [FULL_W-1:0] eps_full = $signed({{2{mul_high[HIGH_W-1]}}, mul_high}) <<< log2k_reg;
  wire signed [FULL_W-1:0] eps_limit = $signed({{(FULL_W - 21) {1'b0}}, `XT_EPS_LIMIT});
  wire over_next = (eps_full > eps_limit) || (eps_full < -eps_limit);

  // The second product takes the carrier word as unsigned, so take back eps for its sign bit
  wire [WORD_W-1:0] eps_wide = {{(WORD_W - EPS_W) {m_eps[EPS_W-1]}}, m_eps};
  wire [WORD_W-1:0] rot_term = mul_high[WORD_W-1:0] - (fcw_reg[WORD_W-1] ? eps_wide : {WORD_W{1'b0}});

  assign busy = (state_reg != C_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= C_IDLE;
      mul_start_reg <= 1'b0;
      done <= 1'b0;
    end else begin
      mul_start_reg <= 1'b0;
      done <= 1'b0;
      case (state_reg)
        C_IDLE: begin
          if (start) begin
            mul_start_reg <= 1'b1;
            state_reg <= C_RATE;
          end
        end
        C_RATE: begin
          if (mul_done) begin
            mul_start_reg <= 1'b1;
            state_reg <= C_ROT;
          end
        end
        C_ROT: begin
          if (mul_done) state_reg <= C_DONE;
        end
        default: begin
          done <= 1'b1;
          state_reg <= C_IDLE;
        end
      endcase
    end
  end

  // Take the operands
  always @(posedge clk) begin
    if (start && state_reg == C_IDLE) begin
      fcw_reg   <= s_fcw;
      aid_reg   <= s_aid;
      log2k_reg <= s_log2k;
    end
  end

  // Keep the drift rate, then the rotator word
  always @(posedge clk) begin
    if (state_reg == C_RATE && mul_done) begin
      m_eps  <= eps_full[EPS_W-1:0];
      m_over <= over_next;
    end
    if (state_reg == C_ROT && mul_done) m_rot <= fcw_reg - rot_term;
  end

  // Share one serial multiplier between the two products
  xt_trk_multiply u_multiply (
      .clk(clk),
      .rst_n(rst_n),
      .start(mul_start_reg),
      .s_signed(state_reg == C_RATE ? fcw_reg : eps_wide),
      .s_unsigned(state_reg == C_RATE ? aid_reg : fcw_reg),
      .done(mul_done),
      .m_high(mul_high)
  );

endmodule
