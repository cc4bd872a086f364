// Overlap-add and requantization of the cleaned time frames
`include "xt_defs.vh"

module xt_excise_pack (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                           start,
    input  wire        [ `XT_LANE_AW-1:0] start_base0,
    input  wire        [ `XT_LANE_AW-1:0] start_base1,
    input  wire        [ `XT_LANE_AW-1:0] start_base2,
    input  wire        [             1:0] start_phase,
    input  wire        [ `XT_LOG2N_W-1:0] start_log2n,
    input  wire        [`XT_FR_EXP_W-1:0] start_exp0,
    input  wire        [`XT_FR_EXP_W-1:0] start_exp1,
    input  wire        [`XT_FR_EXP_W-1:0] start_exp2,
    input  wire signed [             9:0] start_gain,
    output wire                           busy,

    output wire [             2:0] m_mem_req,
    output wire [3*`XT_MEM_AW-1:0] m_mem_addr,
    input  wire [3*`XT_WORD_W-1:0] s_mem_rdata,

    output wire                  m_cap_req,
    output wire                  m_cap_we,
    output wire [`XT_MEM_AW-1:0] m_cap_addr,
    output wire [`XT_WORD_W-1:0] m_cap_wdata,

    output wire done
);

  localparam BEAT_W = `XT_LOG2N_MAX + 1;
  localparam OFFSET_W = `XT_LOG2N_MAX;
  localparam EXP_W = 10;
  localparam ALIGN_W = 5;
  localparam SHIFT_W = 6;
  localparam PRE_W = 17;
  localparam SUM_W = 17;
  localparam QPRE_W = 21;
  localparam STAGES = 8;
  localparam SETUP_W = 3;
  localparam signed [PRE_W-1:0] PRE_ONE = 1;
  localparam signed [QPRE_W-1:0] QPRE_ONE = 1;
  localparam signed [EXP_W-1:0] ALIGN_MAX = 16;
  localparam signed [EXP_W-1:0] RIGHT_MAX = 18;
  localparam signed [EXP_W-1:0] LEFT_MAX = -3;
  localparam [`XT_LANE_AW-1:0] CHANNEL_STRIDE = 16'h1000;

  integer i;

  reg [`XT_LANE_AW-1:0] base_reg[0:2];
  reg [1:0] phase_reg;
  reg [`XT_LOG2N_W-1:0] log2n_reg;
  reg signed [EXP_W-1:0] exp_reg[0:2];
  reg signed [EXP_W-1:0] gain_reg;

  wire [BEAT_W-1:0] beats = {{(BEAT_W - 2) {1'b0}}, 2'b10} << log2n_reg;
  wire load;
  wire setup;
  wire [SETUP_W-1:0] setup_count;
  wire read;
  wire read_last;
  wire [BEAT_W-1:0] beat;
  wire block = |(beat & ({{(BEAT_W - 1) {1'b0}}, 1'b1} << log2n_reg));
  wire [OFFSET_W-1:0] offset = beat[OFFSET_W-1:0] & ~({OFFSET_W{1'b1}} << log2n_reg);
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

  wire unused_setup = ^{setup, setup_count};

  always @(posedge clk) begin
    if (load) begin
      base_reg[0] <= start_base0;
      base_reg[1] <= start_base1;
      base_reg[2] <= start_base2;
      phase_reg <= start_phase;
      log2n_reg <= start_log2n;
      exp_reg[0] <= {{(EXP_W - `XT_FR_EXP_W) {start_exp0[`XT_FR_EXP_W-1]}}, start_exp0};
      exp_reg[1] <= {{(EXP_W - `XT_FR_EXP_W) {start_exp1[`XT_FR_EXP_W-1]}}, start_exp1};
      exp_reg[2] <= {{(EXP_W - `XT_FR_EXP_W) {start_exp2[`XT_FR_EXP_W-1]}}, start_exp2};
      gain_reg <= start_gain;
    end
  end

  // Exponents of each block: the overlap pair and the single frame
  reg signed [EXP_W-1:0] pair_exp_reg[0:1];
  reg [ALIGN_W-1:0] align_a_reg[0:1];
  reg [ALIGN_W-1:0] align_b_reg[0:1];
  reg signed [SHIFT_W-1:0] pair_shift_reg[0:1];
  reg signed [SHIFT_W-1:0] solo_shift_reg[0:1];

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

  always @(posedge clk) begin
    pair_exp_reg[0] <= (exp_reg[0] > exp_reg[1]) ? exp_reg[0] : exp_reg[1];
    pair_exp_reg[1] <= (exp_reg[1] > exp_reg[2]) ? exp_reg[1] : exp_reg[2];
    align_a_reg[0] <= align_of(pair_exp_reg[0], exp_reg[0]);
    align_b_reg[0] <= align_of(pair_exp_reg[0], exp_reg[1]);
    align_a_reg[1] <= align_of(pair_exp_reg[1], exp_reg[1]);
    align_b_reg[1] <= align_of(pair_exp_reg[1], exp_reg[2]);
    pair_shift_reg[0] <= shift_of(gain_reg, pair_exp_reg[0]);
    pair_shift_reg[1] <= shift_of(gain_reg, pair_exp_reg[1]);
    solo_shift_reg[0] <= shift_of(gain_reg, exp_reg[0]);
    solo_shift_reg[1] <= shift_of(gain_reg, exp_reg[2]);
  end

  // Read the single frame and the overlap pair of one offset
  wire [`XT_LANE_AW-1:0] offset_wide = {{(`XT_LANE_AW - OFFSET_W) {1'b0}}, offset};
  wire [`XT_LANE_AW-1:0] solo_address = (block ? base_reg[2] : base_reg[0]) + offset_wide;
  wire [`XT_LANE_AW-1:0] pair_a_address = (block ? base_reg[1] : base_reg[0]) + offset_wide;
  wire [`XT_LANE_AW-1:0] pair_b_address = (block ? base_reg[2] : base_reg[1]) + offset_wide;

  assign m_mem_req = {read, read, read};
  assign m_mem_addr = read ? {1'b0, pair_b_address, 1'b1, pair_a_address, block, solo_address} :
      {3 * `XT_MEM_AW{1'b0}};

  // Carry the block and offset along the pipeline
  reg pipe_block_reg[0:STAGES-1];
  reg pipe_last_reg[0:STAGES-1];
  reg [OFFSET_W-1:0] pipe_offset_reg[0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n || flush) pipe_valid_reg <= {STAGES{1'b0}};
    else pipe_valid_reg <= {pipe_valid_reg[STAGES-2:0], read};
    pipe_block_reg[0]  <= block;
    pipe_last_reg[0]   <= read_last;
    pipe_offset_reg[0] <= offset;
    for (i = 1; i < STAGES; i = i + 1) begin
      pipe_block_reg[i]  <= pipe_block_reg[i-1];
      pipe_last_reg[i]   <= pipe_last_reg[i-1];
      pipe_offset_reg[i] <= pipe_offset_reg[i-1];
    end
  end

  // Register the returned words
  reg [`XT_WORD_W-1:0] solo_word_reg;
  reg [`XT_WORD_W-1:0] pair_a_word_reg;
  reg [`XT_WORD_W-1:0] pair_b_word_reg;

  always @(posedge clk) begin
    solo_word_reg   <= s_mem_rdata[0+:`XT_WORD_W];
    pair_a_word_reg <= s_mem_rdata[`XT_WORD_W+:`XT_WORD_W];
    pair_b_word_reg <= s_mem_rdata[2*`XT_WORD_W+:`XT_WORD_W];
  end

  // Align the pair to its larger exponent, keeping one fraction bit
  wire stage1_block = pipe_block_reg[3];
  wire [ALIGN_W-1:0] align_a = align_a_reg[stage1_block];
  wire [ALIGN_W-1:0] align_b = align_b_reg[stage1_block];
  reg signed [PRE_W-1:0] a_re_reg;
  reg signed [PRE_W-1:0] a_im_reg;
  reg signed [PRE_W-1:0] b_re_reg;
  reg signed [PRE_W-1:0] b_im_reg;
  reg signed [15:0] solo_re_reg;
  reg signed [15:0] solo_im_reg;

  always @(posedge clk) begin
    a_re_reg <= $signed({pair_a_word_reg[31:16], 1'b0}) >>> align_a;
    a_im_reg <= $signed({pair_a_word_reg[15:0], 1'b0}) >>> align_a;
    b_re_reg <= $signed({pair_b_word_reg[31:16], 1'b0}) >>> align_b;
    b_im_reg <= $signed({pair_b_word_reg[15:0], 1'b0}) >>> align_b;
    solo_re_reg <= $signed(solo_word_reg[31:16]);
    solo_im_reg <= $signed(solo_word_reg[15:0]);
  end

  // Round and add the pair
  wire signed [PRE_W-1:0] round_a_re = a_re_reg + PRE_ONE;
  wire signed [PRE_W-1:0] round_a_im = a_im_reg + PRE_ONE;
  wire signed [PRE_W-1:0] round_b_re = b_re_reg + PRE_ONE;
  wire signed [PRE_W-1:0] round_b_im = b_im_reg + PRE_ONE;
  reg signed  [SUM_W-1:0] pair_re_reg;
  reg signed  [SUM_W-1:0] pair_im_reg;
  reg signed  [SUM_W-1:0] single_re_reg;
  reg signed  [SUM_W-1:0] single_im_reg;

  always @(posedge clk) begin
    pair_re_reg   <= (round_a_re >>> 1) + (round_b_re >>> 1);
    pair_im_reg   <= (round_a_im >>> 1) + (round_b_im >>> 1);
    single_re_reg <= {solo_re_reg[15], solo_re_reg};
    single_im_reg <= {solo_im_reg[15], solo_im_reg};
  end

  // Scale by the activation gain
  wire stage3_block = pipe_block_reg[5];
  wire signed [SHIFT_W-1:0] pair_shift = pair_shift_reg[stage3_block];
  wire signed [SHIFT_W-1:0] solo_shift = solo_shift_reg[stage3_block];
  reg signed [QPRE_W-1:0] pair_qre_reg;
  reg signed [QPRE_W-1:0] pair_qim_reg;
  reg signed [QPRE_W-1:0] solo_qre_reg;
  reg signed [QPRE_W-1:0] solo_qim_reg;

  function automatic signed [QPRE_W-1:0] scale(input signed [SUM_W-1:0] value,
                                               input signed [SHIFT_W-1:0] shift);
    reg signed [QPRE_W-1:0] wide;
    begin
      wide = {{(QPRE_W - SUM_W - 1) {value[SUM_W-1]}}, value, 1'b0};
      if (shift[SHIFT_W-1]) scale = wide <<< (-shift);
      else scale = wide >>> shift;
    end
  endfunction

  always @(posedge clk) begin
    pair_qre_reg <= scale(pair_re_reg, pair_shift);
    pair_qim_reg <= scale(pair_im_reg, pair_shift);
    solo_qre_reg <= scale(single_re_reg, solo_shift);
    solo_qim_reg <= scale(single_im_reg, solo_shift);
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

  reg [7:0] pair_byte_reg;
  reg [7:0] solo_byte_reg;

  always @(posedge clk) begin
    pair_byte_reg <= {quantize(pair_qim_reg), quantize(pair_qre_reg)};
    solo_byte_reg <= {quantize(solo_qim_reg), quantize(solo_qre_reg)};
  end

  // Gather four samples a word in each lane
  wire byte_valid = pipe_valid_reg[7];
  wire byte_block = pipe_block_reg[7];
  wire byte_last = pipe_last_reg[7];
  wire [OFFSET_W-1:0] byte_offset = pipe_offset_reg[7];
  wire [7:0] lane0_byte = byte_block ? pair_byte_reg : solo_byte_reg;
  wire [7:0] lane1_byte = byte_block ? solo_byte_reg : pair_byte_reg;
  reg [23:0] lane0_low_reg;
  reg [23:0] lane1_low_reg;
  reg last0_reg;
  reg last1_reg;
  reg [`XT_WORD_W-1:0] word0_reg;
  reg [`XT_WORD_W-1:0] word1_reg;
  reg [`XT_LANE_AW-1:0] word_address_reg;
  wire word_end = byte_valid && byte_offset[1:0] == 2'd3;
  wire [`XT_LANE_AW-1:0] phase_offset = {14'd0, phase_reg} << (log2n_reg - 4'd2);
  wire [`XT_LANE_AW-1:0] word_offset = {
    {(`XT_LANE_AW - OFFSET_W + 2) {1'b0}}, byte_offset[OFFSET_W-1:2]
  };

  always @(posedge clk) begin
    if (byte_valid) begin
      case (byte_offset[1:0])
        2'd0: begin
          lane0_low_reg[7:0] <= lane0_byte;
          lane1_low_reg[7:0] <= lane1_byte;
        end
        2'd1: begin
          lane0_low_reg[15:8] <= lane0_byte;
          lane1_low_reg[15:8] <= lane1_byte;
        end
        2'd2: begin
          lane0_low_reg[23:16] <= lane0_byte;
          lane1_low_reg[23:16] <= lane1_byte;
        end
        default: begin
          word0_reg <= {lane0_byte, lane0_low_reg};
          word1_reg <= {lane1_byte, lane1_low_reg};
          word_address_reg <= (byte_block ? CHANNEL_STRIDE : 16'd0) + phase_offset + word_offset;
        end
      endcase
    end
  end

  // Write lane 0, then lane 1 in the next cycle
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
  assign m_cap_addr = write0_reg ? {1'b0, word_address_reg} :
      write1_reg ? {1'b1, word_address_reg} : {`XT_MEM_AW{1'b0}};
  assign m_cap_wdata = write0_reg ? word0_reg : write1_reg ? word1_reg : {`XT_WORD_W{1'b0}};
  assign done = done_reg;

endmodule
