// Folded replica source checker
`include "xt_defs.vh"

module xt_fold_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_prep_valid,
    input wire                      s_prep_ready,
    input wire                      prep_done,
    input wire                      go,
    input wire                      flush,
    input wire                      m_jreq_valid,
    input wire                      m_jreq_ready,
    input wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg,
    input wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input wire                      s_jresp_valid,
    input wire                      m_fr_valid,
    input wire                      m_fr_first,
    input wire                      m_fr_last,
    input wire [ `XT_FR_DATA_W-1:0] m_fr_data0,
    input wire [ `XT_FR_DATA_W-1:0] m_fr_data1,
    input wire [    `XT_DESC_W-1:0] m_fr_desc,
    input wire [  `XT_FR_EXP_W-1:0] m_fr_exp
);

  localparam int GO_LATENCY = `XT_GO_LATENCY;

  // Count the beats of the frame on the output
  logic        in_frame;
  logic [13:0] beat;
  logic [13:0] beat_last;
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_frame <= 1'b0;
      beat <= '0;
    end else if (m_fr_valid) begin
      in_frame <= !m_fr_last;
      beat <= m_fr_last ? '0 : beat + 1'b1;
      if (m_fr_first) beat_last <= (14'd1 << m_fr_desc[`XT_DESC_LOG2N]) - 1'b1;
    end
  end

  // First beat opens a frame, and no frame opens inside another
  property p_first;
    @(posedge clk) disable iff (!rst_n) m_fr_valid && !in_frame |-> m_fr_first;
  endproperty
  assert property (p_first);

  property p_first_inside;
    @(posedge clk) disable iff (!rst_n) in_frame |-> !m_fr_first;
  endproperty
  assert property (p_first_inside);

  // Beats are contiguous up to the last
  property p_contiguous;
    @(posedge clk) disable iff (!rst_n || flush) in_frame |-> m_fr_valid;
  endproperty
  assert property (p_contiguous);

  // Last beat is beat N-1
  property p_last;
    @(posedge clk) disable iff (!rst_n)
        m_fr_valid && in_frame |-> (m_fr_last == (beat == beat_last));
  endproperty
  assert property (p_last);

  property p_last_first;
    @(posedge clk) disable iff (!rst_n)
        m_fr_valid && m_fr_first |-> (m_fr_last == (m_fr_desc[`XT_DESC_LOG2N] == 4'd0));
  endproperty
  assert property (p_last_first);

  // Outputs are zero between frames
  property p_quiet;
    @(posedge clk) disable iff (!rst_n)
        !m_fr_valid |-> !m_fr_first && !m_fr_last && m_fr_data0 == '0 && m_fr_data1 == '0 &&
        m_fr_desc == '0 && m_fr_exp == '0;
  endproperty
  assert property (p_quiet);

  // Lane 1 and the exponent are zero, and the descriptor is of kind H
  property p_content;
    @(posedge clk) disable iff (!rst_n)
        m_fr_valid |-> m_fr_data1 == '0 && m_fr_exp == '0 && m_fr_data0[15:0] == '0 &&
        m_fr_desc[`XT_DESC_KIND] == `XT_KIND_H;
  endproperty
  assert property (p_content);

  // Go only while prepared, and the first beat exactly at the go latency
  property p_go_ready;
    @(posedge clk) disable iff (!rst_n) go |-> prep_done;
  endproperty
  assert property (p_go_ready);

  property p_go_latency;
    @(posedge clk) disable iff (!rst_n || flush) go |-> ##GO_LATENCY(m_fr_valid && m_fr_first);
  endproperty
  assert property (p_go_latency);

  // Go empties the holding register
  property p_go_empties;
    @(posedge clk) disable iff (!rst_n) go && !flush |=> s_prep_ready && !prep_done;
  endproperty
  assert property (p_go_empties);

  // Jump request held until ready
  property p_jump_hold;
    @(posedge clk) disable iff (!rst_n) m_jreq_valid && !m_jreq_ready |=> m_jreq_valid && $stable(
        m_jreq_cfg
    ) && $stable(
        m_jreq_phase
    );
  endproperty
  assert property (p_jump_hold);

  // One jump request outstanding at a time
  logic jump_waiting;
  always_ff @(posedge clk) begin
    if (!rst_n) jump_waiting <= 1'b0;
    else if (m_jreq_valid && m_jreq_ready) jump_waiting <= 1'b1;
    else if (s_jresp_valid) jump_waiting <= 1'b0;
  end

  property p_jump_single;
    @(posedge clk) disable iff (!rst_n) jump_waiting |-> !m_jreq_valid;
  endproperty
  assert property (p_jump_single);

endmodule
