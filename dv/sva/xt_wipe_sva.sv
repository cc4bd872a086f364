// Wipe checker
`include "xt_defs.vh"

module xt_wipe_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         s_prep_valid,
    input wire         s_prep_ready,
    input wire [127:0] s_prep_desc,
    input wire         prep_done,
    input wire         go,
    input wire         flush,
    input wire         m_fr_valid,
    input wire         m_fr_first,
    input wire         m_fr_last,
    input wire [ 31:0] m_fr_data0,
    input wire [ 31:0] m_fr_data1,
    input wire [127:0] m_fr_desc,
    input wire [  7:0] m_fr_exp,
    input wire [  1:0] m_mem_req,
    input wire [ 33:0] m_mem_addr,
    input wire [ 63:0] s_mem_rdata,
    input wire         s_vcmd_valid,
    input wire         s_vcmd_ready,
    input wire [ 31:0] s_vcmd_fcw,
    input wire [  3:0] s_vcmd_log2n,
    input wire [  1:0] s_vcmd_log2k,
    input wire [  1:0] s_vcmd_log2p,
    input wire         m_vs_valid,
    input wire         m_vs_first,
    input wire         m_vs_last,
    input wire [ 31:0] m_vs_data0,
    input wire [ 31:0] m_vs_data1,
    input wire [ 15:0] m_vs_index
);

  // Count frame beats
  reg  [13:0] beat_reg;
  reg  [16:0] vbeat_reg;
  reg  [16:0] vlength_reg;
  wire [13:0] frame_length = 14'd1 << m_fr_desc[`XT_DESC_LOG2N];
  wire [16:0] vspan = (17'd1 << s_vcmd_log2p) + 17'd1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_reg  <= 14'd0;
      vbeat_reg <= 17'd0;
    end else begin
      if (m_fr_valid) beat_reg <= m_fr_last ? 14'd0 : beat_reg + 14'd1;
      if (m_vs_valid) vbeat_reg <= m_vs_last ? 17'd0 : vbeat_reg + 17'd1;
    end
    if (s_vcmd_valid && s_vcmd_ready)
      vlength_reg <= vspan << ({1'b0, s_vcmd_log2n} + {3'b0, s_vcmd_log2k});
  end

  // Start only a prepared frame
  a_go_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> prep_done);

  a_go_empties :
  assert property (@(posedge clk) disable iff (!rst_n) go && !flush |=> s_prep_ready);

  // Hold a descriptor until it is taken. A stop of the search may withdraw it, and then the
  // source is offered nothing and started by nothing until the flush.
  reg offer_wait_reg;
  reg withdrawn_reg;
  wire withdrawal = offer_wait_reg && !s_prep_valid;

  always @(posedge clk) begin
    offer_wait_reg <= rst_n && !flush && s_prep_valid && !s_prep_ready;
    if (!rst_n || flush) withdrawn_reg <= 1'b0;
    else if (withdrawal) withdrawn_reg <= 1'b1;
  end

  a_prep_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_prep_valid && !s_prep_ready |=> !s_prep_valid || $stable(
      s_prep_desc
  ));

  a_prep_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      withdrawal || withdrawn_reg |-> !s_prep_valid && !go);

  a_vcmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_vcmd_valid && !s_vcmd_ready |=> s_vcmd_valid && $stable(
      s_vcmd_fcw
  ));

  // Keep frames contiguous and of their length
  a_frame_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fr_valid && !m_fr_last && !flush |=> m_fr_valid && !m_fr_first);

  a_frame_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fr_valid && beat_reg == 14'd0 |-> m_fr_first);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fr_valid |-> (m_fr_last == (beat_reg == frame_length - 14'd1)));

  a_frame_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_fr_valid && !m_fr_first |-> $stable(
      m_fr_desc
  ));

  a_frame_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_fr_valid |-> !m_fr_first && !m_fr_last && m_fr_data0 == 0 && m_fr_data1 == 0 &&
      m_fr_desc == 0 && m_fr_exp == 0);

  // Keep the verify stream contiguous and complete
  a_vs_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vs_valid && !m_vs_last && !flush |=> m_vs_valid && !m_vs_first);

  a_vs_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vs_valid && vbeat_reg == 17'd0 |-> m_vs_first && m_vs_index == 16'd0);

  a_vs_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vs_valid |-> (m_vs_last == (vbeat_reg == vlength_reg - 17'd1)));

  a_vs_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_vs_valid |-> !m_vs_first && !m_vs_last && m_vs_data0 == 0 && m_vs_data1 == 0 &&
      m_vs_index == 0);

  a_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_fr_valid && m_vs_valid));

  // Read only the capture. A verify read takes channel 1 for lane 0 and channel 2 for lane 1, and
  // the two reads of a frame beat, which may take any lanes, never meet in one bank
  a_channel1_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req[0] |-> m_mem_addr[15:0] < 16'h2000);

  a_channel2_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req[1] |-> m_mem_addr[32:17] < 16'h2000);

  a_channel1_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req == 2'b01 |-> !m_mem_addr[16]);

  a_channel2_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req == 2'b10 |-> m_mem_addr[33]);

  a_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req == 2'b11 |-> m_mem_addr[16:`XT_BANK_AW] != m_mem_addr[33:17+`XT_BANK_AW]);

  a_no_request_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> m_mem_req == 2'b00);

endmodule
