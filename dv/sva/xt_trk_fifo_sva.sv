// Tracker sample FIFO checker
`include "xt_defs.vh"

module xt_trk_fifo_sva #(
    parameter LINK_W = `XT_LINK_W
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_smp_valid,
    input wire [15:0] s_smp_data,
    input wire [LINK_W-1:0] s_smp_link,
    input wire        s_smp_active,
    input wire        s_smp_first,
    input wire        s_smp_last,
    input wire [47:0] s_smp_time,
    input wire        m_valid,
    input wire        m_ready,
    input wire [15:0] m_data,
    input wire [LINK_W-1:0] m_link,
    input wire        m_first,
    input wire        m_last,
    input wire        m_marker,
    input wire [47:0] m_time,
    input wire        drop_pulse,
    input wire [ 6:0] count_reg,
    input wire        push
);

  localparam DEPTH = `XT_TRK_FIFO_DEPTH;
  localparam ENTRY_W = 48 + 3 + LINK_W + 16;

  // Rebuild the entries from the stream
  reg open_reg;
  reg [LINK_W-1:0] open_link_reg;
  reg restart_reg;
  reg [ENTRY_W-1:0] shadow_mem[0:DEPTH-1];
  reg [5:0] shadow_wr_reg;
  reg [5:0] shadow_rd_reg;
  reg [31:0] requested_reg;
  reg [31:0] popped_reg;
  reg [31:0] dropped_reg;
  wire beat = s_smp_valid && s_smp_active;
  wire marker = s_smp_valid && !s_smp_active && open_reg;
  wire request = beat || marker;
  wire full = (count_reg == DEPTH);
  wire pop = m_valid && m_ready;
  wire [ENTRY_W-1:0] expected_in = marker ?
      {s_smp_time, 3'b110, open_link_reg, 16'd0} :
      {s_smp_time, 1'b0, s_smp_last, s_smp_first || restart_reg, s_smp_link, s_smp_data};
  wire [ENTRY_W-1:0] head = {m_time, m_marker, m_last, m_first, m_link, m_data};

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      open_link_reg <= {LINK_W{1'b0}};
      restart_reg   <= 1'b0;
      shadow_wr_reg <= 6'd0;
      shadow_rd_reg <= 6'd0;
      requested_reg <= 32'd0;
      popped_reg    <= 32'd0;
      dropped_reg   <= 32'd0;
    end else begin
      if (s_smp_valid) begin
        open_reg      <= s_smp_active && !s_smp_last;
        open_link_reg <= s_smp_link;
      end
      if (request && full) restart_reg <= 1'b1;
      else if (request && beat) restart_reg <= 1'b0;
      if (request && !full) begin
        shadow_mem[shadow_wr_reg] <= expected_in;
        shadow_wr_reg <= (shadow_wr_reg == 6'(DEPTH - 1)) ? 6'd0 : shadow_wr_reg + 6'd1;
      end
      if (pop) shadow_rd_reg <= (shadow_rd_reg == 6'(DEPTH - 1)) ? 6'd0 : shadow_rd_reg + 6'd1;
      if (request) requested_reg <= requested_reg + 32'd1;
      if (pop) popped_reg <= popped_reg + 32'd1;
      if (drop_pulse) dropped_reg <= dropped_reg + 32'd1;
    end
  end

  // Hold the head until it is taken
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      head
  ));

  // Push only with room, drop only when full
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_push_request :
  assert property (@(posedge clk) disable iff (!rst_n) push == (request && !full));

  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_pulse |-> $past(request && full));

  a_drop_every :
  assert property (@(posedge clk) disable iff (!rst_n) request && full |=> drop_pulse);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (count_reg != 7'd0));

  // Lose and duplicate nothing: in = out + dropped + held
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      requested_reg == popped_reg + dropped_reg + {31'd0, drop_pulse} + {25'd0, count_reg});

  // Deliver the entries in order and unchanged
  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> head == shadow_mem[shadow_rd_reg]);

endmodule
