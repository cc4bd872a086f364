// Peak search checker
`include "xt_defs.vh"

module xt_peak_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      flush,
    input wire                      s_eng_valid,
    input wire                      s_eng_first,
    input wire [`XT_FR_INDEX_W-1:0] s_eng_index,
    input wire [    `XT_DESC_W-1:0] s_eng_desc,
    input wire                      m_pk_valid,
    input wire [    `XT_DESC_W-1:0] m_pk_desc,
    input wire [              13:0] m_pk_pos0,
    input wire [              32:0] m_pk_val0,
    input wire                      m_pk_pass0,
    input wire [              13:0] m_pk_pos1,
    input wire [              32:0] m_pk_val1,
    input wire                      m_pk_pass1,
    input wire [              47:0] m_pk_sum
);

  wire [ 3:0] out_log2n = m_pk_desc[`XT_DESC_LOG2N];
  wire [14:0] out_m = 15'd2 << out_log2n;

  // Result is a single-cycle pulse
  property p_pulse;
    @(posedge clk) disable iff (!rst_n) m_pk_valid |=> !m_pk_valid;
  endproperty
  assert property (p_pulse);

  // Second peak never beats the first, and passes only if the first does
  property p_order;
    @(posedge clk) disable iff (!rst_n) m_pk_valid |-> (m_pk_val1 <= m_pk_val0) && (!m_pk_pass1 || m_pk_pass0);
  endproperty
  assert property (p_order);

  // Positions lie in the frame, and the peaks are in the sum
  property p_range;
    @(posedge clk) disable iff (!rst_n)
        m_pk_valid |-> ({1'b0, m_pk_pos0} < out_m) && ({1'b0, m_pk_pos1} < out_m) &&
                       ({15'd0, m_pk_val0} <= m_pk_sum);
  endproperty
  assert property (p_range);

  // Results are only of Y frames
  property p_kind;
    @(posedge clk) disable iff (!rst_n) m_pk_valid |-> (m_pk_desc[`XT_DESC_KIND] == `XT_KIND_Y);
  endproperty
  assert property (p_kind);

  // Engine index stays below N of a Y frame
  property p_index;
    @(posedge clk) disable iff (!rst_n || flush)
        s_eng_valid && s_eng_first && (s_eng_desc[`XT_DESC_KIND] == `XT_KIND_Y) |->
        ({2'b00, s_eng_index} < (15'd1 << s_eng_desc[`XT_DESC_LOG2N]));
  endproperty
  assert property (p_index);

endmodule
