// Overlap-add and requantization of the cleaned time frames
`include "xt_defs.vh"

module xt_excise_pack #(
    parameter PHASE_FRAMES = 9
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                                        start,
    input  wire        [              `XT_LANE_AW-1:0] start_base,
    input  wire        [                          1:0] start_phase,
    input  wire        [              `XT_LOG2N_W-1:0] start_log2n,
    input  wire        [              `XT_LOG2K_W-1:0] start_log2k,
    input  wire        [              `XT_LOG2P_W-1:0] start_log2p,
    input  wire        [PHASE_FRAMES*`XT_FR_EXP_W-1:0] start_exp,
    input  wire signed [                          9:0] start_gain,
    output wire                                        busy,

    output wire [             3:0] m_mem_req,
    output wire [4*`XT_MEM_AW-1:0] m_mem_addr,
    input  wire [4*`XT_WORD_W-1:0] s_mem_rdata,

    output wire                  m_cap_req,
    output wire                  m_cap_we,
    output wire [`XT_MEM_AW-1:0] m_cap_addr,
    output wire [`XT_WORD_W-1:0] m_cap_wdata,

    output wire done
);

  localparam BEAT_W = `XT_LOG2N_MAX + 1;
  localparam OFFSET_W = `XT_LOG2N_MAX;
  localparam GROUP_W = 3;
  localparam EXP_W = 10;
  localparam ALIGN_W = 5;
  localparam SHIFT_W = 6;
  localparam PRE_W = 17;
  localparam SUM_W = 17;
  localparam QPRE_W = 21;
  localparam STAGES = 8;
  localparam SETUP_W = 3;
  localparam LANE_AW = `XT_LANE_AW;
  localparam WORD_W = `XT_WORD_W;
  localparam signed [PRE_W-1:0] PRE_ONE = 1;
  localparam signed [QPRE_W-1:0] QPRE_ONE = 1;
  localparam signed [EXP_W-1:0] ALIGN_MAX = 16;
  localparam signed [EXP_W-1:0] RIGHT_MAX = 18;
  localparam signed [EXP_W-1:0] LEFT_MAX = -3;

  integer i;

  reg [LANE_AW-1:0] start_base_reg;
  reg [1:0] phase_reg;
  reg [`XT_LOG2N_W-1:0] log2n_reg;
  reg [`XT_LOG2K_W-1:0] log2k_reg;
  reg [`XT_LOG2P_W-1:0] log2p_reg;
  reg signed [EXP_W-1:0] exp_reg[0:PHASE_FRAMES-1];
  reg signed [EXP_W-1:0] gain_reg;

  // Blocks of N positions are taken two at a time, so a pass has P + 1 groups of N beats
  wire [GROUP_W-1:0] last_group = {{(GROUP_W - 1) {1'b0}}, 1'b1} << log2p_reg;
  wire [BEAT_W-1:0] beats = {{(BEAT_W - GROUP_W) {1'b0}}, last_group + 1'b1} << log2n_reg;
  wire load;
  wire setup;
  wire [SETUP_W-1:0] setup_count;
  wire read;
  wire read_last;
  wire [BEAT_W-1:0] beat;
  reg [STAGES-1:0] pipe_valid_reg;
  reg write0_reg;
  reg write1_reg;
  reg done_reg;
  wire drained = pipe_valid_reg == {STAGES{1'b0}} && !write0_reg && !write1_reg && !done_reg;

  // Sequence the pass
  xt_excise_pass #(
      .BEAT_W (BEAT_W),
      .SETUP_W(SETUP_W)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .beats(beats),
      .drained(drained),
      .busy(busy),
      .load(load),
      .setup(setup),
      .setup_count(setup_count),
      .read(read),
      .read_last(read_last),
      .beat(beat)
  );

  wire unused_setup = ^{setup, setup_count, beat};

  always @(posedge clk) begin
    if (load) begin
      start_base_reg <= start_base;
      phase_reg <= start_phase;
      log2n_reg <= start_log2n;
      log2k_reg <= start_log2k;
      log2p_reg <= start_log2p;
      for (i = 0; i < PHASE_FRAMES; i = i + 1) begin
        exp_reg[i] <= {
          {(EXP_W - `XT_FR_EXP_W) {start_exp[i*`XT_FR_EXP_W+`XT_FR_EXP_W-1]}},
          start_exp[i*`XT_FR_EXP_W+:`XT_FR_EXP_W]
        };
      end
      gain_reg <= start_gain;
    end
  end

  // Walk the offsets of each group and the buffers of frames 2j - 1, 2j and 2j + 1
  reg  [OFFSET_W-1:0] offset_reg;
  reg  [ GROUP_W-1:0] group_reg;
  reg  [ LANE_AW-1:0] before_base_reg;
  reg  [ LANE_AW-1:0] even_base_reg;
  reg  [ LANE_AW-1:0] odd_base_reg;
  wire [OFFSET_W-1:0] offset_end = ~({OFFSET_W{1'b1}} << log2n_reg);
  wire [ LANE_AW-1:0] stride = (log2n_reg == 4'd13) ? 16'h2000 : 16'h1000;

  always @(posedge clk) begin
    if (load) begin
      offset_reg <= {OFFSET_W{1'b0}};
      group_reg  <= {GROUP_W{1'b0}};
    end else if (setup) begin
      before_base_reg <= {LANE_AW{1'b0}};
      even_base_reg   <= start_base_reg;
      odd_base_reg    <= start_base_reg + stride;
    end else if (read && offset_reg == offset_end) begin
      offset_reg <= {OFFSET_W{1'b0}};
      group_reg <= group_reg + 1'b1;
      before_base_reg <= odd_base_reg;
      even_base_reg <= odd_base_reg + stride;
      odd_base_reg <= odd_base_reg + {stride[LANE_AW-2:0], 1'b0};
    end else if (read) begin
      offset_reg <= offset_reg + 1'b1;
    end
  end

  // Read the four halves of one offset: lane 0 of the capture pair takes frame 2j - 1 (high) and
  // frame 2j (low), lane 1 takes frame 2j (high) and frame 2j + 1 (low). The first group has no
  // frame 2j - 1 and the last no frame 2j + 1, so the edge groups read three words, and a middle
  // group takes the spectrum reader's lane 0 channel for its fourth.
  wire first_group = group_reg == {GROUP_W{1'b0}};
  wire middle_group = !first_group && group_reg != last_group;
  wire [LANE_AW-1:0] offset_wide = {{(LANE_AW - OFFSET_W) {1'b0}}, offset_reg};
  wire [LANE_AW-1:0] before_high = before_base_reg + offset_wide;
  wire [LANE_AW-1:0] even_word = even_base_reg + offset_wide;
  wire [LANE_AW-1:0] odd_low = odd_base_reg + offset_wide;
  wire [`XT_MEM_AW-1:0] shared_address = first_group ? {1'b0, odd_low} : {1'b1, before_high};

  assign m_mem_req = {read, read, read, read && middle_group};
  assign m_mem_addr = {
    read ? shared_address : {`XT_MEM_AW{1'b0}},
    read ? {1'b0, even_word} : {`XT_MEM_AW{1'b0}},
    read ? {1'b1, even_word} : {`XT_MEM_AW{1'b0}},
    (read && middle_group) ? {1'b0, odd_low} : {`XT_MEM_AW{1'b0}}
  };

  // Carry the group and offset along the pipeline
  reg [GROUP_W-1:0] pipe_group_reg[0:STAGES-1];
  reg pipe_last_reg[0:STAGES-1];
  reg [OFFSET_W-1:0] pipe_offset_reg[0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n || flush) pipe_valid_reg <= {STAGES{1'b0}};
    else pipe_valid_reg <= {pipe_valid_reg[STAGES-2:0], read};
    pipe_group_reg[0]  <= group_reg;
    pipe_last_reg[0]   <= read_last;
    pipe_offset_reg[0] <= offset_reg;
    for (i = 1; i < STAGES; i = i + 1) begin
      pipe_group_reg[i]  <= pipe_group_reg[i-1];
      pipe_last_reg[i]   <= pipe_last_reg[i-1];
      pipe_offset_reg[i] <= pipe_offset_reg[i-1];
    end
  end

  // Exponents of the group's frames
  function automatic signed [EXP_W-1:0] frame_exp(input [GROUP_W:0] frame);
    integer f;
    begin
      frame_exp = {EXP_W{1'b0}};
      for (f = 0; f < PHASE_FRAMES; f = f + 1) if (frame == f[GROUP_W:0]) frame_exp = exp_reg[f];
    end
  endfunction

  function automatic [ALIGN_W-1:0] align_of(input signed [EXP_W-1:0] top,
                                            input signed [EXP_W-1:0] own);
    reg signed [EXP_W-1:0] gap;
    begin
      gap = top - own;
      align_of = (gap > ALIGN_MAX) ? ALIGN_MAX[ALIGN_W-1:0] : gap[ALIGN_W-1:0];
    end
  endfunction

  function automatic [SHIFT_W-1:0] shift_of(input signed [EXP_W-1:0] gain,
                                            input signed [EXP_W-1:0] top);
    reg signed [EXP_W-1:0] gap;
    begin
      gap = gain - top;
      if (gap > RIGHT_MAX) shift_of = RIGHT_MAX[SHIFT_W-1:0];
      else if (gap < LEFT_MAX) shift_of = LEFT_MAX[SHIFT_W-1:0];
      else shift_of = gap[SHIFT_W-1:0];
    end
  endfunction

  // Pick the exponents, then the larger of each pair, then the alignments and scale shifts
  wire [GROUP_W:0] select_even = {pipe_group_reg[0], 1'b0};
  reg select_solo0_reg;
  reg select_solo1_reg;
  reg signed [EXP_W-1:0] select_a0_reg;
  reg signed [EXP_W-1:0] select_b0_reg;
  reg signed [EXP_W-1:0] select_a1_reg;
  reg signed [EXP_W-1:0] select_b1_reg;
  reg top_solo0_reg;
  reg top_solo1_reg;
  reg signed [EXP_W-1:0] top0_reg;
  reg signed [EXP_W-1:0] top1_reg;
  reg signed [EXP_W-1:0] top_a0_reg;
  reg signed [EXP_W-1:0] top_b0_reg;
  reg signed [EXP_W-1:0] top_a1_reg;
  reg signed [EXP_W-1:0] top_b1_reg;
  reg use_a0_reg;
  reg use_b1_reg;
  reg [ALIGN_W-1:0] align_a0_reg;
  reg [ALIGN_W-1:0] align_b0_reg;
  reg [ALIGN_W-1:0] align_a1_reg;
  reg [ALIGN_W-1:0] align_b1_reg;
  reg signed [SHIFT_W-1:0] shift0_reg[0:2];
  reg signed [SHIFT_W-1:0] shift1_reg[0:2];

  always @(posedge clk) begin
    select_solo0_reg <= pipe_group_reg[0] == {GROUP_W{1'b0}};
    select_solo1_reg <= pipe_group_reg[0] == last_group;
    select_b0_reg <= frame_exp(select_even);
    select_a1_reg <= frame_exp(select_even);
    // Give a single frame its own exponent twice, so that it is never aligned to an
    // exponent record that this activation has not written
    if (pipe_group_reg[0] == {GROUP_W{1'b0}}) select_a0_reg <= frame_exp(select_even);
    else select_a0_reg <= frame_exp(select_even - 1'b1);
    if (pipe_group_reg[0] == last_group) select_b1_reg <= frame_exp(select_even);
    else select_b1_reg <= frame_exp(select_even + 1'b1);

    top_solo0_reg <= select_solo0_reg;
    top_solo1_reg <= select_solo1_reg;
    top0_reg <= (select_solo0_reg || select_b0_reg > select_a0_reg) ? select_b0_reg : select_a0_reg;
    top1_reg <= (select_solo1_reg || select_a1_reg > select_b1_reg) ? select_a1_reg : select_b1_reg;
    top_a0_reg <= select_a0_reg;
    top_b0_reg <= select_b0_reg;
    top_a1_reg <= select_a1_reg;
    top_b1_reg <= select_b1_reg;

    use_a0_reg <= !top_solo0_reg;
    use_b1_reg <= !top_solo1_reg;
    align_a0_reg <= align_of(top0_reg, top_a0_reg);
    align_b0_reg <= align_of(top0_reg, top_b0_reg);
    align_a1_reg <= align_of(top1_reg, top_a1_reg);
    align_b1_reg <= align_of(top1_reg, top_b1_reg);
    shift0_reg[0] <= shift_of(gain_reg, top0_reg);
    shift1_reg[0] <= shift_of(gain_reg, top1_reg);
    for (i = 1; i < 3; i = i + 1) begin
      shift0_reg[i] <= shift0_reg[i-1];
      shift1_reg[i] <= shift1_reg[i-1];
    end
  end

  // Register the returned words, the fourth from its channel of the group
  reg [WORD_W-1:0] a0_word_reg;
  reg [WORD_W-1:0] b0_word_reg;
  reg [WORD_W-1:0] a1_word_reg;
  reg [WORD_W-1:0] b1_word_reg;
  wire return_first = pipe_group_reg[2] == {GROUP_W{1'b0}};
  wire [WORD_W-1:0] shared_word = s_mem_rdata[3*WORD_W+:WORD_W];

  always @(posedge clk) begin
    a0_word_reg <= shared_word;
    b0_word_reg <= s_mem_rdata[2*WORD_W+:WORD_W];
    a1_word_reg <= s_mem_rdata[WORD_W+:WORD_W];
    b1_word_reg <= return_first ? shared_word : s_mem_rdata[0+:WORD_W];
  end

  // Align each pair to its larger exponent, keeping one fraction bit; a single frame adds zero
  wire [WORD_W-1:0] a0_word = use_a0_reg ? a0_word_reg : {WORD_W{1'b0}};
  wire [WORD_W-1:0] b1_word = use_b1_reg ? b1_word_reg : {WORD_W{1'b0}};
  reg signed [PRE_W-1:0] a0_re_reg;
  reg signed [PRE_W-1:0] a0_im_reg;
  reg signed [PRE_W-1:0] b0_re_reg;
  reg signed [PRE_W-1:0] b0_im_reg;
  reg signed [PRE_W-1:0] a1_re_reg;
  reg signed [PRE_W-1:0] a1_im_reg;
  reg signed [PRE_W-1:0] b1_re_reg;
  reg signed [PRE_W-1:0] b1_im_reg;

  always @(posedge clk) begin
    a0_re_reg <= $signed({a0_word[31:16], 1'b0}) >>> align_a0_reg;
    a0_im_reg <= $signed({a0_word[15:0], 1'b0}) >>> align_a0_reg;
    b0_re_reg <= $signed({b0_word_reg[31:16], 1'b0}) >>> align_b0_reg;
    b0_im_reg <= $signed({b0_word_reg[15:0], 1'b0}) >>> align_b0_reg;
    a1_re_reg <= $signed({a1_word_reg[31:16], 1'b0}) >>> align_a1_reg;
    a1_im_reg <= $signed({a1_word_reg[15:0], 1'b0}) >>> align_a1_reg;
    b1_re_reg <= $signed({b1_word[31:16], 1'b0}) >>> align_b1_reg;
    b1_im_reg <= $signed({b1_word[15:0], 1'b0}) >>> align_b1_reg;
  end

  // Round and add each pair
  function automatic signed [SUM_W-1:0] pair_sum(input signed [PRE_W-1:0] a,
                                                 input signed [PRE_W-1:0] b);
    reg signed [PRE_W-1:0] round_a;
    reg signed [PRE_W-1:0] round_b;
    begin
      round_a  = a + PRE_ONE;
      round_b  = b + PRE_ONE;
      pair_sum = (round_a >>> 1) + (round_b >>> 1);
    end
  endfunction

  reg signed [SUM_W-1:0] sum0_re_reg;
  reg signed [SUM_W-1:0] sum0_im_reg;
  reg signed [SUM_W-1:0] sum1_re_reg;
  reg signed [SUM_W-1:0] sum1_im_reg;

  always @(posedge clk) begin
    sum0_re_reg <= pair_sum(a0_re_reg, b0_re_reg);
    sum0_im_reg <= pair_sum(a0_im_reg, b0_im_reg);
    sum1_re_reg <= pair_sum(a1_re_reg, b1_re_reg);
    sum1_im_reg <= pair_sum(a1_im_reg, b1_im_reg);
  end

  // Scale by the activation gain
  function automatic signed [QPRE_W-1:0] scale(input signed [SUM_W-1:0] value,
                                               input signed [SHIFT_W-1:0] shift);
    reg signed [QPRE_W-1:0] wide;
    begin
      wide = {{(QPRE_W - SUM_W - 1) {value[SUM_W-1]}}, value, 1'b0};
      if (shift[SHIFT_W-1]) scale = wide <<< (-shift);
      else scale = wide >>> shift;
    end
  endfunction

  reg signed [QPRE_W-1:0] q0_re_reg;
  reg signed [QPRE_W-1:0] q0_im_reg;
  reg signed [QPRE_W-1:0] q1_re_reg;
  reg signed [QPRE_W-1:0] q1_im_reg;

  always @(posedge clk) begin
    q0_re_reg <= scale(sum0_re_reg, shift0_reg[2]);
    q0_im_reg <= scale(sum0_im_reg, shift0_reg[2]);
    q1_re_reg <= scale(sum1_re_reg, shift1_reg[2]);
    q1_im_reg <= scale(sum1_im_reg, shift1_reg[2]);
  end

  // Round and saturate to the symmetric 4-bit range
  function automatic [3:0] quantize(input signed [QPRE_W-1:0] value);
    reg signed [QPRE_W-1:0] rounded;
    begin
      rounded = (value + QPRE_ONE) >>> 1;
      if (rounded > 7) quantize = 4'd7;
      else if (rounded < -7) quantize = 4'b1001;
      else quantize = rounded[3:0];
    end
  endfunction

  reg [7:0] byte0_reg;
  reg [7:0] byte1_reg;

  always @(posedge clk) begin
    byte0_reg <= {quantize(q0_im_reg), quantize(q0_re_reg)};
    byte1_reg <= {quantize(q1_im_reg), quantize(q1_re_reg)};
  end

  // Place blocks 2j and 2j + 1 of the phase: channel, block of the channel, lane and word base
  wire [GROUP_W:0] place_even = {pipe_group_reg[5], 1'b0};
  wire [GROUP_W:0] place_odd = {pipe_group_reg[5], 1'b1};
  wire [GROUP_W:0] channel_blocks = {1'b0, last_group} + 1'b1;
  reg place_chan0_reg;
  reg place_chan1_reg;
  reg [GROUP_W:0] place_block0_reg;
  reg [GROUP_W:0] place_block1_reg;
  reg [LANE_AW-1:0] block0_base_reg;
  reg [LANE_AW-1:0] block1_base_reg;
  reg block0_lane_reg;
  reg block1_lane_reg;
  wire [3:0] pair_shift = {2'd0, log2k_reg} + log2n_reg - 4'd2;
  wire [LANE_AW-1:0] phase_offset = {14'd0, phase_reg} << (log2n_reg - 4'd2);

  function automatic [LANE_AW-1:0] block_base(input channel, input [GROUP_W-1:0] block_pair,
                                              input [3:0] shift, input [LANE_AW-1:0] phase_word);
    reg [LANE_AW-1:0] pair;
    begin
      pair = {{(LANE_AW - GROUP_W) {1'b0}}, block_pair} << shift;
      block_base = ({{(LANE_AW - 1) {1'b0}}, channel} << `XT_BANK_AW) + pair + phase_word;
    end
  endfunction

  always @(posedge clk) begin
    place_chan0_reg <= place_even >= channel_blocks;
    place_chan1_reg <= place_odd >= channel_blocks;
    place_block0_reg <= (place_even >= channel_blocks) ? place_even - channel_blocks : place_even;
    place_block1_reg <= (place_odd >= channel_blocks) ? place_odd - channel_blocks : place_odd;
    block0_base_reg <= block_base(
        place_chan0_reg, place_block0_reg[GROUP_W:1], pair_shift, phase_offset
    );
    block1_base_reg <= block_base(
        place_chan1_reg, place_block1_reg[GROUP_W:1], pair_shift, phase_offset
    );
    block0_lane_reg <= place_block0_reg[0];
    block1_lane_reg <= place_block1_reg[0];
  end

  // Gather four samples a word for each block
  wire byte_valid = pipe_valid_reg[7];
  wire byte_last = pipe_last_reg[7];
  wire [OFFSET_W-1:0] byte_offset = pipe_offset_reg[7];
  reg [23:0] low0_reg;
  reg [23:0] low1_reg;
  reg last0_reg;
  reg last1_reg;
  reg [WORD_W-1:0] word0_reg;
  reg [WORD_W-1:0] word1_reg;
  reg [`XT_MEM_AW-1:0] address0_reg;
  reg [`XT_MEM_AW-1:0] address1_reg;
  wire word_end = byte_valid && byte_offset[1:0] == 2'd3;
  wire [LANE_AW-1:0] word_offset = {{(LANE_AW - OFFSET_W + 2) {1'b0}}, byte_offset[OFFSET_W-1:2]};

  always @(posedge clk) begin
    if (byte_valid) begin
      case (byte_offset[1:0])
        2'd0: begin
          low0_reg[7:0] <= byte0_reg;
          low1_reg[7:0] <= byte1_reg;
        end
        2'd1: begin
          low0_reg[15:8] <= byte0_reg;
          low1_reg[15:8] <= byte1_reg;
        end
        2'd2: begin
          low0_reg[23:16] <= byte0_reg;
          low1_reg[23:16] <= byte1_reg;
        end
        default: begin
          word0_reg <= {byte0_reg, low0_reg};
          word1_reg <= {byte1_reg, low1_reg};
          address0_reg <= {block0_lane_reg, block0_base_reg + word_offset};
          address1_reg <= {block1_lane_reg, block1_base_reg + word_offset};
        end
      endcase
    end
  end

  // Write block 2j, then block 2j + 1 in the next cycle
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write0_reg <= 1'b0;
      write1_reg <= 1'b0;
      last0_reg  <= 1'b0;
      last1_reg  <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      write0_reg <= word_end;
      write1_reg <= write0_reg;
      last0_reg  <= word_end && byte_last;
      last1_reg  <= last0_reg;
      done_reg   <= write1_reg && last1_reg;
    end
  end

  assign m_cap_req = write0_reg || write1_reg;
  assign m_cap_we = write0_reg || write1_reg;
  assign m_cap_addr = write0_reg ? address0_reg : write1_reg ? address1_reg : {`XT_MEM_AW{1'b0}};
  assign m_cap_wdata = write0_reg ? word0_reg : write1_reg ? word1_reg : {WORD_W{1'b0}};
  assign done = done_reg;

endmodule
