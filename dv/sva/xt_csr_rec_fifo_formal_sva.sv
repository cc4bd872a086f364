// Record FIFO order and integrity checker
module xt_csr_rec_fifo_formal_sva #(
    parameter int RECORDS = 8,
    parameter int BEATS   = 4,
    parameter int BEAT_W  = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_rec_valid,
    input logic                    s_rec_ready,
    input logic [BEATS*BEAT_W-1:0] s_rec_data,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic [      BEAT_W-1:0] m_axis_tdata,
    input logic                    m_axis_tlast,
    input logic                    pick_free
);

  localparam int COUNT_W = $clog2(RECORDS + 1);
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int REC_W = BEATS * BEAT_W;
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_HELD = 2'd1;
  localparam [1:0] T_DONE = 2'd2;

  // Choose the tracked record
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

  // Count records and beats
  logic push;
  logic pop_beat;
  logic pop_record;
  logic [COUNT_W-1:0] count_reg;
  logic [BEAT_IDX_W-1:0] beat_reg;

  assign push = rst_n && s_rec_valid && s_rec_ready;
  assign pop_beat = m_axis_tvalid && m_axis_tready;
  assign pop_record = pop_beat && m_axis_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= '0;
      beat_reg  <= '0;
    end else begin
      count_reg <= count_reg + COUNT_W'(push) - COUNT_W'(pop_record);
      if (pop_beat) beat_reg <= (beat_reg == BEAT_IDX_W'(BEATS - 1)) ? '0 : beat_reg + 1'b1;
    end
  end

  // Follow one record through the FIFO
  logic [1:0] track_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic [REC_W-1:0] tracked_reg;
  logic at_head;

  assign at_head = (track_reg == T_HELD) && (ahead_reg == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_reg <= T_IDLE;
      ahead_reg <= '0;
    end else if (track_reg == T_IDLE) begin
      if (push && pick) begin
        track_reg <= T_HELD;
        ahead_reg <= count_reg - COUNT_W'(pop_record);
      end
    end else if (track_reg == T_HELD && pop_record) begin
      if (ahead_reg == '0) track_reg <= T_DONE;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_reg == T_IDLE && push && pick) tracked_reg <= s_rec_data;
  end

  // Ready and valid follow the record count
  a_ready_count :
  assert property (@(posedge clk) !rst_n || s_rec_ready == (count_reg != COUNT_W'(RECORDS)));
  a_valid_count :
  assert property (@(posedge clk) !rst_n || m_axis_tvalid == (count_reg != '0));
  a_count_range :
  assert property (@(posedge clk) !rst_n || count_reg <= COUNT_W'(RECORDS));

  // Whole records with the last flag on the final beat
  a_no_gap :
  assert property (@(posedge clk) !rst_n || beat_reg == '0 || m_axis_tvalid);
  a_last_beat :
  assert property (@(posedge clk) !rst_n || m_axis_tlast == (m_axis_tvalid && beat_reg == BEAT_IDX_W'(BEATS - 1)));
  a_quiet_data :
  assert property (@(posedge clk) m_axis_tvalid || (m_axis_tdata == '0 && !m_axis_tlast));

  // Tracked record stays in the FIFO and leaves intact at its turn
  a_tracked_held :
  assert property (@(posedge clk) !rst_n || track_reg != T_HELD || ahead_reg < count_reg);
  a_tracked_data :
  assert property (@(posedge clk) !rst_n || !at_head || !m_axis_tvalid ||
                   m_axis_tdata == tracked_reg[beat_reg*BEAT_W+:BEAT_W]);

`ifdef FORMAL
  // Reach the tracked record at the head
  c_tracked_out :
  cover property (@(posedge clk) rst_n && at_head && pop_record && count_reg == COUNT_W'(RECORDS));
`endif

endmodule

`ifndef FORMAL
bind xt_csr_rec_fifo xt_csr_rec_fifo_formal_sva #(
    .RECORDS(RECORDS),
    .BEATS  (BEATS),
    .BEAT_W (BEAT_W)
) u_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_rec_valid  (s_rec_valid),
    .s_rec_ready  (s_rec_ready),
    .s_rec_data   (s_rec_data),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .pick_free    (1'b0)
);
`endif
