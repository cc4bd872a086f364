// Excision unit checker
`include "xt_defs.vh"

module xt_excise_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         flush,
    input wire         s_cmd_valid,
    input wire         s_cmd_ready,
    input wire [  1:0] s_cmd_pass,
    input wire [  3:0] m_done,
    input wire         m_fr_valid,
    input wire         m_fr_first,
    input wire         m_fr_last,
    input wire [ 31:0] m_fr_data0,
    input wire [ 31:0] m_fr_data1,
    input wire [127:0] m_fr_desc,
    input wire [  7:0] m_fr_exp,
    input wire         window_valid,
    input wire         reader_valid,
    input wire [  4:0] m_mem_req,
    input wire [ 84:0] m_mem_addr,
    input wire [  1:0] reader_req,
    input wire [ 33:0] reader_addr,
    input wire [  3:0] pack_req,
    input wire [ 67:0] pack_addr,
    input wire         folded,
    input wire         m_cap_req,
    input wire         m_cap_we,
    input wire [ 16:0] m_cap_addr,
    input wire [ 31:0] m_cap_wdata,
    input wire [  4:0] res_shift,
    input wire [ 14:0] res_zeroed,
    input wire [  3:0] log2n_reg,
    input wire         scan_done,
    input wire [ 14:0] scan_count,
    input wire         reader_busy,
    input wire         pack_busy
);

  // The window and the inverse reads never share the engine input
  a_sources_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_valid && reader_valid));

  a_frame_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_fr_valid |-> !m_fr_first && !m_fr_last && m_fr_data0 == 0 && m_fr_data1 == 0 &&
          m_fr_desc == 0 && m_fr_exp == 0);

  a_frame_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fr_valid |-> m_fr_desc[`XT_DESC_KIND] == `XT_KIND_E);

  // An inverse frame starts exactly the go latency after its command
  a_inverse_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_cmd_valid && s_cmd_ready && s_cmd_pass == 2'd2 |-> ##(`XT_GO_LATENCY) m_fr_valid && m_fr_first);

  a_inverse_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_valid |-> m_fr_desc[`XT_DESC_INVERSE]);

  // A waiting command never changes its pass
  // The sequencer withdraws a waiting command when the activation stops,
  // some cycles before the flush, so withdrawal is allowed here and the
  // sequencer's checker ties it to the stop.
  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_cmd_valid && !s_cmd_ready |=> !s_cmd_valid || $stable(
      s_cmd_pass
  ));

  // Passes wait for their own reader
  a_reader_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_ready && (s_cmd_pass == 2'd1 || s_cmd_pass == 2'd2) |-> !reader_busy);

  a_pack_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_ready && s_cmd_pass == 2'd3 |-> !pack_busy);

  // Done pulses last one cycle
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (m_done & $past(m_done)) == 4'd0);

  // Reads: both lanes of one word, the three pack reads together, inside the frame buffers
  a_reader_together :
  assert property (@(posedge clk) disable iff (!rst_n) reader_req[0] == reader_req[1]);

  a_reader_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_req[0] |-> !reader_addr[16] && reader_addr[33] && reader_addr[15:0] == reader_addr[32:17]);

  a_pack_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_req[1] == pack_req[2] && pack_req[2] == pack_req[3]);

  // The fourth pack read shares the reader's lane 0 channel, only in a folded middle group
  a_pack_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_req[0] |-> pack_req[1] && folded && !reader_req[0] && !pack_addr[16]);

  a_pack_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_req[1] |-> pack_addr[33] && !pack_addr[50] && pack_addr[32:17] == pack_addr[49:34]);

  a_channel_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mem_req == {pack_req[3:1], reader_req[1], reader_req[0] | pack_req[0]});

  genvar g;
  generate
    for (g = 0; g < 5; g = g + 1) begin : g_channel
      a_region :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_mem_req[g] |-> m_mem_addr[g*17+:16] >= 16'h2000 && m_mem_addr[g*17+:16] < 16'hE000);

      a_idle_address :
      assert property (@(posedge clk) disable iff (!rst_n) !m_mem_req[g] |-> m_mem_addr[g*17+:17] == 0);
    end
  endgenerate

  // Capture writes: lane 0, then lane 1 of the same word, inside the capture
  a_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_cap_req == m_cap_we);

  a_capture_region :
  assert property (@(posedge clk) disable iff (!rst_n) m_cap_req |-> m_cap_addr[15:0] < 16'h2000);

  // A flush in the cycle of the first write cancels the second. The flush is part of the
  // antecedent, because simulators sample a disable condition at different times.
  a_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cap_req && !$past(m_cap_req) && !flush |=> m_cap_req);

  // Without folding the pair is lane 0, then lane 1 of the same word
  a_lane_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !folded && m_cap_req && !m_cap_addr[16] && !flush |=> m_cap_req && m_cap_addr[16] &&
          m_cap_addr[15:0] == $past(
      m_cap_addr[15:0]
  ));

  a_capture_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_cap_req |-> m_cap_addr == 0 && m_cap_wdata == 0);

  // A floor is never empty, a frame never loses every bin, and the shift stays in range
  a_floor_count :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done |-> scan_count != 0);

  a_zeroed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) {17'd0, res_zeroed} < (32'd2 << log2n_reg));

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) res_shift <= 5'd15);

endmodule
