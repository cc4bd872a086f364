// Verifier checker
`include "xt_defs.vh"

module xt_verify_sva (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  flush,
    input wire                  m_cell_valid,
    input wire                  verify_grant,
    input wire                  m_vcmd_valid,
    input wire                  m_vcmd_ready,
    input wire [          31:0] m_vcmd_fcw,
    input wire [           3:0] m_vcmd_log2n,
    input wire [           1:0] m_vcmd_log2k,
    input wire [           1:0] m_vcmd_log2p,
    input wire                  m_jreq_valid,
    input wire                  m_jreq_ready,
    input wire [`XT_CODE_W-1:0] m_jreq_phase,
    input wire                  s_jresp_valid,
    input wire                  m_vdone_valid,
    input wire                  m_vdone_confirmed,
    input wire [           7:0] m_vdone_frac
);

  // Requests hold until accepted
  property p_jreq_hold;
    @(posedge clk) disable iff (!rst_n || flush)
        m_jreq_valid && !m_jreq_ready |=> m_jreq_valid && $stable(
        m_jreq_phase
    );
  endproperty
  assert property (p_jreq_hold);

  property p_vcmd_hold;
    @(posedge clk) disable iff (!rst_n || flush)
        m_vcmd_valid && !m_vcmd_ready |=> m_vcmd_valid && $stable(
        {m_vcmd_fcw, m_vcmd_log2n, m_vcmd_log2k, m_vcmd_log2p}
    );
  endproperty
  assert property (p_vcmd_hold);

  // At most one jump outstanding
  property p_one_jump;
    @(posedge clk) disable iff (!rst_n || flush) m_jreq_valid && m_jreq_ready |=> !m_jreq_valid until s_jresp_valid;
  endproperty
  assert property (p_one_jump);

  // Results are single-cycle pulses
  property p_cell_pulse;
    @(posedge clk) disable iff (!rst_n) m_cell_valid |=> !m_cell_valid;
  endproperty
  assert property (p_cell_pulse);

  property p_vdone_pulse;
    @(posedge clk) disable iff (!rst_n) m_vdone_valid |=> !m_vdone_valid;
  endproperty
  assert property (p_vdone_pulse);

  // A false alarm carries no fraction
  property p_false_alarm;
    @(posedge clk) disable iff (!rst_n) m_vdone_valid && !m_vdone_confirmed |-> m_vdone_frac == 8'd0;
  endproperty
  assert property (p_false_alarm);

  // No cell result and verification end in the same cycle
  property p_exclusive;
    @(posedge clk) disable iff (!rst_n) !(m_cell_valid && m_vdone_valid);
  endproperty
  assert property (p_exclusive);

endmodule
