// Capture index, packing and memory write
`include "xt_defs.vh"

module xt_ingress_capture (
    input  wire                   clk,
    input  wire                   rst_n,
    // Beat after the input register
    input  wire                   beat_valid,
    input  wire                   beat_first,
    input  wire                   beat_active,
    input  wire [ `XT_LINK_W-1:0] beat_link,
    input  wire                   beat_last,
    // Capture command, sampled with the beat
    input  wire                   cap_arm,
    input  wire [ `XT_LINK_W-1:0] cap_link,
    input  wire [`XT_LOG2N_W-1:0] cap_log2n,
    input  wire [`XT_LOG2K_W-1:0] cap_log2k,
    input  wire [`XT_LOG2P_W-1:0] cap_log2p,
    input  wire                   cap_abort,
    // Requantized beat, two cycles later
    input  wire [            7:0] quant_sample,
    input  wire [ `XT_TIME_W-1:0] quant_time,
    // Capture status
    output reg                    cap_start,
    output reg  [ `XT_TIME_W-1:0] cap_time,
    output reg                    cap_half,
    output reg                    cap_done,
    output reg                    cap_drop,
    // Memory write channel
    output reg                    m_mem_req,
    output wire                   m_mem_we,
    output reg  [ `XT_MEM_AW-1:0] m_mem_addr,
    output reg  [ `XT_WORD_W-1:0] m_mem_wdata
);

  localparam POS_W = `XT_LOG2N_MAX;
  localparam BLOCK_W = 3;
  localparam ROW_W = 2;
  localparam PHASES = 4;
  localparam OFFSET_W = `XT_LANE_AW;
  localparam [`XT_LANE_AW-1:0] CAPTURE_BASE = `XT_CAPTURE_BASE;
  localparam GUARD_W = 3;
  localparam [GUARD_W-1:0] START_GUARD = 3'd4;

  // Capture state
  reg                   run_reg;
  reg [    GUARD_W-1:0] guard_reg;
  reg [ `XT_LINK_W-1:0] link_reg;
  reg [`XT_LOG2N_W-1:0] log2n_reg;
  reg [`XT_LOG2K_W-1:0] log2k_reg;
  reg [`XT_LOG2P_W-1:0] log2p_reg;
  reg [            1:0] phase_reg;
  reg [      POS_W-1:0] pos_reg;
  reg [    BLOCK_W-1:0] block_reg;
  reg                   chan_reg;

  reg                   start;
  reg                   in_capture;
  reg                   slot_over;
  reg [`XT_LOG2N_W-1:0] log2n_now;
  reg [`XT_LOG2K_W-1:0] log2k_now;
  reg [`XT_LOG2P_W-1:0] log2p_now;
  reg [            1:0] phase_now;
  reg [      POS_W-1:0] pos_now;
  reg [    BLOCK_W-1:0] block_now;
  reg                   chan_now;
  reg [            1:0] phase_mask;
  reg [      POS_W-1:0] pos_mask;
  reg [    BLOCK_W-1:0] block_final;
  reg                   phase_wrap;
  reg                   pos_wrap;
  reg                   block_wrap;
  reg                   stretch_end;
  reg                   half_sample;
  reg                   last_sample;
  reg                   drop;
  reg                   run_next;
  reg [    GUARD_W-1:0] guard_next;
  reg [            1:0] phase_next;
  reg [      POS_W-1:0] pos_next;
  reg [    BLOCK_W-1:0] block_next;
  reg                   chan_next;

  always @(*) begin
    // Decide start, membership and slot end
    start = beat_valid && beat_first && cap_arm && (beat_link == cap_link) && !run_reg &&
        (guard_reg == {GUARD_W{1'b0}}) && !cap_abort;
    in_capture = start || (beat_valid && run_reg && beat_active && !beat_first &&
                           (beat_link == link_reg));
    slot_over = beat_valid && run_reg && !in_capture;

    // Select the index of this beat
    log2n_now = start ? cap_log2n : log2n_reg;
    log2k_now = start ? cap_log2k : log2k_reg;
    log2p_now = start ? cap_log2p : log2p_reg;
    phase_now = start ? 2'd0 : phase_reg;
    pos_now = start ? {POS_W{1'b0}} : pos_reg;
    block_now = start ? {BLOCK_W{1'b0}} : block_reg;
    chan_now = start ? 1'b0 : chan_reg;

    // Find the wrap points of phase, position in the block and block
    phase_mask = ~(2'b11 << log2k_now);
    pos_mask = ~({POS_W{1'b1}} << log2n_now);
    block_final = {{(BLOCK_W - 1) {1'b0}}, 1'b1} << log2p_now;
    phase_wrap = (phase_now == phase_mask);
    pos_wrap = (pos_now == pos_mask);
    block_wrap = (block_now == block_final);
    stretch_end = phase_wrap && pos_wrap;
    half_sample = stretch_end && block_wrap && !chan_now;
    last_sample = stretch_end && block_wrap && chan_now;
    drop = (in_capture && beat_last && !last_sample) || slot_over;

    // Advance the index
    phase_next = phase_wrap ? 2'd0 : phase_now + 2'd1;
    pos_next = !phase_wrap ? pos_now : (pos_wrap ? {POS_W{1'b0}} : pos_now + 1'b1);
    block_next = !stretch_end ? block_now : (block_wrap ? {BLOCK_W{1'b0}} : block_now + 1'b1);
    chan_next = chan_now || (stretch_end && block_wrap);

    // Keep running until the slot or the capture ends
    if (cap_abort) run_next = 1'b0;
    else if (in_capture) run_next = !beat_last && !last_sample;
    else run_next = run_reg && !slot_over;

    // Refuse starts in the four cycles after a start. The sequencer lowers
    // cap_arm in the cycle after cap_start, which reaches this stage five cycles
    // after the start beat, so a capture dropped sooner must not let the next
    // slot of the link start a second one.
    if (start) guard_next = START_GUARD;
    else if (guard_reg != {GUARD_W{1'b0}}) guard_next = guard_reg - 1'b1;
    else guard_next = guard_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      guard_reg <= {GUARD_W{1'b0}};
    end else begin
      run_reg   <= run_next;
      guard_reg <= guard_next;
    end
  end

  always @(posedge clk) begin
    if (in_capture) begin
      phase_reg <= phase_next;
      pos_reg   <= pos_next;
      block_reg <= block_next;
      chan_reg  <= chan_next;
    end
    if (start) begin
      link_reg  <= cap_link;
      log2n_reg <= cap_log2n;
      log2k_reg <= cap_log2k;
      log2p_reg <= cap_log2p;
    end
  end

  // Index stage
  reg               s2_capture_reg;
  reg               s2_start_reg;
  reg               s2_drop_reg;
  reg               s2_half_reg;
  reg               s2_done_reg;
  reg [        1:0] s2_phase_reg;
  reg [  POS_W-1:0] s2_pos_reg;
  reg [BLOCK_W-1:0] s2_block_reg;
  reg               s2_chan_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_capture_reg <= 1'b0;
      s2_start_reg   <= 1'b0;
      s2_drop_reg    <= 1'b0;
      s2_half_reg    <= 1'b0;
      s2_done_reg    <= 1'b0;
    end else begin
      s2_capture_reg <= in_capture && !cap_abort;
      s2_start_reg   <= start;
      s2_drop_reg    <= drop && !cap_abort;
      s2_half_reg    <= in_capture && half_sample && !drop && !cap_abort;
      s2_done_reg    <= in_capture && last_sample && !cap_abort;
    end
  end

  always @(posedge clk) begin
    s2_phase_reg <= phase_now;
    s2_pos_reg   <= pos_now;
    s2_block_reg <= block_now;
    s2_chan_reg  <= chan_now;
  end

  // Form the word address, blocks alternating between the lanes
  wire [ROW_W-1:0] row_block = (s2_block_reg[BLOCK_W-1:1] << log2k_reg) | s2_phase_reg;
  wire [OFFSET_W-1:0] chan_base = {{(OFFSET_W - 1) {1'b0}}, s2_chan_reg} << `XT_BANK_AW;
  wire [OFFSET_W-1:0] row_base = {{(OFFSET_W - ROW_W) {1'b0}}, row_block} << (log2n_reg - 4'd2);
  wire [OFFSET_W-1:0] block_base = chan_base | row_base;
  wire [OFFSET_W-1:0] word_offset = block_base |
      {{(OFFSET_W - POS_W + 2) {1'b0}}, s2_pos_reg[POS_W-1:2]};
  wire lane = s2_block_reg[0];

  // Address stage
  reg s3_capture_reg;
  reg s3_start_reg;
  reg s3_drop_reg;
  reg s3_half_reg;
  reg s3_done_reg;
  reg [1:0] s3_phase_reg;
  reg [1:0] s3_byte_reg;
  reg [`XT_MEM_AW-1:0] s3_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_capture_reg <= 1'b0;
      s3_start_reg   <= 1'b0;
      s3_drop_reg    <= 1'b0;
      s3_half_reg    <= 1'b0;
      s3_done_reg    <= 1'b0;
    end else begin
      s3_capture_reg <= s2_capture_reg && !cap_abort;
      s3_start_reg   <= s2_start_reg && !cap_abort;
      s3_drop_reg    <= s2_drop_reg && !cap_abort;
      s3_half_reg    <= s2_half_reg && !cap_abort;
      s3_done_reg    <= s2_done_reg && !cap_abort;
    end
  end

  always @(posedge clk) begin
    s3_phase_reg <= s2_phase_reg;
    s3_byte_reg  <= s2_pos_reg[1:0];
    s3_addr_reg  <= {lane, CAPTURE_BASE + word_offset};
  end

  // Pack four samples per phase
  reg [23:0] pack_reg[0:PHASES-1];
  wire word_full = s3_capture_reg && (s3_byte_reg == 2'd3);

  always @(posedge clk) begin
    if (s3_capture_reg && !word_full) begin
      case (s3_byte_reg)
        2'd0: pack_reg[s3_phase_reg][7:0] <= quant_sample;
        2'd1: pack_reg[s3_phase_reg][15:8] <= quant_sample;
        default: pack_reg[s3_phase_reg][23:16] <= quant_sample;
      endcase
    end
  end

  // Write and status stage
  always @(posedge clk) begin
    if (!rst_n) begin
      m_mem_req   <= 1'b0;
      m_mem_addr  <= {`XT_MEM_AW{1'b0}};
      m_mem_wdata <= {`XT_WORD_W{1'b0}};
      cap_start   <= 1'b0;
      cap_time    <= {`XT_TIME_W{1'b0}};
      cap_half    <= 1'b0;
      cap_done    <= 1'b0;
      cap_drop    <= 1'b0;
    end else begin
      m_mem_req <= word_full && !cap_abort;
      m_mem_addr <= (word_full && !cap_abort) ? s3_addr_reg : {`XT_MEM_AW{1'b0}};
      m_mem_wdata <= (word_full && !cap_abort) ? {quant_sample, pack_reg[s3_phase_reg]} :
          {`XT_WORD_W{1'b0}};
      cap_start <= s3_start_reg && !cap_abort;
      if (s3_start_reg && !cap_abort) cap_time <= quant_time;
      cap_half <= s3_half_reg && !cap_abort;
      cap_done <= s3_done_reg && !cap_abort;
      cap_drop <= s3_drop_reg && !cap_abort;
    end
  end

  assign m_mem_we = m_mem_req;

endmodule
