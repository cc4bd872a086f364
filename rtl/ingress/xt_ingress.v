// Sample ingress and capture
`include "xt_defs.vh"

module xt_ingress (
    input  wire                          clk,
    input  wire                          rst_n,
    // Sample stream
    input  wire                          s_axis_sample_tvalid,
    output wire                          s_axis_sample_tready,
    input  wire [`XT_SAMPLE_TDATA_W-1:0] s_axis_sample_tdata,
    input  wire [`XT_SAMPLE_TUSER_W-1:0] s_axis_sample_tuser,
    input  wire                          s_axis_sample_tlast,
    // Settings and capture command
    input  wire [                   2:0] requant_shift,
    input  wire                          cap_arm,
    input  wire [        `XT_LINK_W-1:0] cap_link,
    input  wire [       `XT_LOG2N_W-1:0] cap_log2n,
    input  wire [       `XT_LOG2K_W-1:0] cap_log2k,
    input  wire [       `XT_LOG2P_W-1:0] cap_log2p,
    input  wire                          cap_abort,
    // Capture status
    output wire                          cap_start,
    output wire [        `XT_TIME_W-1:0] cap_time,
    output wire                          cap_half,
    output wire                          cap_done,
    output wire                          cap_drop,
    // Slot and time status
    output reg                           slot_start,
    output reg  [        `XT_LINK_W-1:0] slot_link,
    output reg  [        `XT_TIME_W-1:0] sample_time,
    output reg                           sat_event,
    // Tracker stream
    output reg                           m_trk_valid,
    output reg  [`XT_SAMPLE_TDATA_W-1:0] m_trk_sample,
    output reg  [        `XT_LINK_W-1:0] m_trk_link,
    output reg                           m_trk_active,
    output reg                           m_trk_first,
    output reg                           m_trk_last,
    output reg  [        `XT_TIME_W-1:0] m_trk_time,
    // Memory write channel
    output wire                          m_mem_req,
    output wire                          m_mem_we,
    output wire [        `XT_MEM_AW-1:0] m_mem_addr,
    output wire [        `XT_WORD_W-1:0] m_mem_wdata
);

  localparam [2:0] SHIFT_MAX = 3'd4;

  // Accept every beat out of reset
  wire accept = s_axis_sample_tvalid && rst_n;
  assign s_axis_sample_tready = rst_n;

  // Count samples
  always @(posedge clk) begin
    if (!rst_n) sample_time <= {`XT_TIME_W{1'b0}};
    else if (accept) sample_time <= sample_time + 1'b1;
  end

  // Input stage
  reg                          s1_valid_reg;
  reg [`XT_SAMPLE_TDATA_W-1:0] s1_data_reg;
  reg                          s1_active_reg;
  reg [        `XT_LINK_W-1:0] s1_link_reg;
  reg                          s1_last_reg;
  reg [        `XT_TIME_W-1:0] s1_time_reg;
  reg [                   2:0] s1_shift_reg;
  reg                          s1_arm_reg;
  reg [        `XT_LINK_W-1:0] s1_cap_link_reg;
  reg [       `XT_LOG2N_W-1:0] s1_log2n_reg;
  reg [       `XT_LOG2K_W-1:0] s1_log2k_reg;
  reg [       `XT_LOG2P_W-1:0] s1_log2p_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_arm_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= accept;
      s1_arm_reg   <= cap_arm;
    end
  end

  always @(posedge clk) begin
    s1_data_reg     <= s_axis_sample_tdata;
    s1_active_reg   <= s_axis_sample_tuser[`XT_TUSER_ACTIVE];
    s1_link_reg     <= s_axis_sample_tuser[`XT_TUSER_LINK];
    s1_last_reg     <= s_axis_sample_tlast;
    s1_time_reg     <= sample_time;
    s1_shift_reg    <= (requant_shift > SHIFT_MAX) ? SHIFT_MAX : requant_shift;
    s1_cap_link_reg <= cap_link;
    s1_log2n_reg    <= cap_log2n;
    s1_log2k_reg    <= cap_log2k;
    s1_log2p_reg    <= cap_log2p;
  end

  // Decode slot starts against the previous beat
  reg prev_active_reg;
  reg [`XT_LINK_W-1:0] prev_link_reg;
  reg prev_last_reg;

  wire s1_first = s1_active_reg &&
      (!prev_active_reg || (prev_link_reg != s1_link_reg) || prev_last_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_active_reg <= 1'b0;
      prev_link_reg   <= {`XT_LINK_W{1'b0}};
      prev_last_reg   <= 1'b0;
    end else if (s1_valid_reg) begin
      prev_active_reg <= s1_active_reg;
      prev_link_reg   <= s1_link_reg;
      prev_last_reg   <= s1_last_reg;
    end
  end

  // Take the shift at each slot start
  reg [2:0] shift_reg;

  always @(posedge clk) begin
    if (!rst_n) shift_reg <= 3'd0;
    else if (s1_valid_reg && s1_first) shift_reg <= s1_shift_reg;
  end

  // Decode stage
  reg                          s2_valid_reg;
  reg [`XT_SAMPLE_TDATA_W-1:0] s2_data_reg;
  reg                          s2_active_reg;
  reg [        `XT_LINK_W-1:0] s2_link_reg;
  reg                          s2_first_reg;
  reg                          s2_last_reg;
  reg [        `XT_TIME_W-1:0] s2_time_reg;

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    s2_data_reg   <= s1_data_reg;
    s2_active_reg <= s1_active_reg;
    s2_link_reg   <= s1_link_reg;
    s2_first_reg  <= s1_first;
    s2_last_reg   <= s1_last_reg;
    s2_time_reg   <= s1_time_reg;
  end

  // Requantize both components
  wire [`XT_QSAMPLE_W-1:0] quant_i;
  wire [`XT_QSAMPLE_W-1:0] quant_q;
  wire                     sat_i;
  wire                     sat_q;

  xt_ingress_quant u_quant_i (
      .x    (s2_data_reg[`XT_SAMPLE_W-1:0]),
      .shift(shift_reg),
      .q    (quant_i),
      .sat  (sat_i)
  );

  xt_ingress_quant u_quant_q (
      .x    (s2_data_reg[`XT_SAMPLE_TDATA_W-1:`XT_SAMPLE_W]),
      .shift(shift_reg),
      .q    (quant_q),
      .sat  (sat_q)
  );

  // Requantized stage
  reg                          s3_valid_reg;
  reg [                   7:0] s3_sample_reg;
  reg [`XT_SAMPLE_TDATA_W-1:0] s3_raw_reg;
  reg                          s3_sat_reg;
  reg                          s3_active_reg;
  reg [        `XT_LINK_W-1:0] s3_link_reg;
  reg                          s3_first_reg;
  reg                          s3_last_reg;
  reg [        `XT_TIME_W-1:0] s3_time_reg;

  always @(posedge clk) begin
    if (!rst_n) s3_valid_reg <= 1'b0;
    else s3_valid_reg <= s2_valid_reg;
  end

  always @(posedge clk) begin
    s3_sample_reg <= {quant_q, quant_i};
    s3_raw_reg    <= s2_data_reg;
    s3_sat_reg    <= sat_i || sat_q;
    s3_active_reg <= s2_active_reg;
    s3_link_reg   <= s2_link_reg;
    s3_first_reg  <= s2_first_reg;
    s3_last_reg   <= s2_last_reg;
    s3_time_reg   <= s2_time_reg;
  end

  // Drive the tracker and slot outputs
  wire s3_beat = s3_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_trk_valid  <= 1'b0;
      m_trk_sample <= {`XT_SAMPLE_TDATA_W{1'b0}};
      m_trk_link   <= {`XT_LINK_W{1'b0}};
      m_trk_active <= 1'b0;
      m_trk_first  <= 1'b0;
      m_trk_last   <= 1'b0;
      m_trk_time   <= {`XT_TIME_W{1'b0}};
      slot_start   <= 1'b0;
      slot_link    <= {`XT_LINK_W{1'b0}};
      sat_event    <= 1'b0;
    end else begin
      m_trk_valid  <= s3_beat;
      m_trk_sample <= s3_beat ? s3_raw_reg : {`XT_SAMPLE_TDATA_W{1'b0}};
      m_trk_link   <= s3_beat ? s3_link_reg : {`XT_LINK_W{1'b0}};
      m_trk_active <= s3_beat && s3_active_reg;
      m_trk_first  <= s3_beat && s3_first_reg;
      m_trk_last   <= s3_beat && s3_active_reg && s3_last_reg;
      m_trk_time   <= s3_beat ? s3_time_reg : {`XT_TIME_W{1'b0}};
      slot_start   <= s3_beat && s3_first_reg;
      if (s3_beat && s3_first_reg) slot_link <= s3_link_reg;
      sat_event <= s3_beat && s3_active_reg && s3_sat_reg;
    end
  end

  // Capture
  xt_ingress_capture u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (s1_valid_reg),
      .beat_first  (s1_first),
      .beat_active (s1_active_reg),
      .beat_link   (s1_link_reg),
      .beat_last   (s1_last_reg),
      .cap_arm     (s1_arm_reg),
      .cap_link    (s1_cap_link_reg),
      .cap_log2n   (s1_log2n_reg),
      .cap_log2k   (s1_log2k_reg),
      .cap_log2p   (s1_log2p_reg),
      .cap_abort   (cap_abort),
      .quant_sample(s3_sample_reg),
      .quant_time  (s3_time_reg),
      .cap_start   (cap_start),
      .cap_time    (cap_time),
      .cap_half    (cap_half),
      .cap_done    (cap_done),
      .cap_drop    (cap_drop),
      .m_mem_req   (m_mem_req),
      .m_mem_we    (m_mem_we),
      .m_mem_addr  (m_mem_addr),
      .m_mem_wdata (m_mem_wdata)
  );

endmodule
