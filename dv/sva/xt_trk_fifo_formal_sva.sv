// Tracker sample FIFO order and drop checker
module xt_trk_fifo_formal_sva #(
    parameter int DEPTH  = 64,
    parameter int LINK_W = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_smp_valid,
    input logic [15:0] s_smp_data,
    input logic [LINK_W-1:0] s_smp_link,
    input logic        s_smp_active,
    input logic        s_smp_first,
    input logic        s_smp_last,
    input logic [47:0] s_smp_time,
    input logic        m_valid,
    input logic        m_ready,
    input logic [15:0] m_data,
    input logic [LINK_W-1:0] m_link,
    input logic        m_first,
    input logic        m_last,
    input logic        m_marker,
    input logic [47:0] m_time,
    input logic        drop_pulse,
    input logic        pick_free
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int ENTRY_W = 48 + 3 + LINK_W + 16;
  localparam int FIRST_BIT = 16 + LINK_W;
  localparam int LAST_BIT = FIRST_BIT + 1;
  localparam int MARKER_BIT = FIRST_BIT + 2;
  localparam int TIME_LSB = FIRST_BIT + 3;
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_HELD = 2'd1;
  localparam [1:0] T_DONE = 2'd2;

  // Choose the tracked entry
  logic pick;
`ifdef FORMAL
  assign pick = pick_free;
`else
  logic [15:0] lfsr_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) lfsr_reg <= 16'hACE1;
    else lfsr_reg <= {lfsr_reg[14:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]};
  end
  assign pick = lfsr_reg[0] & lfsr_reg[3];
`endif

  // Classify the stream beat
  logic open_reg;
  logic [LINK_W-1:0] open_link_reg;
  logic lost_reg;
  logic beat;
  logic marker;
  logic request;
  logic full;
  logic push;
  logic drop;
  logic pop;
  logic [COUNT_W-1:0] count_reg;

  assign beat = s_smp_valid && s_smp_active;
  assign marker = s_smp_valid && !s_smp_active && open_reg;
  assign request = rst_n && (beat || marker);
  assign full = (count_reg == COUNT_W'(DEPTH));
  assign push = request && !full;
  assign drop = request && full;
  assign pop = m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      open_link_reg <= '0;
      lost_reg      <= 1'b0;
      count_reg     <= '0;
    end else begin
      if (s_smp_valid) begin
        open_reg      <= s_smp_active && !s_smp_last;
        open_link_reg <= s_smp_link;
      end
      if (drop) lost_reg <= 1'b1;
      else if (push && beat) lost_reg <= 1'b0;
      count_reg <= count_reg + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Build the entry the FIFO must hold
  logic [ENTRY_W-1:0] entry_in;
  logic [ENTRY_W-1:0] head;

  assign entry_in = marker ?
      {s_smp_time, 3'b110, open_link_reg, 16'd0} :
      {s_smp_time, 1'b0, s_smp_last, s_smp_first || lost_reg, s_smp_link, s_smp_data};
  assign head = {m_time, m_marker, m_last, m_first, m_link, m_data};

  // Remember the drops and the stalled head
  logic dropped_reg;
  logic stall_reg;
  logic [ENTRY_W-1:0] head_reg;

  always_ff @(posedge clk) begin
    dropped_reg <= drop;
    stall_reg   <= rst_n && m_valid && !m_ready;
    head_reg    <= head;
  end

  // Follow one entry through the FIFO
  logic [1:0] track_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic [ENTRY_W-1:0] tracked_reg;
  logic at_head;

  assign at_head = (track_reg == T_HELD) && (ahead_reg == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_reg <= T_IDLE;
      ahead_reg <= '0;
    end else if (track_reg == T_IDLE) begin
      if (push && pick) begin
        track_reg <= T_HELD;
        ahead_reg <= count_reg - COUNT_W'(pop);
      end
    end else if (track_reg == T_HELD && pop) begin
      if (ahead_reg == '0) track_reg <= T_DONE;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_reg == T_IDLE && push && pick) tracked_reg <= entry_in;
  end

  // Output only what is held, and hold it until taken
  a_count_range :
  assert property (@(posedge clk) !rst_n || count_reg <= COUNT_W'(DEPTH));
  a_valid_count :
  assert property (@(posedge clk) !rst_n || m_valid == (count_reg != '0));
  a_head_hold :
  assert property (@(posedge clk) !rst_n || !stall_reg || (m_valid && head == head_reg));

  // Drop exactly the beats and markers that find the FIFO full
  a_drop_full :
  assert property (@(posedge clk) !rst_n || drop_pulse == dropped_reg);

  // Tracked entry stays held and leaves unchanged at its turn
  a_tracked_held :
  assert property (@(posedge clk) !rst_n || track_reg != T_HELD || ahead_reg < count_reg);
  a_tracked_data :
  assert property (@(posedge clk) !rst_n || !at_head || !m_valid ||
                   {m_time, m_last, m_link, m_data} ==
                   {tracked_reg[ENTRY_W-1:TIME_LSB], tracked_reg[LAST_BIT], tracked_reg[FIRST_BIT-1:0]});
  a_tracked_first :
  assert property (@(posedge clk) !rst_n || !at_head || !m_valid || m_first == tracked_reg[FIRST_BIT]);
  a_tracked_marker :
  assert property (@(posedge clk) !rst_n || !at_head || !m_valid || m_marker == tracked_reg[MARKER_BIT]);

`ifdef FORMAL
  // Reach a drop, a marker and the tracked entry out of a full FIFO
  c_drop :
  cover property (@(posedge clk) rst_n && drop_pulse);
  c_tracked_marker :
  cover property (@(posedge clk) rst_n && at_head && pop && m_marker);
  c_tracked_out :
  cover property (@(posedge clk) rst_n && at_head && pop && full);
`endif

endmodule

`ifndef FORMAL
bind xt_trk_fifo xt_trk_fifo_formal_sva #(
    .DEPTH (DEPTH),
    .LINK_W(LINK_W)
) u_formal_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_smp_valid (s_smp_valid),
    .s_smp_data  (s_smp_data),
    .s_smp_link  (s_smp_link),
    .s_smp_active(s_smp_active),
    .s_smp_first (s_smp_first),
    .s_smp_last  (s_smp_last),
    .s_smp_time  (s_smp_time),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_data      (m_data),
    .m_link      (m_link),
    .m_first     (m_first),
    .m_last      (m_last),
    .m_marker    (m_marker),
    .m_time      (m_time),
    .drop_pulse  (drop_pulse),
    .pick_free   (1'b0)
);
`endif
