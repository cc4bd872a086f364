// Correlator lane
`include "xt_defs.vh"

module xt_trk_lane #(
    parameter LANE   = 0,
    parameter LINK_W = `XT_LINK_W
) (
    input wire clk,
    input wire rst_n,

    input  wire                      load,
    input  wire [        LINK_W-1:0] load_link,
    input  wire [    `XT_CODE_W-1:0] load_chip,
    input  wire [              31:0] load_frac,
    input  wire [`XT_TRK_RATE_W-1:0] load_rate,
    input  wire [              31:0] load_cphase,
    input  wire [              31:0] load_fcw,
    input  wire [              47:0] load_time,
    input  wire [               3:0] load_log2t,
    input  wire [`XT_CODE_CFG_W-1:0] load_cfg,
    input  wire [               1:0] load_log2k,
    input  wire [    `XT_CODE_W-1:0] load_state,
    input  wire [ `XT_TRK_GEN_W-1:0] load_gen,
    output wire                      idle,
    output wire                      dump_free,

    input  wire       s_valid,
    output wire       s_ready,
    input  wire [7:0] s_i,
    input  wire [7:0] s_q,
    input  wire       s_last,
    input  wire       close,

    input wire                      upd_valid,
    input wire [`XT_TRK_RATE_W-1:0] upd_rate,
    input wire [              31:0] upd_fcw,
    input wire [               3:0] upd_log2t,
    input wire [`XT_TRK_STEP_W-1:0] upd_step,

    output wire                  m_dump_valid,
    input  wire                  m_dump_ready,
    output wire [`XT_DUMP_W-1:0] m_dump,
    input  wire                  dump_written
);

  localparam CHIP_W = `XT_CODE_W;
  localparam RATE_W = `XT_TRK_RATE_W;
  localparam COUNT_W = `XT_TRK_COUNT_W;
  localparam WEIGHT_W = `XT_TRK_WEIGHT_W;
  localparam MEAN_W = `XT_TRK_MEAN_W;
  localparam TIME_W = 48;
  localparam PHASE_W = 32;
  localparam LOG2T_W = 4;
  localparam GEN_W = `XT_TRK_GEN_W;
  localparam STEP_W = `XT_TRK_STEP_W;
  localparam SAMPLE_W = 9;
  localparam TABLE_W = 15;
  localparam ROT_W = 24;
  localparam Y_W = 16;
  localparam REP_W = 14;
  localparam TAG_W = 2;
  localparam [LOG2T_W-1:0] LOG2T_MIN = `XT_TRK_LOG2TP_MIN;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;
  localparam [REP_W-1:0] REP_ONE = `XT_TRK_REP_ONE;
  localparam signed [ROT_W-1:0] ROT_HALF = 128;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_START = 2'd1;
  localparam [1:0] STATE_PRIME = 2'd2;
  localparam [1:0] STATE_RUN = 2'd3;

  // Pipeline depth from a taken sample to its dump
  localparam DEPTH = 7;

  // The handoff lane keeps the pass period and waits for each dump's write
  localparam PASS = (LANE != 0);

  // Slot settings
  reg [1:0] state_reg;
  reg [LINK_W-1:0] link_reg;
  reg [1:0] log2k_reg;
  reg [CHIP_W-1:0] chip_load_reg;
  reg [CHIP_W-1:0] code_state_reg;
  reg [`XT_CODE_CFG_W-1:0] cfg_reg;
  reg [GEN_W-1:0] gen_reg;

  // Code and carrier NCOs
  reg [PHASE_W-1:0] frac_reg;
  reg [RATE_W-1:0] ahead_reg;
  reg [RATE_W-1:0] rate_reg;
  reg [PHASE_W-1:0] theta_reg;
  reg [PHASE_W-1:0] fcw_reg;
  reg [PHASE_W-1:0] fcw_before_reg;
  reg [PHASE_W-1:0] fcw_step_reg;
  reg [STEP_W-1:0] period_step_reg;
  reg [TIME_W-1:0] time_reg;

  // Period
  reg [LOG2T_W-1:0] log2t_reg;
  reg [COUNT_W-1:0] count_reg;
  reg count_zero_reg;
  reg near_end_reg;
  reg [TAG_W-1:0] period_reg;
  reg past_first_reg;
  reg first_dump_reg;
  reg wait_written_reg;

  // Loop answers, two slots by answer parity
  reg [TAG_W-1:0] answer_count_reg;
  reg [1:0] slot_valid_reg;
  reg [TAG_W-1:0] slot_tag_reg[0:1];
  reg [RATE_W-1:0] slot_rate_reg[0:1];
  reg [PHASE_W-1:0] slot_fcw_reg[0:1];
  reg [LOG2T_W-1:0] slot_log2t_reg[0:1];
  reg [STEP_W-1:0] slot_step_reg[0:1];
  reg next_match_reg;
  reg [RATE_W-1:0] next_rate_reg;
  reg [PHASE_W-1:0] next_fcw_reg;
  reg [LOG2T_W-1:0] next_log2t_reg;
  reg [STEP_W-1:0] next_step_reg;

  // Replica pipeline
  reg rep_event_reg;
  reg weight_valid_reg;
  reg [WEIGHT_W-1:0] weight_reg;
  reg [1:0] pair_reg;
  reg [REP_W-1:0] early_reg;
  reg [REP_W-1:0] prompt_reg;
  reg [REP_W-1:0] late_reg;

  // Rotation pipeline
  reg [TABLE_W-1:0] cos_mag_reg;
  reg [TABLE_W-1:0] sin_mag_reg;
  reg [SAMPLE_W-1:0] cos_i_reg;
  reg [SAMPLE_W-1:0] cos_q_reg;
  reg [SAMPLE_W-1:0] sin_i_reg;
  reg [SAMPLE_W-1:0] sin_q_reg;
  reg [ROT_W-1:0] prod_ic_reg;
  reg [ROT_W-1:0] prod_qs_reg;
  reg [ROT_W-1:0] prod_qc_reg;
  reg [ROT_W-1:0] prod_is_reg;
  reg [Y_W-1:0] yi_reg;
  reg [Y_W-1:0] yq_reg;

  // Tokens along the pipeline, index = cycles after the sample was taken
  reg [DEPTH:1] tok_valid_reg;
  reg [5:1] tok_first_reg;
  reg [DEPTH:1] tok_dump_reg;
  reg tok_full_reg;
  reg tok_last_reg;
  reg tok_first_dump_reg;
  reg [COUNT_W-1:0] tok_count_reg;
  reg [LOG2T_W-1:0] tok_log2t_reg;
  reg [PHASE_W-1:0] tok_fcw_reg;
  reg [PHASE_W-1:0] tok_fcw_before_reg;
  reg [STEP_W-1:0] tok_step_reg;

  // Dump fields of the one dump in flight
  reg [LINK_W-1:0] meta_link_reg;
  reg meta_full_reg;
  reg meta_last_reg;
  reg meta_first_dump_reg;
  reg [GEN_W-1:0] meta_gen_reg;
  reg [COUNT_W-1:0] meta_count_reg;
  reg [LOG2T_W-1:0] meta_log2t_reg;
  reg [CHIP_W-1:0] meta_chip_reg;
  reg [PHASE_W-1:0] meta_frac_reg;
  reg [PHASE_W-1:0] meta_cphase_reg;
  reg [TIME_W-1:0] meta_time_reg;
  reg [PHASE_W-1:0] meta_fcw_reg;
  reg [PHASE_W-1:0] meta_fcw_before_reg;
  reg [STEP_W-1:0] meta_step_reg;

  // Dump output
  reg dump_valid_reg;
  reg [LINK_W-1:0] dump_link_reg;
  reg dump_full_reg;
  reg dump_last_reg;
  reg dump_first_reg;
  reg [GEN_W-1:0] dump_gen_reg;
  reg [COUNT_W-1:0] dump_count_reg;
  reg [LOG2T_W-1:0] dump_log2t_reg;
  reg [CHIP_W-1:0] dump_chip_reg;
  reg [PHASE_W-1:0] dump_frac_reg;
  reg [PHASE_W-1:0] dump_cphase_reg;
  reg [TIME_W-1:0] dump_time_reg;
  reg [PHASE_W-1:0] dump_fcw_reg;
  reg [PHASE_W-1:0] dump_fcw_before_reg;
  reg [STEP_W-1:0] dump_step_reg;

  wire [1:0] gen_pair;
  wire [CHIP_W-1:0] gen_phase;

  // Hand-shake and slot end
  wire running = (state_reg == STATE_RUN);
  wire accept = s_valid && s_ready;
  wire end_slot = running && (close || (accept && s_last));

  // A slot that ends on a period boundary without a last mark has already
  // handed its last full dump. Hand that dump again as an end mark, with no
  // samples and no step, so that the loop closes the open block.
  wire end_mark = running && close && count_zero_reg && !PASS;

  wire start_load = load && idle;
  wire gen_load = (state_reg == STATE_START);
  wire step = accept || (state_reg == STATE_PRIME);
  wire period_end = accept && near_end_reg;
  wire apply = period_end && next_match_reg;

  // Clamp the period to the shortest one
  wire [LOG2T_W-1:0] load_log2t_clamped = (load_log2t < LOG2T_MIN) ? LOG2T_MIN : load_log2t;
  wire [LOG2T_W-1:0] upd_log2t_clamped = (upd_log2t < LOG2T_MIN) ? LOG2T_MIN : upd_log2t;

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE:  if (start_load) state_reg <= STATE_START;
        STATE_START: state_reg <= STATE_PRIME;
        STATE_PRIME: state_reg <= STATE_RUN;
        default:     if (end_slot) state_reg <= STATE_IDLE;
      endcase
    end
  end

  // Take the slot settings
  always @(posedge clk) begin
    if (start_load) begin
      link_reg       <= load_link;
      log2k_reg      <= load_log2k;
      chip_load_reg  <= load_chip;
      code_state_reg <= load_state;
      cfg_reg        <= load_cfg;
      gen_reg        <= load_gen;
    end
  end

  // Code generator at the leading code phase
  xt_codegen_gen u_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_reg),
      .load      (gen_load),
      .load_state(code_state_reg),
      .load_phase(chip_load_reg),
      .adv       (step ? ahead_reg[RATE_W-1:PHASE_W] : 2'd0),
      .chip      (gen_pair),
      .phase     (gen_phase)
  );

  // Step the NCOs. The code NCO holds the sum of the next step ahead, so
  // the generator advance comes straight from a register.
  wire [RATE_W-1:0] step_rate = apply ? next_rate_reg : rate_reg;

  // The last sample before an answer applies advances the carrier by the
  // answer's phase step as well. That increment is summed a cycle ahead and
  // picked by registers alone, so the carrier add keeps one adder.
  wire step_due = near_end_reg && next_match_reg;
  wire [PHASE_W-1:0] theta_increment = step_due ? fcw_step_reg : fcw_reg;

  always @(posedge clk) begin
    if (start_load) begin
      frac_reg <= load_frac;
      rate_reg <= load_rate;
      theta_reg <= load_cphase;
      fcw_reg <= load_fcw;
      fcw_before_reg <= load_fcw;
      time_reg <= load_time;
    end else begin
      if (gen_load) ahead_reg <= {{(RATE_W - PHASE_W) {1'b0}}, frac_reg} + rate_reg;
      if (step) begin
        frac_reg  <= ahead_reg[PHASE_W-1:0];
        ahead_reg <= {{(RATE_W - PHASE_W) {1'b0}}, ahead_reg[PHASE_W-1:0]} + step_rate;
        theta_reg <= theta_reg + theta_increment;
      end
      if (accept) time_reg <= time_reg + 1'b1;
      if (period_end) fcw_before_reg <= fcw_reg;
      if (apply) begin
        rate_reg <= next_rate_reg;
        fcw_reg  <= next_fcw_reg;
      end
    end
  end

  // Keep the phase step applied at the start of the period for its dump
  always @(posedge clk) begin
    if (!rst_n || start_load) period_step_reg <= {STEP_W{1'b0}};
    else if (period_end) period_step_reg <= next_match_reg ? next_step_reg : {STEP_W{1'b0}};
  end

  // Count the samples of the period
  wire [COUNT_W-1:0] period_length = {{(COUNT_W - 1) {1'b0}}, 1'b1} << log2t_reg;
  wire [COUNT_W-1:0] count_after = count_reg + {{(COUNT_W - 1) {1'b0}}, accept};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg      <= {COUNT_W{1'b0}};
      count_zero_reg <= 1'b1;
      near_end_reg   <= 1'b0;
      period_reg     <= {TAG_W{1'b0}};
      log2t_reg      <= LOG2T_MIN;
    end else if (start_load) begin
      count_reg      <= {COUNT_W{1'b0}};
      count_zero_reg <= 1'b1;
      near_end_reg   <= 1'b0;
      period_reg     <= {TAG_W{1'b0}};
      log2t_reg      <= load_log2t_clamped;
    end else if (period_end) begin
      count_reg      <= {COUNT_W{1'b0}};
      count_zero_reg <= 1'b1;
      near_end_reg   <= 1'b0;
      period_reg     <= period_reg + 1'b1;
      if (next_match_reg && !PASS) log2t_reg <= next_log2t_reg;
    end else if (accept) begin
      count_reg      <= count_after;
      count_zero_reg <= 1'b0;
      near_end_reg   <= (count_reg == period_length - COUNT_TWO);
    end
  end

  // Store the loop answers. The answer to dump k belongs to period k + 2,
  // which is the next period or the one after, depending on how fast the
  // samples arrive, so two answers can wait at once.
  wire    [TAG_W-1:0] next_tag = period_reg - 1'b1;
  wire                next_slot = !period_reg[0];
  wire                answer_slot = answer_count_reg[0];
  wire                take_answer = upd_valid && running;

  integer             s;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_count_reg <= {TAG_W{1'b0}};
      slot_valid_reg   <= 2'b00;
      next_match_reg   <= 1'b0;
    end else if (start_load) begin
      answer_count_reg <= {TAG_W{1'b0}};
      slot_valid_reg   <= 2'b00;
      next_match_reg   <= 1'b0;
    end else begin
      if (take_answer) answer_count_reg <= answer_count_reg + 1'b1;
      for (s = 0; s < 2; s = s + 1) begin
        if (take_answer && answer_slot == s[0]) slot_valid_reg[s] <= 1'b1;
        else if (period_end && next_slot == s[0]) slot_valid_reg[s] <= 1'b0;
      end
      next_match_reg <= slot_valid_reg[next_slot] && (slot_tag_reg[next_slot] == next_tag) &&
          !period_end;
    end
  end

  always @(posedge clk) begin
    if (take_answer) begin
      slot_tag_reg[answer_slot]   <= answer_count_reg;
      slot_rate_reg[answer_slot]  <= upd_rate;
      slot_fcw_reg[answer_slot]   <= upd_fcw;
      slot_log2t_reg[answer_slot] <= upd_log2t_clamped;
      slot_step_reg[answer_slot]  <= upd_step;
    end
    next_rate_reg  <= slot_rate_reg[next_slot];
    next_fcw_reg   <= slot_fcw_reg[next_slot];
    next_log2t_reg <= slot_log2t_reg[next_slot];
    next_step_reg  <= slot_step_reg[next_slot];
  end

  // Sum the carrier increment with the step of the next answer
  wire [PHASE_W-1:0] step_phase = {slot_step_reg[next_slot], {(PHASE_W - STEP_W) {1'b0}}};

  always @(posedge clk) begin
    fcw_step_reg <= fcw_reg + step_phase;
  end

  // Weight the replica: the part of the sample interval past the chip edge.
  // The shifted excess is below 2^12, so the limit of 4096 never applies.
  localparam [PHASE_W:0] CHIP_ONE = {1'b1, {PHASE_W{1'b0}}};
  wire [PHASE_W:0] edge_offset = {1'b0, frac_reg} + (CHIP_ONE >> log2k_reg) - CHIP_ONE;
  wire edge_past = !edge_offset[PHASE_W] && (edge_offset[PHASE_W-1:0] != {PHASE_W{1'b0}});
  reg [WEIGHT_W-1:0] edge_weight;

  always @(*) begin
    case (log2k_reg)
      2'd1:    edge_weight = edge_offset[PHASE_W-2:PHASE_W-WEIGHT_W-1];
      2'd2:    edge_weight = edge_offset[PHASE_W-3:PHASE_W-WEIGHT_W-2];
      default: edge_weight = edge_offset[PHASE_W-1:PHASE_W-WEIGHT_W];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_event_reg    <= 1'b0;
      weight_valid_reg <= 1'b0;
    end else begin
      rep_event_reg    <= gen_load || step;
      weight_valid_reg <= rep_event_reg;
    end
  end

  always @(posedge clk) begin
    if (rep_event_reg) begin
      weight_reg <= edge_past ? edge_weight : {WEIGHT_W{1'b0}};
      pair_reg   <= gen_pair;
    end
  end

  // Form the replica and shift it through early, prompt and late
  wire [REP_W-1:0] weight_wide = {{(REP_W - WEIGHT_W) {1'b0}}, weight_reg};
  wire [REP_W-1:0] rep_this = pair_reg[0] ? weight_wide - REP_ONE : REP_ONE - weight_wide;
  wire [REP_W-1:0] rep_next = pair_reg[1] ? -weight_wide : weight_wide;

  always @(posedge clk) begin
    if (weight_valid_reg) begin
      early_reg  <= rep_this + rep_next;
      prompt_reg <= early_reg;
      late_reg   <= prompt_reg;
    end
  end

  // Look up cosine and sine of the carrier phase
  wire [9:0] table_phase = theta_reg[PHASE_W-1:PHASE_W-10];
  wire [1:0] quadrant = table_phase[9:8];
  wire [7:0] table_index = table_phase[7:0];
  wire [TABLE_W-1:0] table_direct;
  wire [TABLE_W-1:0] table_mirror;

  xt_wipe_sine u_sine_direct (
      .index(table_index),
      .value(table_direct)
  );

  xt_wipe_sine u_sine_mirror (
      .index(~table_index),
      .value(table_mirror)
  );

  // Fold the quadrant into the sample signs
  wire cos_negative = quadrant[1] ^ quadrant[0];
  wire sin_negative = quadrant[1];
  wire [SAMPLE_W-1:0] sample_i = {s_i[7], s_i};
  wire [SAMPLE_W-1:0] sample_q = {s_q[7], s_q};

  always @(posedge clk) begin
    cos_mag_reg <= quadrant[0] ? table_direct : table_mirror;
    sin_mag_reg <= quadrant[0] ? table_mirror : table_direct;
    cos_i_reg   <= cos_negative ? -sample_i : sample_i;
    cos_q_reg   <= cos_negative ? -sample_q : sample_q;
    sin_q_reg   <= sin_negative ? -sample_q : sample_q;
    sin_i_reg   <= sin_negative ? sample_i : -sample_i;
  end

  // Multiply by cosine and sine
  wire signed [TABLE_W:0] cos_value = {1'b0, cos_mag_reg};
  wire signed [TABLE_W:0] sin_value = {1'b0, sin_mag_reg};

  always @(posedge clk) begin
    prod_ic_reg <= $signed(cos_i_reg) * cos_value;
    prod_qs_reg <= $signed(sin_q_reg) * sin_value;
    prod_qc_reg <= $signed(cos_q_reg) * cos_value;
    prod_is_reg <= $signed(sin_i_reg) * sin_value;
  end

  // Sum and round to 16 bits
  wire signed [ROT_W-1:0] rot_i = $signed(prod_ic_reg) + $signed(prod_qs_reg) + ROT_HALF;
  wire signed [ROT_W-1:0] rot_q = $signed(prod_qc_reg) + $signed(prod_is_reg) + ROT_HALF;

  always @(posedge clk) begin
    yi_reg <= rot_i[Y_W+7:8];
    yq_reg <= rot_q[Y_W+7:8];
  end

  // Six accumulators: early, prompt and late, each I and Q
  wire [ MEAN_W-1:0] mean_ei;
  wire [ MEAN_W-1:0] mean_eq;
  wire [ MEAN_W-1:0] mean_pi;
  wire [ MEAN_W-1:0] mean_pq;
  wire [ MEAN_W-1:0] mean_li;
  wire [ MEAN_W-1:0] mean_lq;
  wire [LOG2T_W-1:0] mean_log2t = meta_log2t_reg;

  xt_trk_lane_acc u_acc_ei (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample       (yi_reg),
      .replica      (early_reg),
      .product_valid(tok_valid_reg[4]),
      .product_first(tok_first_reg[4]),
      .product_dump (tok_dump_reg[4]),
      .carry_valid  (tok_valid_reg[5]),
      .carry_first  (tok_first_reg[5]),
      .log2t        (mean_log2t),
      .round_valid  (tok_dump_reg[7]),
      .mean         (mean_ei)
  );

  xt_trk_lane_acc u_acc_eq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample       (yq_reg),
      .replica      (early_reg),
      .product_valid(tok_valid_reg[4]),
      .product_first(tok_first_reg[4]),
      .product_dump (tok_dump_reg[4]),
      .carry_valid  (tok_valid_reg[5]),
      .carry_first  (tok_first_reg[5]),
      .log2t        (mean_log2t),
      .round_valid  (tok_dump_reg[7]),
      .mean         (mean_eq)
  );

  xt_trk_lane_acc u_acc_pi (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample       (yi_reg),
      .replica      (prompt_reg),
      .product_valid(tok_valid_reg[4]),
      .product_first(tok_first_reg[4]),
      .product_dump (tok_dump_reg[4]),
      .carry_valid  (tok_valid_reg[5]),
      .carry_first  (tok_first_reg[5]),
      .log2t        (mean_log2t),
      .round_valid  (tok_dump_reg[7]),
      .mean         (mean_pi)
  );

  xt_trk_lane_acc u_acc_pq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample       (yq_reg),
      .replica      (prompt_reg),
      .product_valid(tok_valid_reg[4]),
      .product_first(tok_first_reg[4]),
      .product_dump (tok_dump_reg[4]),
      .carry_valid  (tok_valid_reg[5]),
      .carry_first  (tok_first_reg[5]),
      .log2t        (mean_log2t),
      .round_valid  (tok_dump_reg[7]),
      .mean         (mean_pq)
  );

  xt_trk_lane_acc u_acc_li (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample       (yi_reg),
      .replica      (late_reg),
      .product_valid(tok_valid_reg[4]),
      .product_first(tok_first_reg[4]),
      .product_dump (tok_dump_reg[4]),
      .carry_valid  (tok_valid_reg[5]),
      .carry_first  (tok_first_reg[5]),
      .log2t        (mean_log2t),
      .round_valid  (tok_dump_reg[7]),
      .mean         (mean_li)
  );

  xt_trk_lane_acc u_acc_lq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample       (yq_reg),
      .replica      (late_reg),
      .product_valid(tok_valid_reg[4]),
      .product_first(tok_first_reg[4]),
      .product_dump (tok_dump_reg[4]),
      .carry_valid  (tok_valid_reg[5]),
      .carry_first  (tok_first_reg[5]),
      .log2t        (mean_log2t),
      .round_valid  (tok_dump_reg[7]),
      .mean         (mean_lq)
  );

  // Form the token of this cycle
  wire tok_dump = period_end || (end_slot && count_after != {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_valid_reg <= {DEPTH{1'b0}};
      tok_first_reg <= 5'd0;
      tok_dump_reg  <= {DEPTH{1'b0}};
    end else begin
      tok_valid_reg <= {tok_valid_reg[DEPTH-1:1], accept};
      tok_first_reg <= {tok_first_reg[4:1], accept && count_zero_reg};
      tok_dump_reg  <= {tok_dump_reg[DEPTH-1:1], tok_dump};
    end
  end

  always @(posedge clk) begin
    tok_full_reg <= period_end;
    tok_last_reg <= end_slot;
    tok_first_dump_reg <= first_dump_reg;
    tok_count_reg <= count_after;
    tok_log2t_reg <= log2t_reg;
    tok_fcw_reg <= fcw_reg;
    tok_fcw_before_reg <= fcw_before_reg;
    tok_step_reg <= period_step_reg;
  end

  // Mark the first dump of the slot or pass
  always @(posedge clk) begin
    if (!rst_n) first_dump_reg <= 1'b0;
    else if (start_load) first_dump_reg <= 1'b1;
    else if (tok_dump) first_dump_reg <= 1'b0;
  end

  // Record the dump fields one cycle after the last sample, when the
  // phases show the sample after it. The carrier phase then holds the step
  // that the next period starts with, which the dump leaves out.
  wire [ STEP_W-1:0] next_period_step = tok_full_reg ? period_step_reg : {STEP_W{1'b0}};
  wire [PHASE_W-1:0] dump_cphase = theta_reg - {next_period_step, {(PHASE_W - STEP_W) {1'b0}}};

  always @(posedge clk) begin
    if (tok_dump_reg[1]) begin
      meta_link_reg       <= link_reg;
      meta_full_reg       <= tok_full_reg;
      meta_last_reg       <= tok_last_reg;
      meta_first_dump_reg <= tok_first_dump_reg;
      meta_gen_reg        <= gen_reg;
      meta_count_reg      <= tok_count_reg;
      meta_log2t_reg      <= tok_log2t_reg;
      meta_chip_reg       <= gen_phase;
      meta_frac_reg       <= frac_reg;
      meta_cphase_reg     <= dump_cphase;
      meta_time_reg       <= time_reg;
      meta_fcw_reg        <= tok_fcw_reg;
      meta_fcw_before_reg <= tok_fcw_before_reg;
      meta_step_reg       <= tok_step_reg;
    end
  end

  // Hold the dump until the loop takes it. The means hold with it, because
  // no other dump enters the pipeline before this one has left.
  always @(posedge clk) begin
    if (!rst_n) dump_valid_reg <= 1'b0;
    else if (tok_dump_reg[DEPTH] || end_mark) dump_valid_reg <= 1'b1;
    else if (m_dump_ready) dump_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (tok_dump_reg[DEPTH]) begin
      dump_link_reg   <= meta_link_reg;
      dump_full_reg   <= meta_full_reg;
      dump_last_reg   <= meta_last_reg;
      dump_first_reg  <= meta_first_dump_reg;
      dump_gen_reg    <= meta_gen_reg;
      dump_count_reg  <= meta_count_reg;
      dump_log2t_reg  <= meta_log2t_reg;
      dump_chip_reg   <= meta_chip_reg;
      dump_frac_reg   <= meta_frac_reg;
      dump_cphase_reg <= meta_cphase_reg;
      dump_time_reg   <= meta_time_reg;
      dump_fcw_reg    <= meta_fcw_reg;
      dump_fcw_before_reg <= meta_fcw_before_reg;
      dump_step_reg   <= meta_step_reg;
    end else if (end_mark) begin
      dump_full_reg  <= 1'b0;
      dump_last_reg  <= 1'b1;
      dump_first_reg <= 1'b0;
      dump_count_reg <= {COUNT_W{1'b0}};
      dump_step_reg  <= {STEP_W{1'b0}};
    end
  end

  wire lane_bit = (LANE != 0);

  assign m_dump_valid = dump_valid_reg;
  // Widen the link to its dump field
  reg [`XT_LINK_W-1:0] dump_link;

  always @(*) begin
    dump_link = {`XT_LINK_W{1'b0}};
    dump_link[LINK_W-1:0] = dump_link_reg;
  end

  assign m_dump = {
    dump_step_reg,
    dump_fcw_before_reg,
    dump_fcw_reg,
    dump_first_reg,
    dump_gen_reg,
    dump_time_reg,
    dump_cphase_reg,
    dump_frac_reg,
    dump_chip_reg,
    mean_lq,
    mean_li,
    mean_pq,
    mean_pi,
    mean_eq,
    mean_ei,
    dump_log2t_reg,
    dump_count_reg,
    dump_last_reg,
    dump_full_reg,
    lane_bit,
    dump_link
  };

  // Wait for the write of each pass dump before the next period
  always @(posedge clk) begin
    if (!rst_n || !PASS) wait_written_reg <= 1'b0;
    else if (tok_dump) wait_written_reg <= 1'b1;
    else if (dump_written) wait_written_reg <= 1'b0;
  end

  // Note that the slot has passed its first period
  always @(posedge clk) begin
    if (!rst_n || start_load) past_first_reg <= 1'b0;
    else if (period_end) past_first_reg <= 1'b1;
  end

  // Take a sample that closes a dump only when nothing else is in flight,
  // and a sample that starts a period from the third on only once the
  // answer for it is there. Both stalls are absorbed upstream.
  wire busy = (|tok_valid_reg) || (|tok_dump_reg) || dump_valid_reg || wait_written_reg;
  wire closing = near_end_reg || s_last;
  wire answer_due = near_end_reg && past_first_reg && !next_match_reg;

  assign dump_free = !(|tok_dump_reg) && !dump_valid_reg;
  assign idle = (state_reg == STATE_IDLE) && !busy;
  assign s_ready = running && !wait_written_reg && (!closing || (dump_free && !answer_due));

endmodule
