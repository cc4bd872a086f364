// Product unit checker
`include "xt_defs.vh"

module xt_xmul_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         s_prep_valid,
    input wire         s_prep_ready,
    input wire [127:0] s_prep_desc,
    input wire         prep_done,
    input wire         go,
    input wire         flush,
    input wire [  9:0] m_mem_req,
    input wire [169:0] m_mem_addr,
    input wire         m_fr_valid,
    input wire         m_fr_first,
    input wire         m_fr_last,
    input wire [ 31:0] m_fr_data0,
    input wire [ 31:0] m_fr_data1,
    input wire [127:0] m_fr_desc,
    input wire [  7:0] m_fr_exp,
    input wire [ 35:0] lane0_round_re,
    input wire [ 35:0] lane0_round_im,
    input wire [ 35:0] lane1_round_re,
    input wire [ 35:0] lane1_round_im
);

  reg  [13:0] beat_reg;
  wire [13:0] frame_length = 14'd1 << m_fr_desc[`XT_DESC_LOG2N];

  always @(posedge clk) begin
    if (!rst_n || flush) beat_reg <= 14'd0;
    else if (m_fr_valid) beat_reg <= m_fr_last ? 14'd0 : beat_reg + 14'd1;
  end

  // Start only a prepared frame
  a_go_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> prep_done);

  a_go_empties :
  assert property (@(posedge clk) disable iff (!rst_n) go && !flush |=> s_prep_ready);

  // Hold a descriptor until it is taken. A stop of the search may withdraw it, and then the
  // source is offered nothing and started by nothing until the flush.
  reg  offer_wait_reg;
  reg  withdrawn_reg;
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

  a_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_fr_valid && !m_fr_first |-> $stable(
      m_fr_desc
  ) && $stable(
      m_fr_exp
  ));

  a_frame_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_fr_valid |-> !m_fr_first && !m_fr_last && m_fr_data0 == 0 && m_fr_data1 == 0 &&
      m_fr_desc == 0 && m_fr_exp == 0);

  // Keep the product inside 16 bits before the rounding drops the wide bits
  function automatic in_range(input [35:0] rounded);
    in_range = ($signed(rounded[35:1]) <= 35'sd32767) && ($signed(rounded[35:1]) >= -35'sd32767);
  endfunction

  a_product_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_fr_valid |-> in_range(
      $past(lane0_round_re)
  ) && in_range(
      $past(lane0_round_im)
  ) && in_range(
      $past(lane1_round_re)
  ) && in_range(
      $past(lane1_round_im)
  ));

  // Read own lanes, in the spectra and replica banks, terms as a prefix
  genvar g;
  genvar h;
  generate
    for (g = 0; g < 10; g = g + 1) begin : g_channel
      a_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_mem_req[g] |-> m_mem_addr[g*17+16] == g[0] && m_mem_addr[g*17+:16] >= 16'h2000 &&
          m_mem_addr[g*17+:16] < 16'hE000);
    end
    for (g = 0; g < 5; g = g + 1) begin : g_pair
      a_lanes_together :
      assert property (@(posedge clk) disable iff (!rst_n) m_mem_req[2*g] == m_mem_req[2*g+1]);
    end
    for (g = 1; g < 4; g = g + 1) begin : g_prefix
      a_term_prefix :
      assert property (@(posedge clk) disable iff (!rst_n) m_mem_req[2*g] |-> m_mem_req[2*g-2]);
    end
    // Terms of one frame are read in the same cycle, so each needs a bank of its own
    for (g = 1; g < 4; g = g + 1) begin : g_term_banks
      for (h = 0; h < g; h = h + 1) begin : g_other
        a_term_banks :
        assert property (@(posedge clk) disable iff (!rst_n)
            m_mem_req[2*g] |-> m_mem_addr[2*g*17+12+:4] != m_mem_addr[2*h*17+12+:4]);
      end
    end
  endgenerate

  a_x_with_h :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_req[0] == m_mem_req[8]);

  a_no_request_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> m_mem_req == 10'd0);

endmodule
