// Interference excision datapath
`include "xt_defs.vh"

module xt_excise (
    input wire clk,
    input wire rst_n,

    // Pass commands from the sequencer
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire [                1:0] s_cmd_pass,
    input  wire [    `XT_LOG2N_W-1:0] s_cmd_log2n,
    input  wire [    `XT_LOG2K_W-1:0] s_cmd_log2k,
    input  wire [    `XT_LOG2P_W-1:0] s_cmd_log2p,
    input  wire [                7:0] s_cmd_thr,
    input  wire [`XT_EXC_FRAME_W-1:0] s_cmd_frame,
    input  wire [                1:0] s_cmd_phase,
    input  wire [    `XT_LANE_AW-1:0] s_cmd_base0,
    input  wire [     `XT_DESC_W-1:0] s_cmd_desc,
    input  wire                       flush,

    // Pass completion
    output wire [3:0] m_done,

    // Wiped excision frames from the capture
    input wire                     s_wipe_valid,
    input wire                     s_wipe_first,
    input wire                     s_wipe_last,
    input wire [`XT_FR_DATA_W-1:0] s_wipe_data0,
    input wire [`XT_FR_DATA_W-1:0] s_wipe_data1,
    input wire [   `XT_DESC_W-1:0] s_wipe_desc,
    input wire [ `XT_FR_EXP_W-1:0] s_wipe_exp,

    // Engine input: windowed and cleaned frames
    output wire                     m_fr_valid,
    output wire                     m_fr_first,
    output wire                     m_fr_last,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [   `XT_DESC_W-1:0] m_fr_desc,
    output wire [ `XT_FR_EXP_W-1:0] m_fr_exp,

    // Engine output tap
    input wire                      s_eng_valid,
    input wire                      s_eng_first,
    input wire                      s_eng_last,
    input wire [ `XT_FR_DATA_W-1:0] s_eng_data0,
    input wire [ `XT_FR_DATA_W-1:0] s_eng_data1,
    input wire [`XT_FR_INDEX_W-1:0] s_eng_index,
    input wire [    `XT_DESC_W-1:0] s_eng_desc,
    input wire [  `XT_FR_EXP_W-1:0] s_eng_exp,

    // Spectrum and time-frame reads on the product port
    output wire [             4:0] m_mem_req,
    output wire [5*`XT_MEM_AW-1:0] m_mem_addr,
    input  wire [5*`XT_WORD_W-1:0] s_mem_rdata,

    // Capture writes on the ingress write channel
    output wire                  m_cap_req,
    output wire                  m_cap_we,
    output wire [`XT_MEM_AW-1:0] m_cap_addr,
    output wire [`XT_WORD_W-1:0] m_cap_wdata,

    // Activation result
    output wire [ 4:0] res_shift,
    output wire [14:0] res_zeroed
);

  localparam FRAMES = 12;
  localparam PHASE_FRAMES = 9;
  localparam INDEX_W = 4;
  localparam RECORDS = 1 << INDEX_W;
  localparam GAIN_W = 10;
  localparam signed [GAIN_W-1:0] GAIN_NONE = -10'sd512;

  // Passes
  localparam [1:0] PASS_START = 2'd0;
  localparam [1:0] PASS_SCAN = 2'd1;
  localparam [1:0] PASS_INVERSE = 2'd2;
  localparam [1:0] PASS_PACK = 2'd3;

  // Map indices past the twelve frames to entry 0
  function automatic [INDEX_W-1:0] record_index(input [INDEX_W-1:0] index);
    record_index = (index < FRAMES) ? index : {INDEX_W{1'b0}};
  endfunction

  // Frame f of phase i is record (2P + 1) * i + f
  function automatic [INDEX_W-1:0] frame_index(input [1:0] phase, input [`XT_EXC_FRAME_W-1:0] frame,
                                               input [`XT_LOG2P_W-1:0] fold_log2p);
    reg [INDEX_W-1:0] wide_phase;
    begin
      wide_phase  = {{(INDEX_W - 2) {1'b0}}, phase};
      frame_index = (wide_phase << (fold_log2p + 2'd1)) + wide_phase + frame;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  wire reader_busy;
  wire pack_busy;
  reg scan_wait_reg;
  reg [INDEX_W-1:0] scan_index_reg;
  reg [`XT_LANE_AW-1:0] scan_base_reg;
  reg [`XT_LOG2N_W-1:0] log2n_reg;
  reg [`XT_LOG2K_W-1:0] log2k_reg;
  reg [`XT_LOG2P_W-1:0] log2p_reg;
  reg [7:0] thr_reg;
  reg [FRAMES-1:0] power_valid_reg;

  // A folded pack pass takes the reader's lane 0 channel in its middle groups, so at P above 1
  // the reader and the pack pass never run together
  wire folded = log2p_reg != {`XT_LOG2P_W{1'b0}};
  wire reader_free = !reader_busy && !scan_wait_reg;
  wire cmd_free = (s_cmd_pass == PASS_PACK) ? !pack_busy && (!folded || reader_free) :
      (s_cmd_pass == PASS_START) ? reader_free && !pack_busy :
      reader_free && (!folded || !pack_busy);
  wire cmd_accept = s_cmd_valid && cmd_free;
  wire [INDEX_W-1:0] cmd_index = frame_index(s_cmd_phase, s_cmd_frame, log2p_reg);
  wire [INDEX_W-1:0] phase_index = frame_index(s_cmd_phase, {`XT_EXC_FRAME_W{1'b0}}, log2p_reg);
  wire start_pass = cmd_accept && s_cmd_pass == PASS_START;
  wire scan_pass = cmd_accept && s_cmd_pass == PASS_SCAN;
  wire inverse_pass = cmd_accept && s_cmd_pass == PASS_INVERSE;
  wire pack_pass = cmd_accept && s_cmd_pass == PASS_PACK;
  wire scan_start = scan_wait_reg && power_valid_reg[record_index(scan_index_reg)] && !reader_busy;

  assign s_cmd_ready = cmd_free;

  // Hold a scan until the power sum of its frame is in
  always @(posedge clk) begin
    if (!rst_n || flush) scan_wait_reg <= 1'b0;
    else if (scan_pass) scan_wait_reg <= 1'b1;
    else if (scan_start) scan_wait_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (scan_pass) begin
      scan_index_reg <= cmd_index;
      scan_base_reg  <= s_cmd_base0;
    end
  end

  // Settings of the activation
  always @(posedge clk) begin
    if (!rst_n) begin
      log2n_reg <= `XT_LOG2N_MIN;
      log2k_reg <= {`XT_LOG2K_W{1'b0}};
      log2p_reg <= {`XT_LOG2P_W{1'b0}};
      thr_reg   <= 8'd0;
    end else if (start_pass) begin
      log2n_reg <= s_cmd_log2n;
      log2k_reg <= s_cmd_log2k;
      log2p_reg <= s_cmd_log2p;
      thr_reg   <= s_cmd_thr;
    end
  end

  // ---------------------------------------------------------------------------
  // Window on the engine input
  wire window_valid;
  wire window_first;
  wire window_last;
  wire [`XT_FR_DATA_W-1:0] window_data0;
  wire [`XT_FR_DATA_W-1:0] window_data1;
  wire [`XT_DESC_W-1:0] window_desc;
  wire [`XT_FR_EXP_W-1:0] window_exp;

  xt_excise_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .log2p(log2p_reg),
      .s_wipe_valid(s_wipe_valid),
      .s_wipe_first(s_wipe_first),
      .s_wipe_last(s_wipe_last),
      .s_wipe_data0(s_wipe_data0),
      .s_wipe_data1(s_wipe_data1),
      .s_wipe_desc(s_wipe_desc),
      .s_wipe_exp(s_wipe_exp),
      .m_fr_valid(window_valid),
      .m_fr_first(window_first),
      .m_fr_last(window_last),
      .m_fr_data0(window_data0),
      .m_fr_data1(window_data1),
      .m_fr_desc(window_desc),
      .m_fr_exp(window_exp)
  );

  // ---------------------------------------------------------------------------
  // Power sums and exponents on the engine output
  wire eng_excise = s_eng_desc[`XT_DESC_KIND] == `XT_KIND_E;
  wire [1:0] eng_phase = s_eng_desc[`XT_DESC_PHASE];
  wire [`XT_EXC_FRAME_W-1:0] eng_frame = s_eng_desc[`XT_DESC_FRAME];
  wire [INDEX_W-1:0] eng_index = frame_index(eng_phase, eng_frame, log2p_reg);
  reg forward_reg;
  reg [INDEX_W-1:0] forward_index_reg;
  reg [INDEX_W-1:0] done_index_reg;
  reg [2:0] sum_valid_reg;
  reg [2:0] sum_first_reg;
  reg [3:0] sum_last_reg;
  reg [32:0] beat_power_reg;
  wire [31:0] eng_power0;
  wire [31:0] eng_power1;
  wire [44:0] eng_total;
  wire forward_beat = s_eng_valid && (s_eng_first ? eng_excise && !s_eng_desc[`XT_DESC_INVERSE] :
      forward_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      forward_reg   <= 1'b0;
      sum_valid_reg <= 3'd0;
      sum_first_reg <= 3'd0;
      sum_last_reg  <= 4'd0;
    end else begin
      if (s_eng_valid && s_eng_first) forward_reg <= forward_beat && !s_eng_last;
      else if (s_eng_valid && s_eng_last) forward_reg <= 1'b0;
      sum_valid_reg <= {sum_valid_reg[1:0], forward_beat};
      sum_first_reg <= {sum_first_reg[1:0], forward_beat && s_eng_first};
      sum_last_reg  <= {sum_last_reg[2:0], forward_beat && s_eng_last};
    end
  end

  xt_excise_power u_eng_power (
      .clk(clk),
      .s_data0(s_eng_data0),
      .s_data1(s_eng_data1),
      .m_power0(eng_power0),
      .m_power1(eng_power1)
  );

  always @(posedge clk) beat_power_reg <= {1'b0, eng_power0} + {1'b0, eng_power1};

  xt_excise_accum u_eng_total (
      .clk(clk),
      .add_valid(sum_valid_reg[2]),
      .add_first(sum_first_reg[2]),
      .add_value(beat_power_reg),
      .sum(eng_total)
  );

  // Records of every frame of the activation
  reg [44:0] power_reg[0:RECORDS-1];
  reg [44:0] floor_reg[0:RECORDS-1];
  reg [14:0] count_reg[0:RECORDS-1];
  reg [`XT_FR_EXP_W-1:0] forward_exp_reg[0:RECORDS-1];
  reg [`XT_FR_EXP_W-1:0] inverse_exp_reg[0:RECORDS-1];
  wire power_done = sum_last_reg[3];

  always @(posedge clk) begin
    if (s_eng_valid && s_eng_first && eng_excise) begin
      forward_index_reg <= eng_index;
      if (s_eng_desc[`XT_DESC_INVERSE]) inverse_exp_reg[eng_index] <= s_eng_exp;
      else forward_exp_reg[eng_index] <= s_eng_exp;
    end
    if (forward_beat && s_eng_last) done_index_reg <= s_eng_first ? eng_index : forward_index_reg;
    if (power_done) power_reg[done_index_reg] <= eng_total;
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start_pass) power_valid_reg <= {FRAMES{1'b0}};
    else if (power_done) power_valid_reg[done_index_reg] <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Scan and inverse reads
  wire reader_start = scan_start || inverse_pass;
  wire [INDEX_W-1:0] reader_index = record_index(inverse_pass ? cmd_index : scan_index_reg);
  wire [1:0] reader_req;
  wire [2*`XT_MEM_AW-1:0] reader_addr;
  wire reader_valid;
  wire reader_first;
  wire reader_last;
  wire [`XT_FR_DATA_W-1:0] reader_data0;
  wire [`XT_FR_DATA_W-1:0] reader_data1;
  wire [`XT_DESC_W-1:0] reader_desc;
  wire [`XT_FR_EXP_W-1:0] reader_exp;
  wire scan_done;
  wire [44:0] scan_floor;
  wire [14:0] scan_count;
  wire inverse_done;
  wire [14:0] inverse_zeroed;
  reg [INDEX_W-1:0] reader_index_reg;

  always @(posedge clk) if (reader_start) reader_index_reg <= reader_index;

  xt_excise_spectrum u_spectrum (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(reader_start),
      .start_inverse(inverse_pass),
      .start_base(inverse_pass ? s_cmd_base0 : scan_base_reg),
      .start_log2n(log2n_reg),
      .start_thr(thr_reg),
      .start_total(inverse_pass ? floor_reg[reader_index] : power_reg[reader_index]),
      .start_count(count_reg[reader_index]),
      .start_exp(forward_exp_reg[reader_index]),
      .start_desc(s_cmd_desc),
      .busy(reader_busy),
      .m_mem_req(reader_req),
      .m_mem_addr(reader_addr),
      .s_mem_rdata(s_mem_rdata[0+:2*`XT_WORD_W]),
      .m_fr_valid(reader_valid),
      .m_fr_first(reader_first),
      .m_fr_last(reader_last),
      .m_fr_data0(reader_data0),
      .m_fr_data1(reader_data1),
      .m_fr_desc(reader_desc),
      .m_fr_exp(reader_exp),
      .scan_done(scan_done),
      .scan_floor(scan_floor),
      .scan_count(scan_count),
      .inverse_done(inverse_done),
      .inverse_zeroed(inverse_zeroed)
  );

  always @(posedge clk) begin
    if (scan_done) begin
      floor_reg[reader_index_reg] <= scan_floor;
      count_reg[reader_index_reg] <= scan_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Activation gain from the largest floor power
  function automatic [5:0] bit_length(input [44:0] value);
    integer b;
    begin
      bit_length = 6'd0;
      for (b = 0; b < 45; b = b + 1) if (value[b]) bit_length = b[5:0] + 6'd1;
    end
  endfunction

  wire [`XT_FR_EXP_W-1:0] scan_exp = forward_exp_reg[record_index(reader_index_reg)];
  reg gain_step_reg;
  reg [5:0] floor_bits_reg;
  reg signed [GAIN_W-1:0] floor_exp_reg;
  reg signed [GAIN_W-1:0] gain_max_reg;
  reg signed [GAIN_W-1:0] gain_reg;
  reg [4:0] shift_reg;
  reg [14:0] zeroed_max_reg;
  wire signed [GAIN_W-1:0] floor_half = ($signed({4'd0, floor_bits_reg}) - 10'sd3) >>> 1;
  wire signed [GAIN_W-1:0] frame_gain = floor_exp_reg + floor_half;
  wire signed [GAIN_W-1:0] gain_low = $signed({6'd0, log2n_reg}) - 10'sd13;
  wire signed [GAIN_W-1:0] gain_high = $signed({6'd0, log2n_reg}) + 10'sd2;
  wire signed [GAIN_W-1:0] gain_floor = (gain_max_reg > gain_low) ? gain_max_reg : gain_low;
  wire signed [GAIN_W-1:0] gain_next = (gain_floor < gain_high) ? gain_floor : gain_high;
  wire signed [GAIN_W-1:0] shift_next = gain_next - $signed({6'd0, log2n_reg}) + 10'sd13;

  always @(posedge clk) begin
    floor_bits_reg <= bit_length(scan_floor);
    floor_exp_reg  <= {{(GAIN_W - `XT_FR_EXP_W) {scan_exp[`XT_FR_EXP_W-1]}}, scan_exp};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_reg  <= -10'sd3;
      shift_reg <= 5'd0;
    end else begin
      gain_reg  <= gain_next;
      shift_reg <= shift_next[4:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start_pass) begin
      gain_step_reg  <= 1'b0;
      gain_max_reg   <= GAIN_NONE;
      zeroed_max_reg <= 15'd0;
    end else begin
      gain_step_reg <= scan_done;
      if (gain_step_reg && frame_gain > gain_max_reg) gain_max_reg <= frame_gain;
      if (inverse_done && inverse_zeroed > zeroed_max_reg) zeroed_max_reg <= inverse_zeroed;
    end
  end

  assign res_shift  = shift_reg;
  assign res_zeroed = zeroed_max_reg;

  // ---------------------------------------------------------------------------
  // Pack pass
  wire pack_done;
  wire [3:0] pack_req;
  wire [4*`XT_MEM_AW-1:0] pack_addr;
  reg [PHASE_FRAMES*`XT_FR_EXP_W-1:0] pack_exp;
  integer f;

  // Gather the inverse exponents of the phase's frames
  always @(*) begin
    for (f = 0; f < PHASE_FRAMES; f = f + 1) begin
      pack_exp[f*`XT_FR_EXP_W+:`XT_FR_EXP_W] =
          inverse_exp_reg[record_index(phase_index+f[INDEX_W-1:0])];
    end
  end

  xt_excise_pack #(
      .PHASE_FRAMES(PHASE_FRAMES)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(pack_pass),
      .start_base(s_cmd_base0),
      .start_phase(s_cmd_phase),
      .start_log2n(log2n_reg),
      .start_log2k(log2k_reg),
      .start_log2p(log2p_reg),
      .start_exp(pack_exp),
      .start_gain(gain_reg),
      .busy(pack_busy),
      .m_mem_req(pack_req),
      .m_mem_addr(pack_addr),
      .s_mem_rdata({s_mem_rdata[2*`XT_WORD_W+:3*`XT_WORD_W], s_mem_rdata[0+:`XT_WORD_W]}),
      .m_cap_req(m_cap_req),
      .m_cap_we(m_cap_we),
      .m_cap_addr(m_cap_addr),
      .m_cap_wdata(m_cap_wdata),
      .done(pack_done)
  );

  // Reader on channels 0 and 1, pack pass on 2 to 4 and, in a folded middle group, on 0
  assign m_mem_req = {pack_req[3:1], reader_req[1], reader_req[0] | pack_req[0]};
  assign m_mem_addr = {
    pack_addr[`XT_MEM_AW+:3*`XT_MEM_AW],
    reader_addr[`XT_MEM_AW+:`XT_MEM_AW],
    reader_addr[0+:`XT_MEM_AW] | pack_addr[0+:`XT_MEM_AW]
  };

  // ---------------------------------------------------------------------------
  // Engine input, each source zero when idle
  assign m_fr_valid = window_valid | reader_valid;
  assign m_fr_first = window_first | reader_first;
  assign m_fr_last = window_last | reader_last;
  assign m_fr_data0 = window_data0 | reader_data0;
  assign m_fr_data1 = window_data1 | reader_data1;
  assign m_fr_desc = window_desc | reader_desc;
  assign m_fr_exp = window_exp | reader_exp;

  assign m_done = {pack_done, inverse_done, scan_done, power_done};

endmodule
