// Transform engine stream checks
module xt_fft_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_fr_valid,
    input logic         s_fr_first,
    input logic         s_fr_last,
    input logic [127:0] s_fr_desc,
    input logic         m_eng_valid,
    input logic         m_eng_first,
    input logic         m_eng_last,
    input logic [ 31:0] m_eng_data0,
    input logic [ 31:0] m_eng_data1,
    input logic [ 12:0] m_eng_index,
    input logic [127:0] m_eng_desc,
    input logic [ 15:0] m_eng_max,
    input logic [  7:1] entry_select,
    input logic [  7:1] entry_busy
);

  logic        in_open;
  logic        out_open;
  logic [13:0] out_beats;
  logic [13:0] out_half;

  // Track open frames and count output beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open   <= 1'b0;
      out_open  <= 1'b0;
      out_beats <= '0;
    end else begin
      if (s_fr_valid) in_open <= !s_fr_last;
      if (m_eng_valid) begin
        out_open  <= !m_eng_last;
        out_beats <= m_eng_first ? 14'd1 : out_beats + 14'd1;
      end
    end
  end

  assign out_half = 14'd1 << m_eng_desc[8:5];

  // Input frames are contiguous and sized in range
  assert property (@(posedge clk) disable iff (!rst_n) in_open |-> s_fr_valid && !s_fr_first)
  else $error("input frame has a gap or a second first beat");
  assert property (@(posedge clk) disable iff (!rst_n) s_fr_valid && !in_open |-> s_fr_first)
  else $error("input beat outside a frame");
  assert property (@(posedge clk) disable iff (!rst_n)
    s_fr_valid && s_fr_first |-> s_fr_desc[8:5] >= 4'd7 && s_fr_desc[8:5] <= 4'd13)
  else $error("input frame size out of range");

  // Output frames are contiguous, paired and complete
  assert property (@(posedge clk) disable iff (!rst_n) out_open |-> m_eng_valid && !m_eng_first)
  else $error("output frame has a gap or a second first beat");
  assert property (@(posedge clk) disable iff (!rst_n) m_eng_valid && !out_open |-> m_eng_first)
  else $error("output beat outside a frame");
  assert property (@(posedge clk) disable iff (!rst_n) m_eng_valid && m_eng_last |-> out_beats + 14'd1 == out_half
                   || m_eng_first && out_half == 14'd1)
  else $error("output frame length differs from its size");
  assert property (@(posedge clk) disable iff (!rst_n) m_eng_valid |-> {1'b0, m_eng_index} < out_half)
  else $error("output index out of range");

  // Idle outputs are zero
  assert property (@(posedge clk) disable iff (!rst_n)
    !m_eng_valid |-> !m_eng_first && !m_eng_last && m_eng_data0 == '0 && m_eng_data1 == '0 && m_eng_index == '0)
  else $error("output not zero while idle");

  // Output components never reach the negative full scale
  assert property (@(posedge clk) disable iff (!rst_n)
    m_eng_valid |-> m_eng_data0[31:16] != 16'h8000 && m_eng_data0[15:0] != 16'h8000
                 && m_eng_data1[31:16] != 16'h8000 && m_eng_data1[15:0] != 16'h8000
                 && m_eng_max <= 16'd32767)
  else $error("output component out of range");

  // A new frame never lands on a stage that still carries the previous one
  assert property (@(posedge clk) disable iff (!rst_n) (entry_select & entry_busy) == '0)
  else $error("frame entered a stage still in use, the gap before a smaller frame was too short");

  // Back-to-back output frames
  cover property (@(posedge clk) disable iff (!rst_n) m_eng_valid && m_eng_last ##1 m_eng_valid && m_eng_first);

endmodule
