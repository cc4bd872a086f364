// Tracker live lane control
`include "xt_defs.vh"

module xt_trk_live #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input wire clk,
    input wire rst_n,

    input  wire                  s_valid,
    output wire                  s_ready,
    input  wire [    LINK_W-1:0] s_link,
    input  wire                  s_first,
    input  wire                  s_last,
    input  wire                  s_marker,
    input  wire [`XT_TIME_W-1:0] s_time,

    input wire [LINKS*`XT_TRK_PERIODS_W-1:0] trk_periods,
    input wire [     LINKS*`XT_TSTATE_W-1:0] link_state,
    input wire [                  LINKS-1:0] pending,

    output wire                 ctx_rd_valid,
    output wire [   LINK_W-1:0] ctx_rd_link,
    input  wire [`XT_CTX_W-1:0] ctx_rd_data,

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
    input  wire                      lane_idle,
    input  wire                      lane_dump_free,
    output wire                      lane_close,

    output wire m_smp_valid,
    input  wire m_smp_ready
);

  localparam TIME_W = `XT_TIME_W;
  localparam STATE_W = `XT_TSTATE_W;
  localparam PERIODS_W = `XT_TRK_PERIODS_W;
  localparam [1:0] SETTLE_LAST = 2'd2;

  // Slot steps
  localparam [2:0] L_IDLE = 3'd0;
  localparam [2:0] L_PENDING = 3'd1;
  localparam [2:0] L_READ = 3'd2;
  localparam [2:0] L_READ_WAIT = 3'd3;
  localparam [2:0] L_START = 3'd4;
  localparam [2:0] L_RUN = 3'd5;
  localparam [2:0] L_CLOSE = 3'd6;

  // Tell whether the live lane serves a state
  function served;
    input [STATE_W-1:0] state;
    begin
      served = (state == `XT_TSTATE_PULL) || (state == `XT_TSTATE_TRACK);
    end
  endfunction

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // Slot
  reg [LINK_W-1:0] link_reg;
  reg [TIME_W-1:0] time_reg;
  reg [`XT_CTX_W-1:0] ctx_reg;
  reg first_owed_reg;
  reg [1:0] settle_reg;

  wire [STATE_W-1:0] head_state = link_state[s_link*STATE_W+:STATE_W];
  wire [STATE_W-1:0] read_state = ctx_rd_data[`XT_CTX_STATE];
  wire [PERIODS_W-1:0] link_periods = trk_periods[link_reg*PERIODS_W+:PERIODS_W];
  wire [3:0] track_log2t = link_periods[`XT_TCFG_LOG2T];
  wire [3:0] pull_log2t = link_periods[`XT_TCFG_LOG2TP];
  wire start = (state_reg == L_IDLE) && s_valid && s_first && !s_marker && served(head_state);
  wire load_start = (state_reg == L_READ_WAIT) && served(read_state);

  // Beats at the FIFO head while a slot runs. A slot end waits until the
  // lane can hold the dump that it closes.
  wire running = (state_reg == L_RUN);
  wire own_sample = s_valid && !s_marker && (!s_first || first_owed_reg);
  wire ends = s_valid && (s_marker || (s_first && !first_owed_reg)) && lane_dump_free;
  wire take = running && own_sample && m_smp_ready;

  // Next step
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      L_IDLE: if (start) state_next = L_PENDING;
      L_PENDING: if (!pending[link_reg]) state_next = L_READ;
      L_READ: state_next = L_READ_WAIT;
      L_READ_WAIT: state_next = served(read_state) ? L_START : L_IDLE;
      L_START: if (lane_load) state_next = L_RUN;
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
    end
  end

  // Read the context once the loop holds no dump of the link
  assign ctx_rd_valid = (state_reg == L_READ);
  assign ctx_rd_link  = link_reg;

  always @(posedge clk) begin
    if (state_reg == L_READ_WAIT) ctx_reg <= ctx_rd_data;
  end

  // Propagate, jump and load the lane
  xt_trk_start #(
      .LINK_W(LINK_W)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .start(load_start),
      .ctx(ctx_reg),
      .start_time(time_reg),
      .link(link_reg),
      .log2t((ctx_reg[`XT_CTX_STATE] == `XT_TSTATE_TRACK) ? track_log2t : pull_log2t),
      .m_prop_valid(m_prop_valid),
      .m_prop_ready(m_prop_ready),
      .m_prop_ctx(m_prop_ctx),
      .m_prop_target(m_prop_target),
      .prop_resp_valid(prop_resp_valid),
      .prop_resp_chip(prop_resp_chip),
      .prop_resp_frac(prop_resp_frac),
      .prop_resp_cphase(prop_resp_cphase),
      .m_jreq_valid(m_jreq_valid),
      .m_jreq_ready(m_jreq_ready),
      .m_jreq_cfg(m_jreq_cfg),
      .m_jreq_phase(m_jreq_phase),
      .jresp_valid(jresp_valid),
      .jresp_state(jresp_state),
      .lane_load(lane_load),
      .lane_load_link(lane_load_link),
      .lane_load_chip(lane_load_chip),
      .lane_load_frac(lane_load_frac),
      .lane_load_rate(lane_load_rate),
      .lane_load_cphase(lane_load_cphase),
      .lane_load_fcw(lane_load_fcw),
      .lane_load_time(lane_load_time),
      .lane_load_log2t(lane_load_log2t),
      .lane_load_cfg(lane_load_cfg),
      .lane_load_log2k(lane_load_log2k),
      .lane_load_state(lane_load_state),
      .lane_load_gen(lane_load_gen),
      .lane_idle(lane_idle)
  );

  // Hold the first beat at the FIFO head until the lane takes it
  always @(posedge clk) begin
    if (!rst_n) first_owed_reg <= 1'b0;
    else if (lane_load) first_owed_reg <= 1'b1;
    else if (take) first_owed_reg <= 1'b0;
  end

  // Feed the slot's samples and end it at a marker or a new first beat
  assign m_smp_valid = running && own_sample;
  assign lane_close  = running && ends;

  // Drop beats that belong to no served slot
  wire drop = (state_reg == L_IDLE) && s_valid && !start;
  assign s_ready = drop || take || (running && ends && s_marker);

  // Wait for the last dump of the slot to reach the loop
  always @(posedge clk) begin
    if (!rst_n || state_reg != L_CLOSE || !lane_idle) settle_reg <= 2'd0;
    else if (settle_reg != SETTLE_LAST) settle_reg <= settle_reg + 2'd1;
  end

endmodule
