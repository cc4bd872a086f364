// Capture write and status checker
`include "xt_defs.vh"

module xt_ingress_formal_sva #(
    parameter bit CHECK_WORDS = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axis_sample_tvalid,
    input logic                   s_axis_sample_tready,
    input logic [`XT_LOG2N_W-1:0] cap_log2n,
    input logic [`XT_LOG2K_W-1:0] cap_log2k,
    input logic [`XT_LOG2P_W-1:0] cap_log2p,
    input logic                   cap_abort,
    input logic                   cap_start,
    input logic                   cap_half,
    input logic                   cap_done,
    input logic                   cap_drop,
    input logic                   m_mem_req,
    input logic                   m_mem_we,
    input logic [ `XT_MEM_AW-1:0] m_mem_addr,
    input logic [ `XT_MEM_AW-1:0] track_free
);

  localparam int AW = `XT_MEM_AW;
  localparam int LW = `XT_LANE_AW;
  localparam int NW = `XT_LOG2N_W;
  localparam int KW = `XT_LOG2K_W;
  localparam int PW = `XT_LOG2P_W;

  // Delay the capture size to the start pulse
  logic [3:0][NW-1:0] log2n_pipe_reg;
  logic [3:0][KW-1:0] log2k_pipe_reg;
  logic [3:0][PW-1:0] log2p_pipe_reg;

  always_ff @(posedge clk) begin
    log2n_pipe_reg <= {log2n_pipe_reg[2:0], cap_log2n};
    log2k_pipe_reg <= {log2k_pipe_reg[2:0], cap_log2k};
    log2p_pipe_reg <= {log2p_pipe_reg[2:0], cap_log2p};
  end

  // Follow the open capture and its size
  logic open_reg;
  logic [NW-1:0] log2n_reg;
  logic [KW-1:0] log2k_reg;
  logic [PW-1:0] log2p_reg;
  logic [NW-1:0] log2n_now;
  logic [KW-1:0] log2k_now;
  logic [PW-1:0] log2p_now;
  logic [LW-1:0] block_words;
  logic [2:0] fold;
  logic [LW-1:0] lane0_words;
  logic [LW-1:0] lane1_words;
  logic in_capture;

  assign log2n_now = cap_start ? log2n_pipe_reg[3] : log2n_reg;
  assign log2k_now = cap_start ? log2k_pipe_reg[3] : log2k_reg;
  assign log2p_now = cap_start ? log2p_pipe_reg[3] : log2p_reg;
  assign block_words = LW'(1) << (log2n_now + NW'(log2k_now) - NW'(2));
  assign fold = 3'(1) << log2p_now;
  assign in_capture = open_reg || cap_start;

  // A channel's P+1 blocks alternate between the lanes, lane 0 taking the even ones
  assign lane0_words = LW'(({1'b0, fold} + 4'd2) >> 1) * block_words;
  assign lane1_words = LW'(({1'b0, fold} + 4'd1) >> 1) * block_words;

  // Each channel takes the first words of its own bank in both lanes
  function automatic logic in_region(input logic [AW-1:0] address);
    return address[LW-1:`XT_BANK_AW+1] == '0 &&
        LW'(address[`XT_BANK_AW-1:0]) < (address[AW-1] ? lane1_words : lane0_words);
  endfunction

  // Channel 1 complete in the open capture
  logic half_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else open_reg <= in_capture && !cap_done && !cap_drop && !cap_abort;
    if (!rst_n) half_reg <= 1'b0;
    else half_reg <= (cap_half || (half_reg && !cap_start)) && !cap_done && !cap_drop && !cap_abort;
    if (cap_start) begin
      log2n_reg <= log2n_pipe_reg[3];
      log2k_reg <= log2k_pipe_reg[3];
      log2p_reg <= log2p_pipe_reg[3];
    end
  end

  // Count the cycles since the last start
  logic [2:0] start_gap_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) start_gap_reg <= 3'd0;
    else if (cap_start) start_gap_reg <= 3'd4;
    else if (start_gap_reg != 3'd0) start_gap_reg <= start_gap_reg - 3'd1;
  end

  // Choose one word to follow
  logic [AW-1:0] track_addr;
`ifdef FORMAL
  assign track_addr = track_free;
`else
  logic [  15:0] lfsr_reg;
  logic [AW-1:0] track_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) lfsr_reg <= 16'h1D2B;
    else lfsr_reg <= {lfsr_reg[14:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]};
    if (!rst_n || cap_start) track_reg <= {lfsr_reg[0], lfsr_reg[15:0] & 16'h1FFF};
  end
  assign track_addr = cap_start ? {lfsr_reg[0], lfsr_reg[15:0] & 16'h1FFF} : track_reg;
`endif

  // Count writes of the followed word in the open capture
  logic hit;
  logic [1:0] hits_reg;
  logic [1:0] hits_now;
  logic tracked_in_region;

  assign hit = m_mem_req && (m_mem_addr == track_addr);
  assign hits_now = (cap_start ? 2'd0 : hits_reg) + 2'(hit);
  assign tracked_in_region = in_region(track_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) hits_reg <= 2'd0;
    else if (hits_now != 2'd3) hits_reg <= hits_now;
  end

  // Ready out of reset
  a_ready :
  assert property (@(posedge clk) s_axis_sample_tready == rst_n);

  // One write request per cycle, and only inside a capture and its region
  a_write_enable :
  assert property (@(posedge clk) !rst_n || m_mem_we == m_mem_req);
  a_write_inside :
  assert property (@(posedge clk) !rst_n || !m_mem_req || in_capture);
  a_write_region :
  assert property (@(posedge clk) !rst_n || !m_mem_req || in_region(m_mem_addr));

  // Exactly one end per capture, and no start before the end
  a_end_inside :
  assert property (@(posedge clk) !rst_n || !(cap_done || cap_drop) || in_capture);
  a_end_once :
  assert property (@(posedge clk) !rst_n || !(cap_done && cap_drop));
  a_start_after_end :
  assert property (@(posedge clk) !rst_n || !cap_start || !open_reg);

  // No start in the four cycles after a start, dropped or not, while cap_arm may still be high
  a_start_spacing :
  assert property (@(posedge clk) !rst_n || !cap_start || start_gap_reg == 3'd0);

  // Channel 1 complete once per capture, with a write, before the end, and channel 2 alone after
  a_half_inside :
  assert property (@(posedge clk) !rst_n || !cap_half || (in_capture && m_mem_req && !half_reg));
  a_half_alone :
  assert property (@(posedge clk) !rst_n || !cap_half || !(cap_done || cap_drop));
  a_done_after_half :
  assert property (@(posedge clk) !rst_n || !cap_done || half_reg);
  a_channel2_after_half :
  assert property (@(posedge clk) !rst_n || !half_reg || !m_mem_req || m_mem_addr[`XT_BANK_AW]);

  // Each word of the region written once, all of them by the done pulse, channel 1 by the half
  if (CHECK_WORDS) begin : g_words
    a_word_once :
    assert property (@(posedge clk) !rst_n || !in_capture || hits_now <= 2'd1);
    a_word_done :
    assert property (@(posedge clk) !rst_n || !cap_done || !tracked_in_region || hits_now == 2'd1);
    a_word_half :
    assert property (@(posedge clk) !rst_n || !cap_half || !tracked_in_region ||
                     track_addr[`XT_BANK_AW] || hits_now == 2'd1);
  end

endmodule

`ifndef FORMAL
bind xt_ingress xt_ingress_formal_sva u_formal_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_sample_tvalid(s_axis_sample_tvalid),
    .s_axis_sample_tready(s_axis_sample_tready),
    .cap_log2n           (cap_log2n),
    .cap_log2k           (cap_log2k),
    .cap_log2p           (cap_log2p),
    .cap_abort           (cap_abort),
    .cap_start           (cap_start),
    .cap_half            (cap_half),
    .cap_done            (cap_done),
    .cap_drop            (cap_drop),
    .m_mem_req           (m_mem_req),
    .m_mem_we            (m_mem_we),
    .m_mem_addr          (m_mem_addr),
    .track_free          ({`XT_MEM_AW{1'b0}})
);
`endif
