// Folded replica source
`include "xt_defs.vh"

module xt_fold (
    input  wire                      clk,
    input  wire                      rst_n,
    // Job settings
    input  wire [     `XT_JOB_W-1:0] job,
    input  wire [`XT_CODE_CFG_W-1:0] code_cfg,
    // Preparation
    input  wire                      s_prep_valid,
    output wire                      s_prep_ready,
    input  wire [    `XT_DESC_W-1:0] s_prep_desc,
    output wire                      prep_done,
    input  wire                      go,
    input  wire                      flush,
    // Jump engine client
    output wire                      m_jreq_valid,
    input  wire                      m_jreq_ready,
    output wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg,
    output wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input  wire                      s_jresp_valid,
    input  wire [    `XT_CODE_W-1:0] s_jresp_state,
    input  wire [    `XT_CODE_W-1:0] s_jresp_phase,
    // Frame output
    output wire                      m_fr_valid,
    output wire                      m_fr_first,
    output wire                      m_fr_last,
    output wire [ `XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [ `XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [    `XT_DESC_W-1:0] m_fr_desc,
    output wire [  `XT_FR_EXP_W-1:0] m_fr_exp
);

  localparam W = `XT_CODE_W;
  localparam SEGMENTS = `XT_F_MAX;
  localparam F_W = `XT_F_W;
  localparam CFG_W = `XT_CODE_CFG_W;
  localparam DESC_W = `XT_DESC_W;
  localparam COUNT_W = `XT_LOG2N_MAX;

  // Take a local copy of the code configuration
  // The sequencer's configuration register is read all over the die, so each
  // reader keeps its own copy, one cycle behind. The sequencer holds the
  // configuration from the job's start to its end, long before any request.
  reg [`XT_CODE_CFG_W-1:0] code_cfg_reg;

  always @(posedge clk) code_cfg_reg <= code_cfg;
  localparam SEG_W = 5;
  // Load the generators 12 cycles after go, so that the three stages of the
  // adder tree put the first beat out at the go latency
  localparam [3:0] LEAD_LAST = 4'd11;

  integer                   i;

  // Held frame and its jump requests
  reg                       hold_valid_reg;
  reg        [  DESC_W-1:0] hold_desc_reg;
  reg        [   CFG_W-1:0] hold_cfg_reg;
  reg        [     F_W-1:0] hold_f_reg;
  reg        [       W-1:0] hold_n_reg;
  reg signed [       W+1:0] hold_excess_reg;

  reg        [     F_W-1:0] request_count_reg;
  reg        [     F_W-1:0] answer_count_reg;
  reg        [       W-1:0] segment_phase_reg;
  reg        [       W-1:0] segment_next_reg;
  reg        [       W-1:0] phase_sum_reg;
  reg signed [       W+1:0] phase_over_reg;
  reg                       prep_fresh_reg;
  reg                       request_valid_reg;
  reg                       request_wait_reg;
  reg                       request_drop_reg;
  reg                       bank_busy_reg;

  reg        [       W-1:0] bank_state_reg         [0:SEGMENTS-1];
  reg        [       W-1:0] bank_phase_reg         [0:SEGMENTS-1];

  // Launch and stream
  reg                       launch_reg;
  reg        [         3:0] lead_reg;
  reg        [  DESC_W-1:0] launch_desc_reg;
  reg        [   CFG_W-1:0] launch_cfg_reg;
  reg        [     F_W-1:0] launch_f_reg;

  reg                       stream_reg;
  reg        [ COUNT_W-1:0] beat_reg;
  reg        [ COUNT_W-1:0] beat_last_reg;
  reg        [  DESC_W-1:0] active_desc_reg;
  reg        [     F_W-1:0] active_f_reg;
  reg        [SEGMENTS-1:0] active_mask_reg;

  wire       [     F_W-1:0] job_f = job[`XT_JOB_F];
  localparam [F_W-1:0] F_LIMIT = SEGMENTS;
  wire [F_W-1:0] job_f_clamped = (job_f > F_LIMIT) ? F_LIMIT : job_f;
  wire [`XT_LOG2N_W-1:0] desc_log2n = s_prep_desc[`XT_DESC_LOG2N];
  wire [W-1:0] desc_n = {{(W - 1) {1'b0}}, 1'b1} << desc_log2n;
  wire [W-1:0] desc_length = code_cfg_reg[`XT_CODE_LENGTH];

  wire prep_take = s_prep_valid && !hold_valid_reg;
  wire all_answered = (answer_count_reg == hold_f_reg);
  wire frame_ready = hold_valid_reg && all_answered && !bank_busy_reg;
  wire start = go && frame_ready;
  wire load = launch_reg && (lead_reg == 4'd0);

  // Advance the segment phase by N, less L once at most
  wire [W-1:0] phase_sum = segment_phase_reg + hold_n_reg;
  wire signed [W+1:0] phase_over = $signed({2'b00, segment_phase_reg}) - hold_excess_reg;
  wire [W-1:0] phase_following = phase_over_reg[W+1] ? phase_sum_reg : phase_over_reg[W-1:0];

  wire request_more = hold_valid_reg && !bank_busy_reg && (request_count_reg != hold_f_reg);
  wire request_accept = request_valid_reg && m_jreq_ready;
  wire answer_take = s_jresp_valid && request_wait_reg && !request_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg    <= 1'b0;
      prep_fresh_reg    <= 1'b0;
      hold_f_reg        <= {F_W{1'b0}};
      request_count_reg <= {F_W{1'b0}};
      answer_count_reg  <= {F_W{1'b0}};
      request_valid_reg <= 1'b0;
      request_wait_reg  <= 1'b0;
      request_drop_reg  <= 1'b0;
      bank_busy_reg     <= 1'b0;
      launch_reg        <= 1'b0;
      lead_reg          <= 4'd0;
      stream_reg        <= 1'b0;
      beat_reg          <= {COUNT_W{1'b0}};
      beat_last_reg     <= {COUNT_W{1'b0}};
      active_f_reg      <= {F_W{1'b0}};
      active_mask_reg   <= {SEGMENTS{1'b0}};
    end else begin
      // Take a descriptor
      prep_fresh_reg <= prep_take;
      if (prep_take) begin
        hold_valid_reg    <= 1'b1;
        hold_desc_reg     <= s_prep_desc;
        hold_cfg_reg      <= code_cfg_reg;
        hold_f_reg        <= job_f_clamped;
        hold_n_reg        <= desc_n;
        hold_excess_reg   <= $signed({2'b00, desc_length}) - $signed({2'b00, desc_n});
        request_count_reg <= {F_W{1'b0}};
        answer_count_reg  <= {F_W{1'b0}};
        segment_phase_reg <= s_prep_desc[`XT_DESC_CODE_BASE];
      end

      // Ask for one segment start at a time
      if (request_accept) begin
        request_valid_reg <= 1'b0;
        request_wait_reg  <= 1'b1;
        if (!request_drop_reg) begin
          request_count_reg <= request_count_reg + 1'b1;
          segment_phase_reg <= segment_next_reg;
        end
      end else if (!request_valid_reg && !request_wait_reg && request_more && !prep_take &&
                   !prep_fresh_reg) begin
        request_valid_reg <= 1'b1;
      end
      if (s_jresp_valid && request_wait_reg) begin
        request_wait_reg <= 1'b0;
        request_drop_reg <= 1'b0;
      end
      if (answer_take) answer_count_reg <= answer_count_reg + 1'b1;

      // Hand the held frame to the launch
      if (start) begin
        hold_valid_reg  <= 1'b0;
        bank_busy_reg   <= 1'b1;
        launch_reg      <= 1'b1;
        lead_reg        <= LEAD_LAST;
        launch_desc_reg <= hold_desc_reg;
        launch_cfg_reg  <= hold_cfg_reg;
        launch_f_reg    <= hold_f_reg;
      end else if (launch_reg && lead_reg != 4'd0) begin
        lead_reg <= lead_reg - 4'd1;
      end

      // Count the beats of the streaming frame
      if (stream_reg) begin
        beat_reg <= beat_reg + 1'b1;
        if (beat_reg == beat_last_reg) stream_reg <= 1'b0;
      end

      // Load the generators one cycle before the first chip
      if (load) begin
        launch_reg <= 1'b0;
        bank_busy_reg <= 1'b0;
        stream_reg <= 1'b1;
        beat_reg <= {COUNT_W{1'b0}};
        beat_last_reg   <= launch_desc_reg[`XT_DESC_LOG2N] == 4'd13 ? 13'h1FFF :
            launch_desc_reg[`XT_DESC_LOG2N] == 4'd12 ? 13'h0FFF :
            launch_desc_reg[`XT_DESC_LOG2N] == 4'd11 ? 13'h07FF : 13'h03FF;
        active_desc_reg <= launch_desc_reg;
        active_f_reg <= launch_f_reg;
        for (i = 0; i < SEGMENTS; i = i + 1)
        active_mask_reg[i] <= ({1'b0, i[SEG_W-1:0]} < launch_f_reg);
      end

      // Drop everything on flush, but finish the handshake in progress
      if (flush) begin
        hold_valid_reg   <= 1'b0;
        launch_reg       <= 1'b0;
        bank_busy_reg    <= 1'b0;
        stream_reg       <= 1'b0;
        request_drop_reg <= request_valid_reg || request_wait_reg;
        if (request_accept) request_drop_reg <= 1'b1;
      end
    end
  end

  // Precompute the next segment phase over two cycles, so the grant only selects it
  always @(posedge clk) begin
    phase_sum_reg    <= phase_sum;
    phase_over_reg   <= phase_over;
    segment_next_reg <= phase_following;
  end

  // Store the segment start states
  always @(posedge clk) begin
    if (answer_take) begin
      bank_state_reg[answer_count_reg[SEG_W-1:0]] <= s_jresp_state;
      bank_phase_reg[answer_count_reg[SEG_W-1:0]] <= s_jresp_phase;
    end
  end

  assign s_prep_ready = !hold_valid_reg;
  assign prep_done    = frame_ready;
  assign m_jreq_valid = request_valid_reg;
  assign m_jreq_cfg   = hold_cfg_reg;
  assign m_jreq_phase = segment_phase_reg;

  // One generator per segment
  wire [SEGMENTS-1:0] chips;

  genvar g;
  generate
    for (g = 0; g < SEGMENTS; g = g + 1) begin : g_segment
      wire [  1:0] segment_chips;
      wire [W-1:0] segment_phase;
      xt_codegen_gen u_gen (
          .clk       (clk),
          .rst_n     (rst_n),
          .cfg       (launch_cfg_reg),
          .load      (load),
          .load_state(bank_state_reg[g]),
          .load_phase(bank_phase_reg[g]),
          .adv       ({1'b0, stream_reg}),
          .chip      (segment_chips),
          .phase     (segment_phase)
      );
      assign chips[g] = segment_chips[0];
    end
  endgenerate

  // Sum the segments as r = F - 2 * ones, counting the ones in groups of eight
  reg                            valid1_reg;
  reg                            first1_reg;
  reg                            last1_reg;
  reg        [          F_W-1:0] f1_reg;
  reg        [              3:0] ones1_reg                            [0:3];
  reg                            valid2_reg;
  reg                            first2_reg;
  reg                            last2_reg;
  reg        [          F_W-1:0] f2_reg;
  reg        [              5:0] ones2_reg;
  reg                            valid3_reg;
  reg                            first3_reg;
  reg                            last3_reg;
  reg signed [`XT_FR_COMP_W-1:0] value3_reg;
  reg        [       DESC_W-1:0] desc3_reg;

  wire       [     SEGMENTS-1:0] chips_used = chips & active_mask_reg;
  reg        [              3:0] group_ones                           [0:3];
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      group_ones[i] = {3'b000, chips_used[8*i]} + {3'b000, chips_used[8*i+1]} +
          {3'b000, chips_used[8*i+2]} + {3'b000, chips_used[8*i+3]} +
          {3'b000, chips_used[8*i+4]} + {3'b000, chips_used[8*i+5]} +
          {3'b000, chips_used[8*i+6]} + {3'b000, chips_used[8*i+7]};
    end
  end

  wire [5:0] ones_total = {2'b00, ones1_reg[0]} + {2'b00, ones1_reg[1]} + {2'b00, ones1_reg[2]} +
      {2'b00, ones1_reg[3]};
  wire signed [`XT_FR_COMP_W-1:0] value_next = $signed(
      {{(`XT_FR_COMP_W - F_W) {1'b0}}, f2_reg}
  ) - $signed(
      {{(`XT_FR_COMP_W - 7) {1'b0}}, ones2_reg, 1'b0}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      first1_reg <= 1'b0;
      last1_reg  <= 1'b0;
      valid2_reg <= 1'b0;
      first2_reg <= 1'b0;
      last2_reg  <= 1'b0;
      valid3_reg <= 1'b0;
      first3_reg <= 1'b0;
      last3_reg  <= 1'b0;
      value3_reg <= {`XT_FR_COMP_W{1'b0}};
      desc3_reg  <= {DESC_W{1'b0}};
    end else begin
      valid1_reg <= stream_reg && !flush;
      first1_reg <= stream_reg && (beat_reg == {COUNT_W{1'b0}});
      last1_reg  <= stream_reg && (beat_reg == beat_last_reg);
      f1_reg     <= active_f_reg;
      for (i = 0; i < 4; i = i + 1) ones1_reg[i] <= group_ones[i];

      valid2_reg <= valid1_reg && !flush;
      first2_reg <= first1_reg;
      last2_reg  <= last1_reg;
      f2_reg     <= f1_reg;
      ones2_reg  <= ones_total;

      valid3_reg <= valid2_reg && !flush;
      first3_reg <= valid2_reg && first2_reg && !flush;
      last3_reg  <= valid2_reg && last2_reg && !flush;
      value3_reg <= (valid2_reg && !flush) ? value_next : {`XT_FR_COMP_W{1'b0}};
      if (flush || !valid2_reg) desc3_reg <= {DESC_W{1'b0}};
      else if (first2_reg) desc3_reg <= active_desc_reg;
    end
  end

  assign m_fr_valid = valid3_reg;
  assign m_fr_first = first3_reg;
  assign m_fr_last  = last3_reg;
  assign m_fr_data0 = {value3_reg, {`XT_FR_COMP_W{1'b0}}};
  assign m_fr_data1 = {`XT_FR_DATA_W{1'b0}};
  assign m_fr_desc  = desc3_reg;
  assign m_fr_exp   = {`XT_FR_EXP_W{1'b0}};

endmodule
