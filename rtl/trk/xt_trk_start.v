// Lane start sequence
`include "xt_defs.vh"

module xt_trk_start #(
    parameter LINK_W = `XT_LINK_W
) (
    input wire clk,
    input wire rst_n,

    input wire                  start,
    input wire [ `XT_CTX_W-1:0] ctx,
    input wire [`XT_TIME_W-1:0] start_time,
    input wire [    LINK_W-1:0] link,
    input wire [           3:0] log2t,

    output wire                  m_prop_valid,
    input  wire                  m_prop_ready,
    output wire [ `XT_CTX_W-1:0] m_prop_ctx,
    output wire [`XT_TIME_W-1:0] m_prop_target,
    input  wire                  prop_resp_valid,
    input  wire [`XT_CODE_W-1:0] prop_resp_chip,
    input  wire [          31:0] prop_resp_frac,
    input  wire [          31:0] prop_resp_cphase,

    output wire                      m_jreq_valid,
    input  wire                      m_jreq_ready,
    output wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg,
    output wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input  wire                      jresp_valid,
    input  wire [    `XT_CODE_W-1:0] jresp_state,

    output wire                      lane_load,
    output wire [        LINK_W-1:0] lane_load_link,
    output wire [    `XT_CODE_W-1:0] lane_load_chip,
    output wire [              31:0] lane_load_frac,
    output wire [`XT_TRK_RATE_W-1:0] lane_load_rate,
    output wire [              31:0] lane_load_cphase,
    output wire [              31:0] lane_load_fcw,
    output wire [    `XT_TIME_W-1:0] lane_load_time,
    output wire [               3:0] lane_load_log2t,
    output wire [`XT_CODE_CFG_W-1:0] lane_load_cfg,
    output wire [   `XT_LOG2K_W-1:0] lane_load_log2k,
    output wire [    `XT_CODE_W-1:0] lane_load_state,
    output wire [ `XT_TRK_GEN_W-1:0] lane_load_gen,
    input  wire                      lane_idle
);

  localparam TIME_W = `XT_TIME_W;
  localparam HALF_W = `XT_TIME_W / 2;
  localparam CODE_W = `XT_CODE_W;

  // Start steps
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_BACK = 3'd1;
  localparam [2:0] S_PROP = 3'd2;
  localparam [2:0] S_PROP_WAIT = 3'd3;
  localparam [2:0] S_JUMP = 3'd4;
  localparam [2:0] S_JUMP_WAIT = 3'd5;
  localparam [2:0] S_LOAD = 3'd6;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  reg low_zero_reg;
  reg [TIME_W-1:0] target_reg;
  reg [CODE_W-1:0] chip_reg;
  reg [31:0] frac_reg;
  reg [31:0] cphase_reg;
  reg [CODE_W-1:0] code_state_reg;

  // Next step
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: if (start) state_next = S_BACK;
      S_BACK: state_next = S_PROP;
      S_PROP: if (m_prop_ready) state_next = S_PROP_WAIT;
      S_PROP_WAIT: if (prop_resp_valid) state_next = S_JUMP;
      S_JUMP: if (m_jreq_ready) state_next = S_JUMP_WAIT;
      S_JUMP_WAIT: if (jresp_valid) state_next = S_LOAD;
      S_LOAD: if (lane_idle) state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) state_reg <= S_IDLE;
    else state_reg <= state_next;
  end

  // Step back one sample. The borrow of the lower half is found a cycle
  // ahead, so no 48-bit carry chain falls in one cycle.
  always @(posedge clk) begin
    if (state_reg == S_IDLE && start) low_zero_reg <= (start_time[HALF_W-1:0] == {HALF_W{1'b0}});
    if (state_reg == S_BACK) begin
      target_reg <= {
        start_time[TIME_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, low_zero_reg},
        start_time[HALF_W-1:0] - {{(HALF_W - 1) {1'b0}}, 1'b1}
      };
    end
  end

  // Propagate to the sample before the first one
  assign m_prop_valid  = (state_reg == S_PROP);
  assign m_prop_ctx    = ctx;
  assign m_prop_target = target_reg;

  always @(posedge clk) begin
    if (state_reg == S_PROP_WAIT && prop_resp_valid) begin
      chip_reg   <= prop_resp_chip;
      frac_reg   <= prop_resp_frac;
      cphase_reg <= prop_resp_cphase;
    end
  end

  // Jump to the propagated chip
  assign m_jreq_valid = (state_reg == S_JUMP);
  assign m_jreq_cfg   = ctx[`XT_CTX_CFG];
  assign m_jreq_phase = chip_reg;

  always @(posedge clk) begin
    if (state_reg == S_JUMP_WAIT && jresp_valid) code_state_reg <= jresp_state;
  end

  // Load the lane on the steady rates
  assign lane_load        = (state_reg == S_LOAD) && lane_idle;
  assign lane_load_link   = link;
  assign lane_load_chip   = chip_reg;
  assign lane_load_frac   = frac_reg;
  assign lane_load_rate   = ctx[`XT_CTX_RATE0];
  assign lane_load_cphase = cphase_reg;
  assign lane_load_fcw    = ctx[`XT_CTX_PLL_INT];
  assign lane_load_time   = start_time;
  assign lane_load_log2t  = log2t;
  assign lane_load_cfg    = ctx[`XT_CTX_CFG];
  assign lane_load_log2k  = ctx[`XT_CTX_LOG2K];
  assign lane_load_state  = code_state_reg;
  assign lane_load_gen    = ctx[`XT_CTX_GEN];

endmodule
