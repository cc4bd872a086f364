// Fusion of phases and windows, and conjugate product
`include "xt_defs.vh"

module xt_xmul (
    input wire clk,
    input wire rst_n,

    input  wire                   s_prep_valid,
    output wire                   s_prep_ready,
    input  wire [ `XT_DESC_W-1:0] s_prep_desc,
    output wire                   prep_done,
    input  wire                   go,
    input  wire                   flush,
    input  wire [`XT_LOG2P_W-1:0] cfg_log2p,

    input wire                    s_eng_valid,
    input wire                    s_eng_first,
    input wire                    s_eng_last,
    input wire [  `XT_DESC_W-1:0] s_eng_desc,
    input wire [`XT_FR_EXP_W-1:0] s_eng_exp,
    input wire [            15:0] s_eng_max,

    output wire [              9:0] m_mem_req,
    output wire [10*`XT_MEM_AW-1:0] m_mem_addr,
    input  wire [10*`XT_WORD_W-1:0] s_mem_rdata,

    output wire                     m_fr_valid,
    output wire                     m_fr_first,
    output wire                     m_fr_last,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [   `XT_DESC_W-1:0] m_fr_desc,
    output wire [ `XT_FR_EXP_W-1:0] m_fr_exp
);

  localparam LANE_AW = `XT_LANE_AW;
  localparam MEM_AW = `XT_MEM_AW;
  localparam WORD_W = `XT_WORD_W;
  localparam BEAT_W = `XT_LOG2N_MAX;
  localparam CHANNELS = 10;
  localparam H_CHANNEL = 8;
  localparam GO_DELAY = 2;
  localparam FLAG_STAGES = 13;
  localparam RETURN_FLAG = `XT_MEM_RD_LATENCY;
  localparam SHIFT_FLAG = 9;
  localparam OUT_FLAG = FLAG_STAGES - 1;
  localparam [LANE_AW-1:0] SPECTRA_BASE = `XT_SPECTRA_BASE;
  localparam SHIFT_W = 4;
  localparam [SHIFT_W-1:0] BANK_LOG2 = 4'd12;

  // Preparation steps
  localparam [1:0] PREP_IDLE = 2'd0;
  localparam [1:0] PREP_CHANNEL = 2'd1;
  localparam [1:0] PREP_PHASES = 2'd2;
  localparam [1:0] PREP_DONE = 2'd3;

  integer i;

  // ---------------------------------------------------------------------------
  // Holding register and spectrum bases
  reg hold_valid_reg;
  reg [1:0] prep_step_reg;
  reg [`XT_DESC_W-1:0] hold_desc_reg;
  reg [`XT_LOG2K_W-1:0] hold_log2kp_reg;
  reg [SHIFT_W-1:0] hold_chan_shift_reg;
  reg [SHIFT_W-1:0] hold_term_shift_reg;
  reg [LANE_AW-1:0] chan_base_reg;
  reg [LANE_AW-1:0] x_base_reg[0:3];

  wire go_accept = go && prep_done;
  wire hold_chan = hold_desc_reg[`XT_DESC_CHAN];
  wire [LANE_AW-1:0] hold_hbase = hold_desc_reg[`XT_DESC_HBASE];

  // Spacing of the spectra, packed at B = max(N, 4096) words when folded
  wire [`XT_LOG2N_W-1:0] prep_log2n = s_prep_desc[`XT_DESC_LOG2N];
  wire [`XT_LOG2K_W-1:0] prep_log2k = s_prep_desc[`XT_DESC_LOG2K];
  wire prep_folded = (cfg_log2p != {`XT_LOG2P_W{1'b0}});
  wire [SHIFT_W-1:0] prep_log2b = (prep_log2n > BANK_LOG2) ? prep_log2n : BANK_LOG2;
  wire [`XT_LOG2K_W-1:0] prep_log2kp = prep_log2k + cfg_log2p;

  assign s_prep_ready = !hold_valid_reg;
  assign prep_done = hold_valid_reg && (prep_step_reg == PREP_DONE);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_valid_reg <= 1'b0;
      prep_step_reg  <= PREP_IDLE;
    end else if (s_prep_valid && s_prep_ready) begin
      hold_valid_reg <= 1'b1;
      prep_step_reg  <= PREP_CHANNEL;
    end else if (go_accept) begin
      hold_valid_reg <= 1'b0;
      prep_step_reg  <= PREP_IDLE;
    end else if (hold_valid_reg && prep_step_reg != PREP_DONE) begin
      prep_step_reg <= prep_step_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (s_prep_valid && s_prep_ready) begin
      hold_desc_reg   <= s_prep_desc;
      hold_log2kp_reg <= prep_log2kp;
      if (prep_folded) begin
        hold_chan_shift_reg <= prep_log2b + {2'b00, prep_log2kp};
        hold_term_shift_reg <= prep_log2b;
      end else begin
        hold_chan_shift_reg <= 4'd14 - {2'b00, prep_log2k};
        hold_term_shift_reg <= 4'd15 - {2'b00, prep_log2k};
      end
    end
    if (prep_step_reg == PREP_CHANNEL)
      chan_base_reg <= SPECTRA_BASE + ({{(LANE_AW - 1) {1'b0}}, hold_chan} << hold_chan_shift_reg);
    if (prep_step_reg == PREP_PHASES) begin
      for (i = 0; i < 4; i = i + 1)
      x_base_reg[i] <= chan_base_reg + (i[LANE_AW-1:0] << hold_term_shift_reg);
    end
  end

  // ---------------------------------------------------------------------------
  // Records, read at go
  wire [5*4-1:0] record_bank;
  wire [5*`XT_FR_EXP_W-1:0] record_exp;
  wire [5*16-1:0] record_max;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_bank
      assign record_bank[g*4+:4] = x_base_reg[g][LANE_AW-1:LANE_AW-4];
    end
  endgenerate
  assign record_bank[4*4+:4] = hold_hbase[LANE_AW-1:LANE_AW-4];

  xt_xmul_records #(
      .READS(5)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .s_eng_valid(s_eng_valid),
      .s_eng_first(s_eng_first),
      .s_eng_last(s_eng_last),
      .s_eng_desc(s_eng_desc),
      .s_eng_exp(s_eng_exp),
      .s_eng_max(s_eng_max),
      .rd_bank(record_bank),
      .rd_exp(record_exp),
      .rd_max(record_max)
  );

  wire [4*5-1:0] scale_align;
  wire [5:0] scale_shift;
  wire [`XT_FR_EXP_W-1:0] scale_exp;

  xt_xmul_scale u_scale (
      .clk(clk),
      .load(go_accept),
      .s_log2kp(hold_log2kp_reg),
      .s_x_exp(record_exp[4*`XT_FR_EXP_W-1:0]),
      .s_x_max(record_max[4*16-1:0]),
      .s_h_exp(record_exp[4*`XT_FR_EXP_W+:`XT_FR_EXP_W]),
      .s_h_max(record_max[4*16+:16]),
      .m_align(scale_align),
      .m_shift(scale_shift),
      .m_exp(scale_exp)
  );

  // ---------------------------------------------------------------------------
  // Launch at go
  reg [`XT_DESC_W-1:0] launch_desc_reg;
  reg [`XT_LOG2K_W-1:0] launch_log2kp_reg;
  reg [LANE_AW-1:0] launch_base_reg[0:4];
  reg [GO_DELAY-1:0] go_delay_reg;

  always @(posedge clk) begin
    if (go_accept) begin
      launch_desc_reg   <= hold_desc_reg;
      launch_log2kp_reg <= hold_log2kp_reg;
      for (i = 0; i < 4; i = i + 1) launch_base_reg[i] <= x_base_reg[i];
      launch_base_reg[4] <= hold_hbase;
    end
  end

  // Delay the start so that the first beat leaves exactly at the go latency
  always @(posedge clk) begin
    if (!rst_n || flush) go_delay_reg <= {GO_DELAY{1'b0}};
    else go_delay_reg <= {go_delay_reg[GO_DELAY-2:0], go_accept};
  end

  wire start = go_delay_reg[GO_DELAY-1];
  wire [`XT_LOG2N_W-1:0] launch_log2n = launch_desc_reg[`XT_DESC_LOG2N];
  wire [3:0] launch_terms = {
    launch_log2kp_reg == 2'd2, launch_log2kp_reg == 2'd2, launch_log2kp_reg != 2'd0, 1'b1
  };

  // ---------------------------------------------------------------------------
  // Beat counter
  wire count_valid;
  wire count_first;
  wire count_last;
  wire [BEAT_W-1:0] count_beat;
  reg [3:0] count_terms_reg;
  reg [LANE_AW-1:0] count_base_reg[0:4];

  xt_beat_count #(
      .BEAT_W(BEAT_W)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .log2n(launch_log2n),
      .valid(count_valid),
      .first(count_first),
      .last (count_last),
      .beat (count_beat)
  );

  always @(posedge clk) begin
    if (start) begin
      count_terms_reg <= launch_terms;
      for (i = 0; i < 5; i = i + 1) count_base_reg[i] <= launch_base_reg[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Memory requests, X term u lane l on 2u + l, H lane l on 8 + l
  reg [CHANNELS-1:0] mem_req_reg;
  reg [LANE_AW-1:0] mem_word_reg[0:4];
  wire [LANE_AW-1:0] count_offset = {{(LANE_AW - BEAT_W) {1'b0}}, count_beat};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mem_req_reg <= {CHANNELS{1'b0}};
    end else begin
      for (i = 0; i < 4; i = i + 1) begin
        mem_req_reg[2*i]   <= count_valid && count_terms_reg[i];
        mem_req_reg[2*i+1] <= count_valid && count_terms_reg[i];
      end
      mem_req_reg[H_CHANNEL]   <= count_valid;
      mem_req_reg[H_CHANNEL+1] <= count_valid;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 5; i = i + 1) mem_word_reg[i] <= count_base_reg[i] + count_offset;
  end

  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_addr
      assign m_mem_addr[g*MEM_AW+:MEM_AW] = mem_req_reg[g] ?
          {g[0], mem_word_reg[g/2]} : {MEM_AW{1'b0}};
    end
  endgenerate
  assign m_mem_req = mem_req_reg;

  // ---------------------------------------------------------------------------
  // Beat flags and per-frame settings
  reg [FLAG_STAGES-1:0] flag_valid_reg;
  reg [FLAG_STAGES-1:0] flag_first_reg;
  reg [FLAG_STAGES-1:0] flag_last_reg;
  reg [4*5-1:0] align_reg;
  reg [3:0] term_enable_reg;
  reg [5:0] shift_reg;
  reg [`XT_FR_EXP_W-1:0] out_exp_reg;
  reg [`XT_DESC_W-1:0] out_desc_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) flag_valid_reg <= {FLAG_STAGES{1'b0}};
    else flag_valid_reg <= {flag_valid_reg[FLAG_STAGES-2:0], count_valid};
  end

  always @(posedge clk) begin
    flag_first_reg <= {flag_first_reg[FLAG_STAGES-2:0], count_first};
    flag_last_reg  <= {flag_last_reg[FLAG_STAGES-2:0], count_valid && count_last};
  end

  // Take each setting as the first beat reaches its stage
  wire return_first = flag_valid_reg[RETURN_FLAG] && flag_first_reg[RETURN_FLAG];
  wire shift_first = flag_valid_reg[SHIFT_FLAG] && flag_first_reg[SHIFT_FLAG];
  wire out_first = flag_valid_reg[OUT_FLAG-1] && flag_first_reg[OUT_FLAG-1];

  always @(posedge clk) begin
    if (return_first) begin
      align_reg <= scale_align;
      term_enable_reg <= launch_terms;
    end
    if (shift_first) shift_reg <= scale_shift;
    if (out_first) begin
      out_exp_reg  <= scale_exp;
      out_desc_reg <= launch_desc_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  wire [4*WORD_W-1:0] lane0_x;
  wire [4*WORD_W-1:0] lane1_x;
  wire [  WORD_W-1:0] lane0_data;
  wire [  WORD_W-1:0] lane1_data;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane_x
      assign lane0_x[g*WORD_W+:WORD_W] = s_mem_rdata[(2*g)*WORD_W+:WORD_W];
      assign lane1_x[g*WORD_W+:WORD_W] = s_mem_rdata[(2*g+1)*WORD_W+:WORD_W];
    end
  endgenerate

  xt_xmul_lane u_lane0 (
      .clk(clk),
      .s_x(lane0_x),
      .s_h(s_mem_rdata[H_CHANNEL*WORD_W+:WORD_W]),
      .s_align(align_reg),
      .s_term_enable(term_enable_reg),
      .s_shift(shift_reg),
      .m_data(lane0_data)
  );

  xt_xmul_lane u_lane1 (
      .clk(clk),
      .s_x(lane1_x),
      .s_h(s_mem_rdata[(H_CHANNEL+1)*WORD_W+:WORD_W]),
      .s_align(align_reg),
      .s_term_enable(term_enable_reg),
      .s_shift(shift_reg),
      .m_data(lane1_data)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  assign m_fr_valid = flag_valid_reg[OUT_FLAG];
  assign m_fr_first = m_fr_valid && flag_first_reg[OUT_FLAG];
  assign m_fr_last  = m_fr_valid && flag_last_reg[OUT_FLAG];
  assign m_fr_data0 = m_fr_valid ? lane0_data : {`XT_FR_DATA_W{1'b0}};
  assign m_fr_data1 = m_fr_valid ? lane1_data : {`XT_FR_DATA_W{1'b0}};
  assign m_fr_desc  = m_fr_valid ? out_desc_reg : {`XT_DESC_W{1'b0}};
  assign m_fr_exp   = m_fr_valid ? out_exp_reg : {`XT_FR_EXP_W{1'b0}};

endmodule
