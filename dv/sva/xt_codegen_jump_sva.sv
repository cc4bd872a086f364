// Jump engine checker
`include "xt_defs.vh"

module xt_codegen_jump_sva (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire [               `XT_JUMP_CLIENTS-1:0] s_jreq_valid,
    input wire [               `XT_JUMP_CLIENTS-1:0] s_jreq_ready,
    input wire [`XT_JUMP_CLIENTS*`XT_CODE_CFG_W-1:0] s_jreq_cfg,
    input wire [    `XT_JUMP_CLIENTS*`XT_CODE_W-1:0] s_jreq_phase,
    input wire [               `XT_JUMP_CLIENTS-1:0] m_jresp_valid,
    input wire [                     `XT_CODE_W-1:0] m_jresp_state,
    input wire [                     `XT_CODE_W-1:0] m_jresp_phase
);

  localparam int C = `XT_JUMP_CLIENTS;
  localparam int CFG_W = `XT_CODE_CFG_W;
  localparam int W = `XT_CODE_W;

  // Track the request outstanding at each client
  logic [C-1:0] outstanding;
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= (outstanding | (s_jreq_valid & s_jreq_ready)) & ~m_jresp_valid;
  end

  // At most one grant and one response per cycle
  property p_onehot;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        s_jreq_ready
    ) && $onehot0(
        m_jresp_valid
    );
  endproperty
  assert property (p_onehot);

  // Grant only a valid request
  property p_ready_valid;
    @(posedge clk) disable iff (!rst_n) (s_jreq_ready & ~s_jreq_valid) == '0;
  endproperty
  assert property (p_ready_valid);

  for (genvar i = 0; i < C; i++) begin : g_client
    // Lower index wins
    property p_priority;
      @(posedge clk) disable iff (!rst_n) s_jreq_ready[i] |-> (s_jreq_valid & ((1 << i) - 1)) == '0;
    endproperty
    assert property (p_priority);

    // Client holds valid and its request until ready
    property p_hold;
      @(posedge clk) disable iff (!rst_n)
          s_jreq_valid[i] && !s_jreq_ready[i] |=> s_jreq_valid[i] &&
          $stable(
          s_jreq_cfg[i*CFG_W+:CFG_W]
      ) && $stable(
          s_jreq_phase[i*W+:W]
      );
    endproperty
    assert property (p_hold);

    // One request outstanding per client
    property p_single;
      @(posedge clk) disable iff (!rst_n) outstanding[i] |-> !s_jreq_ready[i];
    endproperty
    assert property (p_single);

    // Response only to a granted request
    property p_response_owed;
      @(posedge clk) disable iff (!rst_n) m_jresp_valid[i] |-> outstanding[i];
    endproperty
    assert property (p_response_owed);

    // Response within the jump latency of the grant
    property p_latency;
      @(posedge clk) disable iff (!rst_n)
          s_jreq_valid[i] && s_jreq_ready[i] |-> ##[1:`XT_JUMP_LATENCY] m_jresp_valid[i];
    endproperty
    assert property (p_latency);
  end

  // The reduced phase is below the length of the code that was asked for
  logic [CFG_W-1:0] cfg_asked[C];
  logic [W-1:0] length_asked[C];
  always_ff @(posedge clk) begin
    for (int i = 0; i < C; i++) begin
      if (s_jreq_valid[i] && s_jreq_ready[i]) cfg_asked[i] <= s_jreq_cfg[i*CFG_W+:CFG_W];
    end
  end
  always_comb begin
    for (int i = 0; i < C; i++) length_asked[i] = cfg_asked[i][`XT_CODE_LENGTH];
  end
  for (genvar i = 0; i < C; i++) begin : g_range
    property p_phase_range;
      @(posedge clk) disable iff (!rst_n)
          m_jresp_valid[i] && length_asked[i] != '0 |-> m_jresp_phase < length_asked[i];
    endproperty
    assert property (p_phase_range);
  end

endmodule
