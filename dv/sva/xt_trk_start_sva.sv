// Lane start checker
`include "xt_defs.vh"

module xt_trk_start_sva #(
    parameter LINK_W = `XT_LINK_W
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  start,
    input wire [ `XT_CTX_W-1:0] ctx,
    input wire [`XT_TIME_W-1:0] start_time,
    input wire [LINK_W-1:0] link,
    input wire [           3:0] log2t,
    input wire                  m_prop_valid,
    input wire                  m_prop_ready,
    input wire [`XT_TIME_W-1:0] m_prop_target,
    input wire                  prop_resp_valid,
    input wire                  m_jreq_valid,
    input wire                  m_jreq_ready,
    input wire                  jresp_valid,
    input wire                  lane_load,
    input wire [`XT_TIME_W-1:0] lane_load_time,
    input wire                  lane_idle,
    input wire [           2:0] state_reg
);

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_PROP_WAIT = 3'd3;
  localparam [2:0] S_JUMP_WAIT = 3'd5;

  // Cycles from the start to the lane load: one propagation and one jump,
  // each behind at most one other request, and a jump engine grant
  localparam START_BOUND = 2 * `XT_TRK_PROP_LATENCY + 3 * 64 + 16;

  // Start only when idle, and hold the request until the lane is loaded
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_reg == S_IDLE);

  a_time_stable :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg != S_IDLE |-> $stable(
      {start_time, link}
  ));

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg != S_IDLE && $past(
      state_reg
  ) != S_IDLE |-> $stable(
      {ctx, log2t}
  ));

  // Ask the propagator for the sample before the first one
  a_prop_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_prop_valid |-> m_prop_target == start_time - 1'b1);

  a_prop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_prop_valid && !m_prop_ready |=> m_prop_valid);

  a_jreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_jreq_valid && !m_jreq_ready |=> m_jreq_valid);

  // Take each answer only while waiting for it
  a_prop_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_resp_valid |-> state_reg == S_PROP_WAIT);

  a_jump_answer :
  assert property (@(posedge clk) disable iff (!rst_n) jresp_valid |-> state_reg == S_JUMP_WAIT);

  // Load an idle lane once per start, from the first sample's time, within the bound
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_load |-> lane_idle);

  a_load_time :
  assert property (@(posedge clk) disable iff (!rst_n) lane_load |-> lane_load_time == start_time);

  a_load_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && lane_idle |-> ##[1:START_BOUND] lane_load);

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) lane_load |=> !lane_load);

endmodule
