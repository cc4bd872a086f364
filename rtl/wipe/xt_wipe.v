// Carrier wipe-off
`include "xt_defs.vh"

module xt_wipe (
    input wire clk,
    input wire rst_n,

    input  wire                   s_prep_valid,
    output wire                   s_prep_ready,
    input  wire [ `XT_DESC_W-1:0] s_prep_desc,
    input  wire [`XT_LOG2P_W-1:0] cfg_log2p,
    output wire                   prep_done,
    input  wire                   go,
    input  wire                   flush,

    output wire                     m_fr_valid,
    output wire                     m_fr_first,
    output wire                     m_fr_last,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [   `XT_DESC_W-1:0] m_fr_desc,
    output wire [ `XT_FR_EXP_W-1:0] m_fr_exp,

    output wire [             1:0] m_mem_req,
    output wire [2*`XT_MEM_AW-1:0] m_mem_addr,
    input  wire [2*`XT_WORD_W-1:0] s_mem_rdata,

    input  wire                     s_vcmd_valid,
    output wire                     s_vcmd_ready,
    input  wire [             31:0] s_vcmd_fcw,
    input  wire [  `XT_LOG2N_W-1:0] s_vcmd_log2n,
    input  wire [  `XT_LOG2K_W-1:0] s_vcmd_log2k,
    input  wire [  `XT_LOG2P_W-1:0] s_vcmd_log2p,
    output wire                     m_vs_valid,
    output wire                     m_vs_first,
    output wire                     m_vs_last,
    output wire [`XT_FR_DATA_W-1:0] m_vs_data0,
    output wire [`XT_FR_DATA_W-1:0] m_vs_data1,
    output wire [             15:0] m_vs_index
);

  localparam PHASE_W = 32;
  localparam BEAT_W = `XT_LOG2N_MAX;
  localparam LANE_AW = `XT_LANE_AW;
  localparam WORD_W = `XT_WORD_W;
  localparam GO_DELAY = 5;
  localparam VSTART_W = 8;
  localparam VCOUNT_W = 15;
  localparam ROT_STAGES = 4;
  localparam BLOCK_W = 3;
  localparam SPAN_W = 4;
  localparam ROW_W = 2;
  localparam FRAME_W = `XT_EXC_FRAME_W;
  localparam [`XT_FR_EXP_W-1:0] FRAME_EXP = -8'sd11;

  // Preparation steps
  localparam [2:0] PREP_IDLE = 3'd0;
  localparam [2:0] PREP_SHIFT = 3'd1;
  localparam [2:0] PREP_PHASE = 3'd2;
  localparam [2:0] PREP_START0 = 3'd3;
  localparam [2:0] PREP_START1 = 3'd4;
  localparam [2:0] PREP_DONE = 3'd5;

  integer n;

  // ---------------------------------------------------------------------------
  // Holding register and preparation
  reg hold_valid_reg;
  reg [`XT_DESC_W-1:0] hold_desc_reg;
  reg [`XT_LOG2P_W-1:0] hold_log2p_reg;
  reg [2:0] prep_step_reg;
  reg [PHASE_W-1:0] part_a_reg;
  reg [PHASE_W-1:0] part_b_reg;
  reg [PHASE_W-1:0] part_c_reg;
  reg [PHASE_W-1:0] part_d_reg;
  reg carry_d_reg;
  reg [PHASE_W-1:0] half_reg;
  reg [PHASE_W-1:0] step_reg;
  reg [PHASE_W-1:0] start0_reg;
  reg [PHASE_W-1:0] start1_reg;
  reg first_chan_reg;
  reg second_chan_reg;
  reg [BLOCK_W-1:0] first_block_reg;
  reg [BLOCK_W-1:0] second_block_reg;
  reg [LANE_AW-1:0] base0_reg;
  reg [LANE_AW-1:0] base1_reg;

  wire verify_busy;
  wire search_busy;
  wire go_accept = go && prep_done;

  assign s_prep_ready = !hold_valid_reg;
  assign prep_done = hold_valid_reg && (prep_step_reg == PREP_DONE) && !verify_busy;

  wire [PHASE_W-1:0] hold_fcw = hold_desc_reg[`XT_DESC_FCW];
  wire [`XT_LOG2N_W-1:0] hold_log2n = hold_desc_reg[`XT_DESC_LOG2N];
  wire [`XT_LOG2K_W-1:0] hold_log2k = hold_desc_reg[`XT_DESC_LOG2K];
  wire [1:0] hold_phase = hold_desc_reg[`XT_DESC_PHASE];
  wire hold_chan = hold_desc_reg[`XT_DESC_CHAN];
  wire [1:0] hold_window = hold_desc_reg[`XT_DESC_WINDOW];
  wire [FRAME_W-1:0] hold_frame = hold_desc_reg[`XT_DESC_FRAME];
  wire hold_excise = (hold_desc_reg[`XT_DESC_KIND] == `XT_KIND_E);
  wire [4:0] shift_half = {1'b0, hold_log2n} + {3'b0, hold_log2k};
  wire [PHASE_W-1:0] hold_half = hold_fcw << shift_half;

  // Number the 2P+2 blocks of a phase across both channels, P+1 to a channel
  wire [SPAN_W-1:0] hold_span = ({{(SPAN_W - 1) {1'b0}}, 1'b1} << hold_log2p_reg) + 1'b1;
  wire [SPAN_W-1:0] hold_first = hold_excise ? hold_frame :
      (({SPAN_W{hold_chan}} & hold_span) + {{(SPAN_W - 2) {1'b0}}, hold_window});
  wire [SPAN_W-1:0] hold_second = hold_first + 1'b1;
  wire hold_first_chan = (hold_first >= hold_span);
  wire hold_second_chan = (hold_second >= hold_span);
  wire [BLOCK_W-1:0] hold_first_block = hold_first_chan ?
      hold_first[BLOCK_W-1:0] - hold_span[BLOCK_W-1:0] : hold_first[BLOCK_W-1:0];
  wire [BLOCK_W-1:0] hold_second_block = hold_second_chan ?
      hold_second[BLOCK_W-1:0] - hold_span[BLOCK_W-1:0] : hold_second[BLOCK_W-1:0];

  // Write the first block times fcw*N*K as a major term plus or minus a minor one
  reg [3:0] major_sel;
  reg [1:0] minor_sel;
  reg minor_negate;

  always @(*) begin
    major_sel = 4'b0000;
    minor_sel = 2'b00;
    minor_negate = 1'b0;
    case (hold_first)
      4'd1: major_sel = 4'b0001;
      4'd2: major_sel = 4'b0010;
      4'd3: begin
        major_sel = 4'b0100;
        minor_sel = 2'b01;
        minor_negate = 1'b1;
      end
      4'd4: major_sel = 4'b0100;
      4'd5: begin
        major_sel = 4'b0100;
        minor_sel = 2'b01;
      end
      4'd6: begin
        major_sel = 4'b1000;
        minor_sel = 2'b10;
        minor_negate = 1'b1;
      end
      4'd7: begin
        major_sel = 4'b1000;
        minor_sel = 2'b01;
        minor_negate = 1'b1;
      end
      4'd8: major_sel = 4'b1000;
      default: ;
    endcase
  end

  wire [PHASE_W-1:0] major_term = ({PHASE_W{major_sel[0]}} & hold_half) |
      ({PHASE_W{major_sel[1]}} & (hold_half << 1)) | ({PHASE_W{major_sel[2]}} & (hold_half << 2)) |
      ({PHASE_W{major_sel[3]}} & (hold_half << 3));
  wire [PHASE_W-1:0] minor_term = ({PHASE_W{minor_sel[0]}} & hold_half) |
      ({PHASE_W{minor_sel[1]}} & (hold_half << 1));

  // Place a block by channel and block pair, the blocks of a pair sharing a word in both lanes
  function automatic [LANE_AW-1:0] block_word;
    input chan;
    input [BLOCK_W-2:0] pair;
    input [1:0] phase;
    input [`XT_LOG2N_W-1:0] log2n;
    input [`XT_LOG2K_W-1:0] log2k;
    reg [ROW_W-1:0] row;
    begin
      row = (pair << log2k) | phase;
      block_word = ({{(LANE_AW - 1) {1'b0}}, chan} << `XT_BANK_AW) |
          ({{(LANE_AW - ROW_W) {1'b0}}, row} << (log2n - 4'd2));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_valid_reg <= 1'b0;
      prep_step_reg  <= PREP_IDLE;
    end else if (s_prep_valid && s_prep_ready) begin
      hold_valid_reg <= 1'b1;
      prep_step_reg  <= PREP_SHIFT;
    end else if (go_accept) begin
      hold_valid_reg <= 1'b0;
      prep_step_reg  <= PREP_IDLE;
    end else if (hold_valid_reg && prep_step_reg != PREP_DONE) begin
      prep_step_reg <= prep_step_reg + 3'd1;
    end
  end

  // Build the start phases by shift and add
  always @(posedge clk) begin
    if (s_prep_valid && s_prep_ready) begin
      hold_desc_reg  <= s_prep_desc;
      hold_log2p_reg <= cfg_log2p;
    end
    case (prep_step_reg)
      PREP_SHIFT: begin
        part_a_reg <= hold_phase[0] ? hold_fcw : {PHASE_W{1'b0}};
        part_b_reg <= hold_phase[1] ? (hold_fcw << 1) : {PHASE_W{1'b0}};
        part_c_reg <= major_term;
        part_d_reg <= minor_term ^ {PHASE_W{minor_negate}};
        carry_d_reg <= minor_negate;
        half_reg <= hold_half;
        step_reg <= hold_fcw << hold_log2k;
        first_chan_reg <= hold_first_chan;
        second_chan_reg <= hold_second_chan;
        first_block_reg <= hold_first_block;
        second_block_reg <= hold_second_block;
      end
      PREP_PHASE: begin
        part_a_reg <= part_a_reg + part_b_reg;
        part_c_reg <= part_c_reg + part_d_reg + {{(PHASE_W - 1) {1'b0}}, carry_d_reg};
        base0_reg <= block_word(
            first_chan_reg, first_block_reg[BLOCK_W-1:1], hold_phase, hold_log2n, hold_log2k
        );
        base1_reg <= block_word(
            second_chan_reg, second_block_reg[BLOCK_W-1:1], hold_phase, hold_log2n, hold_log2k
        );
      end
      PREP_START0: start0_reg <= part_a_reg + part_c_reg;
      PREP_START1: start1_reg <= start0_reg + half_reg;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Launch at go
  reg [`XT_DESC_W-1:0] launch_desc_reg;
  reg [PHASE_W-1:0] launch_start0_reg;
  reg [PHASE_W-1:0] launch_start1_reg;
  reg [PHASE_W-1:0] launch_step_reg;
  reg [LANE_AW-1:0] launch_base0_reg;
  reg [LANE_AW-1:0] launch_base1_reg;
  reg launch_lane0_reg;
  reg launch_lane1_reg;
  reg [GO_DELAY-1:0] go_delay_reg;

  always @(posedge clk) begin
    if (go_accept) begin
      launch_desc_reg   <= hold_desc_reg;
      launch_start0_reg <= start0_reg;
      launch_start1_reg <= start1_reg;
      launch_step_reg   <= step_reg;
      launch_base0_reg  <= base0_reg;
      launch_base1_reg  <= base1_reg;
      launch_lane0_reg  <= first_block_reg[0];
      launch_lane1_reg  <= second_block_reg[0];
    end
  end

  // Delay the start so that the first beat leaves exactly at the go latency
  always @(posedge clk) begin
    if (!rst_n || flush) go_delay_reg <= {GO_DELAY{1'b0}};
    else go_delay_reg <= {go_delay_reg[GO_DELAY-2:0], go_accept};
  end

  wire search_start = go_delay_reg[GO_DELAY-1];
  wire [`XT_LOG2N_W-1:0] launch_log2n = launch_desc_reg[`XT_DESC_LOG2N];

  // ---------------------------------------------------------------------------
  // Search beat counter
  wire count_valid;
  wire count_first;
  wire count_last;
  wire [BEAT_W-1:0] count_beat;
  reg [LANE_AW-1:0] count_offset_reg;

  xt_beat_count #(
      .BEAT_W(BEAT_W)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(search_start),
      .log2n(launch_log2n),
      .valid(count_valid),
      .first(count_first),
      .last (count_last),
      .beat (count_beat)
  );

  // Keep the blocks of the frame being read, the next go can come before its last read
  reg [LANE_AW-1:0] count_base0_reg;
  reg [LANE_AW-1:0] count_base1_reg;
  reg count_lane0_reg;
  reg count_lane1_reg;

  always @(posedge clk) begin
    if (search_start) count_offset_reg <= {LANE_AW{1'b0}};
    else if (count_beat[1:0] == 2'd3) count_offset_reg <= count_offset_reg + 1'b1;
    if (search_start) begin
      count_base0_reg <= launch_base0_reg;
      count_base1_reg <= launch_base1_reg;
      count_lane0_reg <= launch_lane0_reg;
      count_lane1_reg <= launch_lane1_reg;
    end
  end

  assign search_busy = (|go_delay_reg) || count_valid;

  // ---------------------------------------------------------------------------
  // Verify command and read plan
  reg vplan_valid_reg;
  reg [2:0] vplan_slot_reg;
  reg vplan_half_reg;
  reg vplan_chan_reg;
  reg [BLOCK_W-1:0] vplan_block_reg;
  reg [LANE_AW-1:0] vplan_offset_reg;
  reg [LANE_AW-1:0] vplan_offset_end_reg;
  reg [2:0] vplan_slot_end_reg;
  reg [`XT_LOG2N_W-1:0] vcfg_log2n_reg;
  reg [`XT_LOG2K_W-1:0] vcfg_log2k_reg;
  reg [`XT_LOG2P_W-1:0] vcfg_log2p_reg;
  reg [PHASE_W-1:0] vcfg_fcw_reg;
  reg [VSTART_W-1:0] vstart_reg;
  reg vsel_valid_reg;
  reg vsel_first_reg;
  reg vsel_half_reg;
  reg [2:0] vsel_slot_reg;
  reg [VCOUNT_W-1:0] vsel_count_reg;
  reg [VCOUNT_W-1:0] vsel_end_reg;

  wire vcmd_accept = s_vcmd_valid && s_vcmd_ready;
  wire vplan_group_end = (vplan_slot_reg == vplan_slot_end_reg);
  wire vplan_row_end = (vplan_offset_reg == vplan_offset_end_reg);
  wire [BLOCK_W-1:0] vplan_block_final = {{(BLOCK_W - 1) {1'b0}}, 1'b1} << vcfg_log2p_reg;
  wire vplan_block_end = (vplan_block_reg == vplan_block_final);
  wire vplan_last = vplan_group_end && vplan_chan_reg && vplan_block_end && vplan_row_end;
  wire vplan_lane = vplan_block_reg[0];
  wire [1:0] vplan_phase = vplan_slot_reg[1:0];
  wire vplan_read = vplan_valid_reg && (vplan_slot_reg < ({2'b0, 1'b1} << vcfg_log2k_reg));
  wire vsel_last = (vsel_count_reg == vsel_end_reg);
  wire [SPAN_W-1:0] vcfg_span = ({{(SPAN_W - 1) {1'b0}}, 1'b1} << vcfg_log2p_reg) + 1'b1;
  wire [2:0] vstart_tap = (3'd1 << vcfg_log2k_reg) + 3'd3;
  wire vsel_start = vstart_reg[vstart_tap];

  assign verify_busy  = vplan_valid_reg || vsel_valid_reg || (|vstart_reg);
  assign s_vcmd_ready = !verify_busy && !search_busy && !go;

  always @(posedge clk) begin
    if (vcmd_accept) begin
      vcfg_log2n_reg <= s_vcmd_log2n;
      vcfg_log2k_reg <= s_vcmd_log2k;
      vcfg_log2p_reg <= s_vcmd_log2p;
      vcfg_fcw_reg   <= s_vcmd_fcw;
    end
  end

  // Step through groups of 4K samples, K reads per group, then blocks, then channels
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      vplan_valid_reg <= 1'b0;
    end else if (vcmd_accept) begin
      vplan_valid_reg <= 1'b1;
    end else if (vplan_valid_reg && vplan_last) begin
      vplan_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (vcmd_accept) begin
      vplan_slot_reg <= 3'd0;
      vplan_half_reg <= 1'b0;
      vplan_chan_reg <= 1'b0;
      vplan_block_reg <= {BLOCK_W{1'b0}};
      vplan_offset_reg <= {LANE_AW{1'b0}};
      vplan_offset_end_reg <= ({{(LANE_AW - 1) {1'b0}}, 1'b1} << (s_vcmd_log2n - 4'd2)) - 1'b1;
      vplan_slot_end_reg <= ({2'b0, 1'b1} << (s_vcmd_log2k + 2'd1)) - 3'd1;
    end else if (vplan_valid_reg) begin
      vplan_slot_reg <= vplan_slot_reg + 3'd1;
      if (vplan_group_end) begin
        vplan_slot_reg   <= 3'd0;
        vplan_half_reg   <= !vplan_half_reg;
        vplan_offset_reg <= vplan_offset_reg + 1'b1;
        if (vplan_row_end) begin
          vplan_offset_reg <= {LANE_AW{1'b0}};
          vplan_block_reg  <= vplan_block_end ? {BLOCK_W{1'b0}} : vplan_block_reg + 1'b1;
          if (vplan_block_end) vplan_chan_reg <= 1'b1;
        end
      end
    end
  end

  wire [LANE_AW-1:0] vplan_addr = block_word(
      vplan_chan_reg, vplan_block_reg[BLOCK_W-1:1], vplan_phase, vcfg_log2n_reg, vcfg_log2k_reg
  ) | vplan_offset_reg;

  // Release the select stage once the group's words are in
  always @(posedge clk) begin
    if (!rst_n || flush) vstart_reg <= {VSTART_W{1'b0}};
    else vstart_reg <= {vstart_reg[VSTART_W-2:0], vcmd_accept};
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      vsel_valid_reg <= 1'b0;
      vsel_first_reg <= 1'b0;
    end else if (vsel_start) begin
      vsel_valid_reg <= 1'b1;
      vsel_first_reg <= 1'b1;
    end else begin
      vsel_valid_reg <= vsel_valid_reg && !vsel_last;
      vsel_first_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (vsel_start) begin
      vsel_slot_reg <= 3'd0;
      vsel_half_reg <= 1'b0;
      vsel_count_reg <= {VCOUNT_W{1'b0}};
      vsel_end_reg <= ({{(VCOUNT_W - SPAN_W) {1'b0}}, vcfg_span} <<
                       ({1'b0, vcfg_log2n_reg} + {3'b0, vcfg_log2k_reg})) - 1'b1;
    end else begin
      vsel_count_reg <= vsel_count_reg + 1'b1;
      vsel_slot_reg  <= vsel_slot_reg + 3'd1;
      if (vsel_slot_reg == vplan_slot_end_reg) begin
        vsel_slot_reg <= 3'd0;
        vsel_half_reg <= !vsel_half_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory requests
  reg [1:0] mem_req_reg;
  reg [LANE_AW-1:0] mem_word0_reg;
  reg [LANE_AW-1:0] mem_word1_reg;
  reg mem_lane0_reg;
  reg mem_lane1_reg;
  wire search_read = count_valid && (count_beat[1:0] == 2'd0);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mem_req_reg <= 2'b00;
    end else begin
      mem_req_reg[0] <= search_read || (vplan_read && !vplan_lane);
      mem_req_reg[1] <= search_read || (vplan_read && vplan_lane);
    end
  end

  // Read a frame's first block through channel 1 and its second through channel 2, whatever
  // their lanes, so the two halves of every beat return on their own channels
  always @(posedge clk) begin
    if (search_read) begin
      mem_word0_reg <= count_base0_reg | count_offset_reg;
      mem_word1_reg <= count_base1_reg | count_offset_reg;
      mem_lane0_reg <= count_lane0_reg;
      mem_lane1_reg <= count_lane1_reg;
    end else if (vplan_read) begin
      mem_word0_reg <= vplan_addr;
      mem_word1_reg <= vplan_addr;
      mem_lane0_reg <= 1'b0;
      mem_lane1_reg <= 1'b1;
    end else begin
      mem_word0_reg <= {LANE_AW{1'b0}};
      mem_word1_reg <= {LANE_AW{1'b0}};
      mem_lane0_reg <= 1'b0;
      mem_lane1_reg <= 1'b0;
    end
  end

  assign m_mem_req = mem_req_reg;
  assign m_mem_addr[`XT_MEM_AW-1:0] = {
    mem_lane0_reg && mem_req_reg[0], mem_word0_reg & {LANE_AW{mem_req_reg[0]}}
  };
  assign m_mem_addr[2*`XT_MEM_AW-1:`XT_MEM_AW] = {
    mem_lane1_reg && mem_req_reg[1], mem_word1_reg & {LANE_AW{mem_req_reg[1]}}
  };

  // ---------------------------------------------------------------------------
  // Read return pipeline
  localparam RETURN_STAGES = `XT_MEM_RD_LATENCY + 2;
  localparam VRET_STAGES = `XT_MEM_RD_LATENCY + 1;
  reg [RETURN_STAGES-1:0] ret_valid_reg;
  reg [RETURN_STAGES-1:0] ret_first_reg;
  reg [RETURN_STAGES-1:0] ret_last_reg;
  reg [1:0] ret_byte_reg[0:RETURN_STAGES-1];
  reg [VRET_STAGES-1:0] vret_valid_reg;
  reg [VRET_STAGES-1:0] vret_lane_reg;
  reg [VRET_STAGES-1:0] vret_half_reg;
  reg [1:0] vret_phase_reg[0:VRET_STAGES-1];
  reg [WORD_W-1:0] word0_reg;
  reg [WORD_W-1:0] word1_reg;
  reg [WORD_W-1:0] vbuf_reg[0:7];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ret_valid_reg  <= {RETURN_STAGES{1'b0}};
      vret_valid_reg <= {VRET_STAGES{1'b0}};
    end else begin
      ret_valid_reg  <= {ret_valid_reg[RETURN_STAGES-2:0], count_valid};
      vret_valid_reg <= {vret_valid_reg[VRET_STAGES-2:0], vplan_read};
    end
  end

  always @(posedge clk) begin
    ret_first_reg <= {ret_first_reg[RETURN_STAGES-2:0], count_first};
    ret_last_reg <= {ret_last_reg[RETURN_STAGES-2:0], count_valid && count_last};
    ret_byte_reg[0] <= count_beat[1:0];
    for (n = 1; n < RETURN_STAGES; n = n + 1) ret_byte_reg[n] <= ret_byte_reg[n-1];
    vret_lane_reg <= {vret_lane_reg[VRET_STAGES-2:0], vplan_lane};
    vret_half_reg <= {vret_half_reg[VRET_STAGES-2:0], vplan_half_reg};
    vret_phase_reg[0] <= vplan_phase;
    for (n = 1; n < VRET_STAGES; n = n + 1) vret_phase_reg[n] <= vret_phase_reg[n-1];
  end

  // Capture returning words
  wire search_word_back = ret_valid_reg[RETURN_STAGES-2] && (ret_byte_reg[RETURN_STAGES-2] == 2'd0);
  wire verify_word_back = vret_valid_reg[VRET_STAGES-1];
  wire [WORD_W-1:0] rdata0 = s_mem_rdata[WORD_W-1:0];
  wire [WORD_W-1:0] rdata1 = s_mem_rdata[2*WORD_W-1:WORD_W];

  always @(posedge clk) begin
    if (search_word_back) begin
      word0_reg <= rdata0;
      word1_reg <= rdata1;
    end
    if (verify_word_back) begin
      vbuf_reg[{
        vret_half_reg[VRET_STAGES-1], vret_phase_reg[VRET_STAGES-1]
      }] <= vret_lane_reg[VRET_STAGES-1] ? rdata1 : rdata0;
    end
  end

  // ---------------------------------------------------------------------------
  // Select stage: pick the samples and hold their phases
  wire sel_search = ret_valid_reg[RETURN_STAGES-1];
  wire [1:0] sel_byte = ret_byte_reg[RETURN_STAGES-1];
  wire sel_valid = sel_search || vsel_valid_reg;
  wire sel_first = sel_search ? ret_first_reg[RETURN_STAGES-1] : vsel_first_reg;
  wire sel_last = sel_search ? ret_last_reg[RETURN_STAGES-1] : (vsel_valid_reg && vsel_last);

  wire [3:0] vsel_sample0 = {vsel_slot_reg, 1'b0};
  wire [3:0] vsel_sample1 = {vsel_slot_reg, 1'b1};
  wire [1:0] vsel_kmask = ({1'b0, 1'b1} << vcfg_log2k_reg) - 2'd1;
  wire [1:0] vsel_phase0 = vsel_sample0[1:0] & vsel_kmask;
  wire [1:0] vsel_phase1 = vsel_sample1[1:0] & vsel_kmask;
  // Pick the byte lane, treating an illegal log2k of 3 as 2
  wire [1:0] vsel_byte0 = (vcfg_log2k_reg == 2'd0) ? vsel_sample0[1:0] :
      (vcfg_log2k_reg == 2'd1) ? vsel_sample0[2:1] : vsel_sample0[3:2];
  wire [1:0] vsel_byte1 = (vcfg_log2k_reg == 2'd0) ? vsel_sample1[1:0] :
      (vcfg_log2k_reg == 2'd1) ? vsel_sample1[2:1] : vsel_sample1[3:2];
  wire [WORD_W-1:0] vsel_word0 = vbuf_reg[{vsel_half_reg, vsel_phase0}];
  wire [WORD_W-1:0] vsel_word1 = vbuf_reg[{vsel_half_reg, vsel_phase1}];

  wire [7:0] sel_sample0 = sel_search ? word0_reg[{sel_byte, 3'b000}+:8] : vsel_word0[{vsel_byte0, 3'b000}+:8];
  wire [7:0] sel_sample1 = sel_search ? word1_reg[{sel_byte, 3'b000}+:8] : vsel_word1[{vsel_byte1, 3'b000}+:8];

  // Advance the NCO with the select stage
  reg [PHASE_W-1:0] phase0_reg;
  reg [PHASE_W-1:0] phase1_reg;
  reg [PHASE_W-1:0] phase_step_reg;
  wire search_load = ret_valid_reg[RETURN_STAGES-2] && ret_first_reg[RETURN_STAGES-2];

  always @(posedge clk) begin
    if (search_load) begin
      phase0_reg <= launch_start0_reg;
      phase1_reg <= launch_start1_reg;
      phase_step_reg <= launch_step_reg;
    end else if (vsel_start) begin
      phase0_reg <= {PHASE_W{1'b0}};
      phase1_reg <= vcfg_fcw_reg;
      phase_step_reg <= vcfg_fcw_reg << 1;
    end else if (sel_valid) begin
      phase0_reg <= phase0_reg + phase_step_reg;
      phase1_reg <= phase1_reg + phase_step_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample stage and rotators
  reg samp_valid_reg;
  reg samp_first_reg;
  reg samp_last_reg;
  reg samp_verify_reg;
  reg [7:0] samp0_reg;
  reg [7:0] samp1_reg;
  reg [9:0] samp_phase0_reg;
  reg [9:0] samp_phase1_reg;
  reg [ROT_STAGES-1:0] rot_valid_reg;
  reg [ROT_STAGES-1:0] rot_first_reg;
  reg [ROT_STAGES-1:0] rot_last_reg;
  reg [ROT_STAGES-1:0] rot_verify_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      samp_valid_reg <= 1'b0;
      rot_valid_reg  <= {ROT_STAGES{1'b0}};
    end else begin
      samp_valid_reg <= sel_valid;
      rot_valid_reg  <= {rot_valid_reg[ROT_STAGES-2:0], samp_valid_reg};
    end
  end

  always @(posedge clk) begin
    samp_first_reg  <= sel_first;
    samp_last_reg   <= sel_last;
    samp_verify_reg <= !sel_search;
    samp0_reg       <= sel_sample0;
    samp1_reg       <= sel_sample1;
    samp_phase0_reg <= phase0_reg[PHASE_W-1:PHASE_W-10];
    samp_phase1_reg <= phase1_reg[PHASE_W-1:PHASE_W-10];
    rot_first_reg   <= {rot_first_reg[ROT_STAGES-2:0], samp_first_reg};
    rot_last_reg    <= {rot_last_reg[ROT_STAGES-2:0], samp_last_reg};
    rot_verify_reg  <= {rot_verify_reg[ROT_STAGES-2:0], samp_verify_reg};
  end

  wire [`XT_FR_DATA_W-1:0] rot_data0;
  wire [`XT_FR_DATA_W-1:0] rot_data1;

  xt_wipe_rotator u_rotator0 (
      .clk(clk),
      .s_sample(samp0_reg),
      .s_phase(samp_phase0_reg),
      .m_data(rot_data0)
  );

  xt_wipe_rotator u_rotator1 (
      .clk(clk),
      .s_sample(samp1_reg),
      .s_phase(samp_phase1_reg),
      .m_data(rot_data1)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  reg [`XT_DESC_W-1:0] out_desc_reg;
  reg [15:0] out_index_reg;
  wire out_valid = rot_valid_reg[ROT_STAGES-1];
  wire out_verify = rot_verify_reg[ROT_STAGES-1];
  wire out_first = rot_first_reg[ROT_STAGES-1];
  wire out_last = rot_last_reg[ROT_STAGES-1];
  wire out_load = rot_valid_reg[ROT_STAGES-2] && rot_first_reg[ROT_STAGES-2];

  always @(posedge clk) begin
    if (out_load && !rot_verify_reg[ROT_STAGES-2]) out_desc_reg <= launch_desc_reg;
    if (out_load) out_index_reg <= 16'd0;
    else if (out_valid) out_index_reg <= out_index_reg + 16'd2;
  end

  assign m_fr_valid = out_valid && !out_verify;
  assign m_fr_first = m_fr_valid && out_first;
  assign m_fr_last  = m_fr_valid && out_last;
  assign m_fr_data0 = m_fr_valid ? rot_data0 : {`XT_FR_DATA_W{1'b0}};
  assign m_fr_data1 = m_fr_valid ? rot_data1 : {`XT_FR_DATA_W{1'b0}};
  assign m_fr_desc  = m_fr_valid ? out_desc_reg : {`XT_DESC_W{1'b0}};
  assign m_fr_exp   = m_fr_valid ? FRAME_EXP : {`XT_FR_EXP_W{1'b0}};

  assign m_vs_valid = out_valid && out_verify;
  assign m_vs_first = m_vs_valid && out_first;
  assign m_vs_last  = m_vs_valid && out_last;
  assign m_vs_data0 = m_vs_valid ? rot_data0 : {`XT_FR_DATA_W{1'b0}};
  assign m_vs_data1 = m_vs_valid ? rot_data1 : {`XT_FR_DATA_W{1'b0}};
  assign m_vs_index = m_vs_valid ? out_index_reg : 16'd0;

endmodule
