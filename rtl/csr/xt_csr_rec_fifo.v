// Whole-record FIFO
module xt_csr_rec_fifo #(
    parameter RECORDS = 8,
    parameter BEATS = 4,
    parameter BEAT_W = 64,
    parameter PTR_W = (RECORDS > 1) ? $clog2(RECORDS) : 1,
    parameter BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1,
    parameter COUNT_W = $clog2(RECORDS + 1)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_rec_valid,
    output wire                    s_rec_ready,
    input  wire [BEATS*BEAT_W-1:0] s_rec_data,
    output wire                    m_axis_tvalid,
    input  wire                    m_axis_tready,
    output wire [      BEAT_W-1:0] m_axis_tdata,
    output wire                    m_axis_tlast
);

  localparam REC_W = BEATS * BEAT_W;
  localparam integer LAST_SLOT_INT = RECORDS - 1;
  localparam integer LAST_BEAT_INT = BEATS - 1;
  localparam integer FULL_INT = RECORDS;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_INT[PTR_W-1:0];
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_IDX_W-1:0];
  localparam [COUNT_W-1:0] FULL = FULL_INT[COUNT_W-1:0];

  reg [REC_W-1:0] slot_reg[0:RECORDS-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_next;
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg [BEAT_IDX_W-1:0] beat_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  wire push;
  wire pop_beat;
  wire pop_record;
  wire [REC_W-1:0] head;

  // A record counts as held until the cycle after its last beat leaves
  assign s_rec_ready = (count_reg != FULL);
  assign push = s_rec_valid && s_rec_ready;
  assign pop_beat = m_axis_tvalid && m_axis_tready;
  assign pop_record = pop_beat && (beat_reg == LAST_BEAT);

  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    beat_next   = beat_reg;
    count_next  = count_reg;

    // Advance the write slot
    if (push) wr_ptr_next = (wr_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;

    // Advance the beat and read slot
    if (pop_beat) beat_next = pop_record ? {BEAT_IDX_W{1'b0}} : beat_reg + 1'b1;
    if (pop_record) rd_ptr_next = (rd_ptr_reg == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;

    // Count whole records
    if (push && !pop_record) count_next = count_reg + 1'b1;
    else if (!push && pop_record) count_next = count_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      beat_reg   <= {BEAT_IDX_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      beat_reg   <= beat_next;
      count_reg  <= count_next;
    end
  end

  // Store whole records
  always @(posedge clk) begin
    if (push) slot_reg[wr_ptr_reg] <= s_rec_data;
  end

  // Stream the head record
  assign head = slot_reg[rd_ptr_reg];
  assign m_axis_tvalid = rst_n && (count_reg != {COUNT_W{1'b0}});
  assign m_axis_tdata = m_axis_tvalid ? head[beat_reg*BEAT_W+:BEAT_W] : {BEAT_W{1'b0}};
  assign m_axis_tlast = m_axis_tvalid && (beat_reg == LAST_BEAT);

endmodule
