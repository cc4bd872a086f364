// Tracker sample FIFO
`include "xt_defs.vh"

module xt_trk_fifo #(
    parameter DEPTH  = `XT_TRK_FIFO_DEPTH,
    parameter LINK_W = `XT_LINK_W
) (
    input wire clk,
    input wire rst_n,

    input wire              s_smp_valid,
    input wire [      15:0] s_smp_data,
    input wire [LINK_W-1:0] s_smp_link,
    input wire              s_smp_active,
    input wire              s_smp_first,
    input wire              s_smp_last,
    input wire [      47:0] s_smp_time,

    output wire              m_valid,
    input  wire              m_ready,
    output wire [      15:0] m_data,
    output wire [LINK_W-1:0] m_link,
    output wire              m_first,
    output wire              m_last,
    output wire              m_marker,
    output wire [      47:0] m_time,

    output wire drop_pulse
);

  // Keep the flop array within the 4,096 bits that may stay out of the RAM wrapper
  localparam PTR_W = $clog2(DEPTH);
  localparam [PTR_W-1:0] PTR_LAST = DEPTH - 1;
  localparam COUNT_W = PTR_W + 1;
  localparam DATA_W = 16;
  localparam TIME_W = 48;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;

  // Entry fields
  localparam ENTRY_W = TIME_W + 3 + LINK_W + DATA_W;
  localparam DATA_LSB = 0;
  localparam LINK_LSB = DATA_LSB + DATA_W;
  localparam FIRST_BIT = LINK_LSB + LINK_W;
  localparam LAST_BIT = FIRST_BIT + 1;
  localparam MARKER_BIT = LAST_BIT + 1;
  localparam TIME_LSB = MARKER_BIT + 1;

  reg [ENTRY_W-1:0] entry_mem[0:DEPTH-1];

  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg full_reg;
  reg empty_reg;
  reg open_reg;
  reg [LINK_W-1:0] open_link_reg;
  reg restart_reg;
  reg drop_reg;

  // Classify the incoming beat
  wire beat_in = s_smp_valid && s_smp_active;
  wire marker_in = s_smp_valid && !s_smp_active && open_reg;
  wire push_request = beat_in || marker_in;
  wire push = push_request && !full_reg;
  wire drop = push_request && full_reg;
  wire pop = !empty_reg && m_ready;

  // Build the entry
  wire entry_first = beat_in && (s_smp_first || restart_reg);
  wire entry_last = marker_in || s_smp_last;
  wire [DATA_W-1:0] entry_data = marker_in ? {DATA_W{1'b0}} : s_smp_data;
  wire [LINK_W-1:0] entry_link = marker_in ? open_link_reg : s_smp_link;
  wire [ENTRY_W-1:0] entry_in = {
    s_smp_time, marker_in, entry_last, entry_first, entry_link, entry_data
  };

  // Write the entry
  always @(posedge clk) begin
    if (push) entry_mem[write_ptr_reg] <= entry_in;
  end

  // Track the occupancy
  always @(*) begin
    count_next = count_reg;
    if (push && !pop) count_next = count_reg + 1'b1;
    if (!push && pop) count_next = count_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      full_reg      <= 1'b0;
      empty_reg     <= 1'b1;
    end else begin
      if (push) write_ptr_reg <= (write_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      if (pop) read_ptr_reg <= (read_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      count_reg <= count_next;
      full_reg  <= (count_next == COUNT_FULL);
      empty_reg <= (count_next == {COUNT_W{1'b0}});
    end
  end

  // Follow the slot of the stream for the end marker
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      open_link_reg <= {LINK_W{1'b0}};
    end else if (s_smp_valid) begin
      open_reg      <= s_smp_active && !s_smp_last;
      open_link_reg <= s_smp_link;
    end
  end

  // Mark the next beat that enters after a drop as a slot start.
  // A marker does not clear the request because it carries no sample.
  always @(posedge clk) begin
    if (!rst_n) begin
      restart_reg <= 1'b0;
      drop_reg    <= 1'b0;
    end else begin
      if (drop) restart_reg <= 1'b1;
      else if (push && beat_in) restart_reg <= 1'b0;
      drop_reg <= drop;
    end
  end

  // Read the head
  // Select the entry by constant indexes, so the read stays within the array
  // at any DEPTH. A pointer past PTR_LAST, which never occurs, reads zero.
  reg [ENTRY_W-1:0] head;
  integer entry;
  always @(*) begin
    head = {ENTRY_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (read_ptr_reg == entry[PTR_W-1:0]) head = entry_mem[entry];
    end
  end

  assign m_valid    = !empty_reg;
  assign m_data     = head[LINK_LSB-1:DATA_LSB];
  assign m_link     = head[FIRST_BIT-1:LINK_LSB];
  assign m_first    = head[FIRST_BIT];
  assign m_last     = head[LAST_BIT];
  assign m_marker   = head[MARKER_BIT];
  assign m_time     = head[ENTRY_W-1:TIME_LSB];
  assign drop_pulse = drop_reg;

endmodule
