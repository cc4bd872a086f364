// Tracker live lane control
`include "xt_defs.vh"

module xt_trk_live (
    input wire clk,
    input wire rst_n,

    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [          15:0] s_data,
    input  wire [`XT_LINK_W-1:0] s_link,
    input  wire                  s_first,
    input  wire                  s_last,
    input  wire                  s_marker,
    input  wire [`XT_TIME_W-1:0] s_time,

    input wire [`XT_LINKS*`XT_TRK_CFG_W-1:0] trk_cfg,
    input wire [ `XT_LINKS*`XT_TSTATE_W-1:0] link_state,
    input wire [              `XT_LINKS-1:0] pending,

    output wire                  ctx_rd_valid,
    output wire [`XT_LINK_W-1:0] ctx_rd_link,
    input  wire [ `XT_CTX_W-1:0] ctx_rd_data,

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
    output wire [    `XT_LINK_W-1:0] lane_load_link,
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
    input  wire                      lane_idle,
    output wire                      lane_close,

    output wire       m_smp_valid,
    input  wire       m_smp_ready,
    output wire [7:0] m_smp_i,
    output wire [7:0] m_smp_q,
    output wire       m_smp_last
);

  localparam LINK_W = `XT_LINK_W;
  localparam TIME_W = `XT_TIME_W;
  localparam HALF_W = `XT_TIME_W / 2;
  localparam CODE_W = `XT_CODE_W;
  localparam STATE_W = `XT_TSTATE_W;
  localparam CFG_W = `XT_TRK_CFG_W;
  localparam [1:0] SETTLE_LAST = 2'd2;

  // Slot steps
  localparam [3:0] L_IDLE = 4'd0;
  localparam [3:0] L_PENDING = 4'd1;
  localparam [3:0] L_READ = 4'd2;
  localparam [3:0] L_READ_WAIT = 4'd3;
  localparam [3:0] L_PROP = 4'd4;
  localparam [3:0] L_PROP_WAIT = 4'd5;
  localparam [3:0] L_JUMP = 4'd6;
  localparam [3:0] L_JUMP_WAIT = 4'd7;
  localparam [3:0] L_LOAD = 4'd8;
  localparam [3:0] L_RUN = 4'd9;
  localparam [3:0] L_CLOSE = 4'd10;

  // Tell whether the live lane serves a state
  function served;
    input [STATE_W-1:0] state;
    begin
      served = (state == `XT_TSTATE_PULL) || (state == `XT_TSTATE_TRACK);
    end
  endfunction

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // Slot
  reg [LINK_W-1:0] link_reg;
  reg [TIME_W-1:0] time_reg;
  reg [TIME_W-1:0] target_reg;
  reg low_zero_reg;
  reg [`XT_CTX_W-1:0] ctx_reg;
  reg [CODE_W-1:0] chip_reg;
  reg [31:0] frac_reg;
  reg [31:0] cphase_reg;
  reg [CODE_W-1:0] code_state_reg;
  reg first_owed_reg;
  reg [1:0] settle_reg;

  wire [STATE_W-1:0] head_state = link_state[s_link*STATE_W+:STATE_W];
  wire [STATE_W-1:0] read_state = ctx_rd_data[`XT_CTX_STATE];
  wire [CFG_W-1:0] link_cfg = trk_cfg[link_reg*CFG_W+:CFG_W];
  wire [3:0] track_log2t = link_cfg[`XT_TCFG_LOG2T];
  wire [3:0] pull_log2t = link_cfg[`XT_TCFG_LOG2TP];
  wire unused_cfg = ^link_cfg;
  wire start = (state_reg == L_IDLE) && s_valid && s_first && !s_marker && served(head_state);

  // Beats at the FIFO head while a slot runs
  wire running = (state_reg == L_RUN);
  wire own_sample = s_valid && !s_marker && (!s_first || first_owed_reg);
  wire ends = s_valid && (s_marker || (s_first && !first_owed_reg));
  wire take = running && own_sample && m_smp_ready;

  // Next step
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      L_IDLE: if (start) state_next = L_PENDING;
      L_PENDING: if (!pending[link_reg]) state_next = L_READ;
      L_READ: state_next = L_READ_WAIT;
      L_READ_WAIT: state_next = served(read_state) ? L_PROP : L_IDLE;
      L_PROP: if (m_prop_ready) state_next = L_PROP_WAIT;
      L_PROP_WAIT: if (prop_resp_valid) state_next = L_JUMP;
      L_JUMP: if (m_jreq_ready) state_next = L_JUMP_WAIT;
      L_JUMP_WAIT: if (jresp_valid) state_next = L_LOAD;
      L_LOAD: if (lane_idle) state_next = L_RUN;
      L_RUN: if (ends || (take && s_last)) state_next = L_CLOSE;
      L_CLOSE: if (lane_idle && settle_reg == SETTLE_LAST) state_next = L_IDLE;
      default: state_next = L_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) state_reg <= L_IDLE;
    else state_reg <= state_next;
  end

  // Take the slot's first beat
  always @(posedge clk) begin
    if (start) begin
      link_reg <= s_link;
      time_reg <= s_time;
      low_zero_reg <= (s_time[HALF_W-1:0] == {HALF_W{1'b0}});
    end
  end

  // Step back one sample. The borrow of the lower half is found a cycle
  // ahead, so no 48-bit carry chain falls in one cycle.
  always @(posedge clk) begin
    if (state_reg == L_PENDING) begin
      target_reg <= {
        time_reg[TIME_W-1:HALF_W] - {{(HALF_W - 1) {1'b0}}, low_zero_reg},
        time_reg[HALF_W-1:0] - {{(HALF_W - 1) {1'b0}}, 1'b1}
      };
    end
  end

  // Read the context once the loop holds no dump of the link
  assign ctx_rd_valid = (state_reg == L_READ);
  assign ctx_rd_link  = link_reg;

  always @(posedge clk) begin
    if (state_reg == L_READ_WAIT) ctx_reg <= ctx_rd_data;
  end

  // Propagate to the sample before the slot
  assign m_prop_valid  = (state_reg == L_PROP);
  assign m_prop_ctx    = ctx_reg;
  assign m_prop_target = target_reg;

  always @(posedge clk) begin
    if (state_reg == L_PROP_WAIT && prop_resp_valid) begin
      chip_reg   <= prop_resp_chip;
      frac_reg   <= prop_resp_frac;
      cphase_reg <= prop_resp_cphase;
    end
  end

  // Jump to the propagated chip
  assign m_jreq_valid = (state_reg == L_JUMP);
  assign m_jreq_cfg   = ctx_reg[`XT_CTX_CFG];
  assign m_jreq_phase = chip_reg;

  always @(posedge clk) begin
    if (state_reg == L_JUMP_WAIT && jresp_valid) code_state_reg <= jresp_state;
  end

  // Load the lane
  assign lane_load = (state_reg == L_LOAD) && lane_idle;
  assign lane_load_link = link_reg;
  assign lane_load_chip = chip_reg;
  assign lane_load_frac = frac_reg;
  assign lane_load_rate = ctx_reg[`XT_CTX_RATE0];
  assign lane_load_cphase = cphase_reg;
  assign lane_load_fcw = ctx_reg[`XT_CTX_PLL_INT];
  assign lane_load_time = time_reg;
  assign lane_load_log2t = (ctx_reg[`XT_CTX_STATE] == `XT_TSTATE_TRACK) ? track_log2t : pull_log2t;
  assign lane_load_cfg = ctx_reg[`XT_CTX_CFG];
  assign lane_load_log2k = ctx_reg[`XT_CTX_LOG2K];
  assign lane_load_state = code_state_reg;

  // Hold the first beat at the FIFO head until the lane takes it
  always @(posedge clk) begin
    if (!rst_n) first_owed_reg <= 1'b0;
    else if (state_reg == L_LOAD) first_owed_reg <= 1'b1;
    else if (take) first_owed_reg <= 1'b0;
  end

  // Feed the slot's samples and end it at a marker or a new first beat
  assign m_smp_valid = running && own_sample;
  assign m_smp_i = s_data[7:0];
  assign m_smp_q = s_data[15:8];
  assign m_smp_last = s_last;
  assign lane_close = running && ends;

  // Drop beats that belong to no served slot
  wire drop = (state_reg == L_IDLE) && s_valid && !start;
  assign s_ready = drop || take || (running && s_valid && s_marker);

  // Wait for the last dump of the slot to reach the loop
  always @(posedge clk) begin
    if (!rst_n || state_reg != L_CLOSE || !lane_idle) settle_reg <= 2'd0;
    else if (settle_reg != SETTLE_LAST) settle_reg <= settle_reg + 2'd1;
  end

endmodule
