// Sample ingress checker
`include "xt_defs.vh"

module xt_ingress_sva (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  s_axis_sample_tvalid,
    input wire                  s_axis_sample_tready,
    input wire                  cap_abort,
    input wire                  cap_start,
    input wire                  cap_half,
    input wire                  cap_done,
    input wire                  cap_drop,
    input wire                  slot_start,
    input wire                  sat_event,
    input wire                  m_trk_valid,
    input wire                  m_mem_req,
    input wire                  m_mem_we,
    input wire [`XT_MEM_AW-1:0] m_mem_addr
);

  // Track the capture between start and its end, and its first half
  reg open_reg;
  reg half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      half_reg <= 1'b0;
    end else begin
      open_reg <= (open_reg || cap_start) && !cap_done && !cap_drop && !cap_abort;
      half_reg <= (half_reg || cap_half) && !cap_start && !cap_done && !cap_drop && !cap_abort;
    end
  end

  // Ready exactly out of reset
  a_tready :
  assert property (@(posedge clk) s_axis_sample_tready == rst_n);

  // One write channel, writes only
  a_write_enable :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_we == m_mem_req);

  // Writes only inside a capture and into the capture region
  a_write_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_req |-> open_reg);
  a_write_region :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_mem_req |-> m_mem_addr[`XT_LANE_AW-1:`XT_BANK_AW+1] == '0);
  a_write_new_word :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_req && $past(
      m_mem_req
  ) |-> m_mem_addr != $past(
      m_mem_addr
  ));

  // Start, then done or drop
  a_start_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) cap_start |-> !open_reg);
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cap_start |=> !cap_start ##1 !cap_start ##1 !cap_start ##1 !cap_start);
  a_done_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> open_reg && m_mem_req);
  a_drop_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) cap_drop |-> open_reg || cap_start);
  a_done_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_done && cap_drop));

  // Channel 1 complete once per capture, with a write, before the end and never after an abort
  a_half_when_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cap_half |-> open_reg && m_mem_req && !half_reg);
  a_half_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cap_half |-> !cap_start && !cap_done && !cap_drop && !$past(
      cap_abort
  ));
  a_done_after_half :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> half_reg);

  // Tracker beat four cycles after its acceptance
  a_tracker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_trk_valid |-> $past(
      s_axis_sample_tvalid && s_axis_sample_tready, 4
  ));

  // Quiet outputs in the first cycle out of reset
  a_quiet_after_reset :
  assert property (@(posedge clk) rst_n && $past(
      !rst_n
  ) |-> !m_mem_req && !cap_start && !cap_half && !cap_done && !cap_drop && !m_trk_valid &&
      !slot_start && !sat_event);

endmodule
