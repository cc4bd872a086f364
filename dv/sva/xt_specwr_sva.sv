// Spectrum writer checker
`include "xt_defs.vh"

module xt_specwr_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         flush,
    input wire         s_eng_valid,
    input wire         s_eng_first,
    input wire         s_eng_last,
    input wire [127:0] s_eng_desc,
    input wire [  1:0] m_mem_req,
    input wire [  1:0] m_mem_we,
    input wire [ 33:0] m_mem_addr,
    input wire         m_done_valid,
    input wire [127:0] m_done_desc
);

  // Write both lanes together, each in its own lane
  a_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_req == m_mem_we);

  a_lanes_together :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_req[0] == m_mem_req[1]);

  a_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req[0] |-> !m_mem_addr[16] && m_mem_addr[33] && m_mem_addr[15:0] == m_mem_addr[32:17]);

  a_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req[0] |-> m_mem_addr[15:0] >= 16'h2000 && m_mem_addr[15:0] < 16'hE000);

  // Write only what the engine gave one cycle earlier
  a_write_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_req[0] |-> $past(s_eng_valid));

  a_no_y_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_eng_valid && s_eng_first && s_eng_desc[`XT_DESC_KIND] == `XT_KIND_Y |=> !m_mem_req[0]);

  // Report a frame after its last write
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> $past(m_mem_req[0]));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |=> !m_done_valid);

  a_done_desc_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !m_done_valid |-> m_done_desc == 0);

endmodule
