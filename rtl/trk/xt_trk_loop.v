// Loop processor
`include "xt_defs.vh"

module xt_trk_loop #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // dumps of both lanes
    input  wire [                    1:0] s_dump_valid,
    output wire [                    1:0] s_dump_ready,
    input  wire [       2*`XT_DUMP_W-1:0] s_dump,
    output wire [              LINKS-1:0] pending,
    output wire                           ho_written,
    // context store
    output wire [             LINK_W-1:0] ctx_rd_link,
    input  wire [          `XT_CTX_W-1:0] ctx_rd_data,
    output wire                           ctx_wr_valid,
    output wire [             LINK_W-1:0] ctx_wr_link,
    output wire [          `XT_CTX_W-1:0] ctx_wr_data,
    input  wire                           ctx_wr_taken,
    // committed settings
    input  wire [LINKS*`XT_TRK_CFG_W-1:0] trk_cfg,
    // answer to the lane
    output wire                           m_upd_valid,
    output wire                           m_upd_lane,
    output wire [          `XT_UPD_W-1:0] m_upd,
    // lock loss, once the store has taken the write
    output wire                           lost_pulse
);

  localparam DUMP_W = `XT_DUMP_W;
  localparam CTX_W = `XT_CTX_W;
  localparam CFG_W = `XT_TRK_CFG_W;
  localparam LANE_HANDOFF = 1'b1;
  localparam RATE_W = `XT_TRK_RATE_W;
  localparam STATE_W = `XT_TSTATE_W;
  localparam COUNT_W = `XT_TRK_COUNT_W;
  localparam TIME_W = `XT_TIME_W;
  localparam SKIP_W = `XT_TRK_SKIP_W;
  localparam PHASE_STEP_W = `XT_TRK_STEP_W;
  localparam ALU_W = 38;
  localparam SHIFT_W = 7;
  localparam MAG_W = 35;
  localparam ANGLE_W = 16;
  localparam PHASE_ERR_W = 15;
  localparam Q_W = 16;
  localparam LOG_W = 10;
  localparam EXP_W = 6;
  localparam HALF_TIME_W = TIME_W / 2;
  localparam [PHASE_ERR_W:0] GATE_PHI = 16'd12288;
  localparam [SKIP_W-1:0] SKIP_MAX = {SKIP_W{1'b1}};
  localparam FREQ_MAG_W = 33;
  localparam PAIRS_W = 5;
  localparam [PAIRS_W-1:0] BLOCK_PAIRS = `XT_TRK_BLOCK_PAIRS;

  // Processing steps
  `include "xt_trk_loop_steps.vh"

  // Processor
  reg [STEP_W-1:0] step_reg;
  reg phase_reg;
  reg [1:0] count_reg;
  reg [LINK_W-1:0] link_reg;
  reg [CTX_W-1:0] ctx_reg;
  reg [CFG_W-1:0] cfg_reg;
  reg [ANGLE_W-1:0] angle_reg;
  reg [MAG_W-1:0] prompt_reg;
  reg signed [ALU_W-1:0] scratch_reg;
  reg signed [ALU_W-1:0] sig_diff_reg;
  reg signed [PHASE_ERR_W-1:0] phi_reg;
  reg signed [PHASE_ERR_W-1:0] dphi_reg;
  reg [HALF_TIME_W-1:0] elapsed_low_reg;
  reg [HALF_TIME_W-1:0] elapsed_high_reg;
  reg borrow_reg;
  reg [3:0] count_exp_reg;
  reg [EXP_W-1:0] elapsed_exp_reg;
  reg [4:0] base_shift_reg;
  reg [EXP_W-1:0] gap_reg;
  reg [SHIFT_W-1:0] integrator_shift_reg;
  reg take_reg;
  reg [LOG_W-1:0] log_sig_reg;
  reg [LOG_W-1:0] log_dev_reg;
  reg fell_reg;
  reg closed_reg;
  reg lost_reg;
  reg lost_check_reg;
  reg [3:0] log2t_reg;

  // Frequency measurement and the answer of a full dump
  reg [31:0] pll_old_reg;
  reg signed [ALU_W-1:0] meas_reg;
  reg [FREQ_MAG_W-1:0] freq_mag_reg;
  reg [31:0] fcw_reg;
  reg [RATE_W-1:0] rate_reg;

  // Dump queue
  wire head_ready;
  wire head_lane;
  wire [DUMP_W-1:0] head;
  wire take_dump = (step_reg == ST_IDLE) && head_ready;
  wire write_now;

  xt_trk_loop_queue #(
      .LINKS (LINKS),
      .LINK_W(LINK_W)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_dump_valid(s_dump_valid),
      .s_dump_ready(s_dump_ready),
      .s_dump      (s_dump),
      .pending     (pending),
      .m_valid     (head_ready),
      .m_lane      (head_lane),
      .m_dump      (head),
      .take        (take_dump),
      .done        (write_now)
  );

  wire [`XT_LINK_W-1:0] head_link_field = head[`XT_DUMP_LINK];
  wire [LINK_W-1:0] head_link = head_link_field[LINK_W-1:0];
  wire head_full = head[`XT_DUMP_FULL];
  wire head_last = head[`XT_DUMP_LAST];
  wire head_first = head[`XT_DUMP_FIRST];
  wire [COUNT_W-1:0] head_count = head[`XT_DUMP_COUNT];
  wire [TIME_W-1:0] head_time = head[`XT_DUMP_TIME];
  wire unused_head_lane = head[`XT_DUMP_LANE];

  // Context and settings fields
  wire [3:0] log2t = head[`XT_DUMP_LOG2T];
  wire [3:0] cfg_ki = cfg_reg[`XT_TCFG_KI];
  wire [3:0] cfg_ks = cfg_reg[`XT_TCFG_KS];
  wire [31:0] cfg_aid = cfg_reg[`XT_TCFG_AID];
  wire [15:0] cfg_cn0_thr = cfg_reg[`XT_TCFG_CN0_THR];
  wire [15:0] cfg_cn0_pull = cfg_reg[`XT_TCFG_CN0_PULL];
  wire [7:0] cfg_lock_count = cfg_reg[`XT_TCFG_LOCK_COUNT];
  wire [3:0] cfg_min_shift = cfg_reg[`XT_TCFG_MIN_SHIFT];
  wire [STATE_W-1:0] old_state = ctx_reg[`XT_CTX_STATE];
  wire angle_valid = ctx_reg[`XT_CTX_ANGLE_VALID];
  wire sig_valid = ctx_reg[`XT_CTX_SIG_VALID];
  wire coarse = ctx_reg[`XT_CTX_COARSE];
  wire gate = ctx_reg[`XT_CTX_GATE];
  wire [3:0] sched = ctx_reg[`XT_CTX_SCHED];
  wire [SKIP_W-1:0] skipped = ctx_reg[`XT_CTX_SKIPPED];

  // Leave out a dump of fewer than 2^(t - min_shift) samples
  // The settings are latched in the read step, so the test is ready with the context.
  wire [3:0] short_shift = (log2t > cfg_min_shift) ? log2t - cfg_min_shift : 4'd0;
  wire dump_left_out = (head_count >> short_shift) == {COUNT_W{1'b0}};
  wire dump_taken = !dump_left_out;

  // An end mark carries no samples and only closes the block
  wire end_mark = head_count == {COUNT_W{1'b0}};

  // Discriminator terms
  wire error_done;
  wire [Q_W-1:0] code_error;
  wire [PHASE_ERR_W:0] phi_magnitude = phi_reg[PHASE_ERR_W-1] ?
      -{phi_reg[PHASE_ERR_W-1], phi_reg} : {1'b0, phi_reg};
  wire [PHASE_STEP_W-1:0] phi_word = {phi_reg[PHASE_ERR_W-1], phi_reg};

  // Settle a live slot without a gap from its third dump, once its first answer has taken effect
  // A slot after a gap is never settled, so its integrator moves by the slot-rate term and the FLL
  // alone. One flag pair serves every link, because the live dumps reach the processor in slot
  // order and the first dump of each slot loads it.
  reg settle_wait_reg;
  reg gapped_reg;
  wire live_dump = (head_lane != LANE_HANDOFF);
  wire live_first = live_dump && head_first;
  wire head_settled = live_dump && !head_first && !gapped_reg && !settle_wait_reg;

  // Measure the frequency between two full dumps of one run, in every state
  wire pair_dump = angle_valid && !head_first && head_full;

  // Make a live slot's first dump after a gap the slot-rate measurement
  wire slot_rate = live_first && (gap_reg != {EXP_W{1'b0}});

  // Feed the integrator from the pass, from a live slot's first dump without a gap or inside the
  // gate within 3/16 cycle, and from every settled live dump
  wire use_integrator = (head_lane == LANE_HANDOFF) ||
      (live_first && (gap_reg == {EXP_W{1'b0}} || (gate && phi_magnitude < GATE_PHI))) ||
      head_settled;

  // Step the slot-rate schedule, or restart it when the gate shuts
  wire [4:0] sched_raised = {1'b0, sched} + 5'd1;
  wire [3:0] sched_next = (sched_raised > {1'b0, cfg_ks}) ? cfg_ks : sched_raised[3:0];

  // Start the C/N0 filters again at the first live dump after a pass
  // The pass correlates 4-bit samples without gaps, so its level does not carry over to the slots.
  wire live_restart = live_dump && coarse;
  wire filters_restart = !sig_valid || live_restart;

  // Set the level alone on a slot's first full dump
  wire level_only = filters_restart || head_first;

  // Live block update
  wire [31:0] block_total;
  wire [PAIRS_W-1:0] block_pairs;
  wire [PHASE_STEP_W-1:0] block_pending;
  wire [31:0] recip;
  wire scale_one;
  wire [3:0] slots_next;
  wire gate_next;
  wire carrier_lock_next;
  wire [7:0] carrier_count_next;
  wire alu_write;
  wire signed [ALU_W-1:0] alu_result;
  wire block_clear = (step_reg == ST_LATCH) && live_first;
  wire block_open = (step_reg == ST_DPHI_STEP) && live_first;
  wire block_end = (step_reg == ST_BLOCK_GATE);
  wire block_add = alu_write && (step_reg == ST_TOTAL);
  wire pending_add = alu_write && (step_reg == ST_PENDING);
  wire spreading = (step_reg == ST_SPREAD);

  xt_trk_loop_block u_block (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (block_clear),
      .open              (block_open),
      .total_write       (block_add),
      .pending_write     (pending_add),
      .close_step        (block_end),
      .spreading         (spreading),
      .sum               (alu_result[31:0]),
      .pair_dump         (pair_dump),
      .dump_taken        (dump_taken),
      .phi_word          (phi_word),
      .ctx               (ctx_reg),
      .cfg               (cfg_reg),
      .freq_mag          (freq_mag_reg),
      .total             (block_total),
      .pairs             (block_pairs),
      .pending           (block_pending),
      .recip             (recip),
      .scale_one         (scale_one),
      .slots_next        (slots_next),
      .gate_next         (gate_next),
      .carrier_lock_next (carrier_lock_next),
      .carrier_count_next(carrier_count_next)
  );

  // Close the block at the slot end or at its sixteenth pair
  wire block_close = live_dump && (block_pairs != {PAIRS_W{1'b0}}) &&
      (head_last || block_pairs == BLOCK_PAIRS);

  // Vector the prompt mean, and project early minus late on the prompt alongside the filters
  // The head entry holds until the write, which keeps the means steady for the discriminator.
  wire cordic_start = (step_reg == ST_LATCH) && dump_taken;
  wire error_start = (step_reg == ST_LATCH) && dump_taken;

  // Multiply fcw and pll_int by the aiding ratio, or divide the block unless its count is 1
  wire multiply_start = (step_reg == ST_MULTIPLY);
  wire scale_start = (step_reg == ST_MEASURE || spreading) && !scale_one;
  wire [31:0] scale_value = spreading ? scratch_reg[31:0] : block_total;

  // Run the side units of the dump
  wire cordic_ready;
  wire [MAG_W-1:0] cordic_magnitude;
  wire [ANGLE_W-1:0] cordic_angle;
  wire multiply_done;
  wire steady_done;
  wire [32:0] product;
  wire [32:0] steady_aid;
  wire [LOG_W-1:0] log_value;
  wire [EXP_W-1:0] log_exp;
  wire step_ready;
  wire [TIME_W-1:0] elapsed = {elapsed_high_reg, elapsed_low_reg};

  xt_trk_loop_side #(
      .MAG_W  (MAG_W),
      .ANGLE_W(ANGLE_W),
      .Q_W    (Q_W),
      .LOG_W  (LOG_W),
      .EXP_W  (EXP_W)
  ) u_side (
      .clk             (clk),
      .rst_n           (rst_n),
      .step            (step_reg),
      .count           (count_reg),
      .cordic_start    (cordic_start),
      .error_start     (error_start),
      .multiply_start  (multiply_start),
      .scale_start     (scale_start),
      .head            (head),
      .ctx             (ctx_reg),
      .aid             (cfg_aid),
      .fcw             (fcw_reg),
      .scale_value     (scale_value),
      .recip           (recip),
      .elapsed         (elapsed),
      .cordic_ready    (cordic_ready),
      .cordic_magnitude(cordic_magnitude),
      .cordic_angle    (cordic_angle),
      .error_done      (error_done),
      .code_error      (code_error),
      .multiply_done   (multiply_done),
      .steady_done     (steady_done),
      .product         (product),
      .steady_aid      (steady_aid),
      .log_value       (log_value),
      .log_exp         (log_exp),
      .ready           (step_ready)
  );

  // Sign-extend the block sum and the product to the adder width
  wire signed [ALU_W-1:0] total_wide = {{(ALU_W - 32) {block_total[31]}}, block_total};
  wire signed [ALU_W-1:0] product_wide = {{(ALU_W - 33) {product[32]}}, product};

  // Add the operands of each step
  xt_trk_loop_adder #(
      .ALU_W      (ALU_W),
      .SHIFT_W    (SHIFT_W),
      .MAG_W      (MAG_W),
      .ANGLE_W    (ANGLE_W),
      .PHASE_ERR_W(PHASE_ERR_W),
      .Q_W        (Q_W),
      .LOG_W      (LOG_W)
  ) u_adder (
      .clk             (clk),
      .step            (step_reg),
      .phase           (phase_reg),
      .ready           (step_ready),
      .head            (head),
      .ctx             (ctx_reg),
      .cfg             (cfg_reg),
      .live_dump       (live_dump),
      .live_first      (live_first),
      .pair_dump       (pair_dump),
      .level_only      (level_only),
      .filters_restart (filters_restart),
      .borrow          (borrow_reg),
      .take            (take_reg),
      .angle           (angle_reg),
      .prompt          (prompt_reg),
      .phi             (phi_reg),
      .dphi            (dphi_reg),
      .code_error      (code_error),
      .base_shift      (base_shift_reg),
      .integrator_shift(integrator_shift_reg),
      .scratch         (scratch_reg),
      .meas            (meas_reg),
      .sig_diff        (sig_diff_reg),
      .log_sig         (log_sig_reg),
      .log_dev         (log_dev_reg),
      .pll_old         (pll_old_reg),
      .steady_aid      (steady_aid),
      .product         (product),
      .rate            (rate_reg),
      .block_total     (block_total),
      .block_pending   (block_pending),
      .result          (alu_result),
      .write           (alu_write)
  );

  // Pick the step after each adder step
  reg [STEP_W-1:0] alu_next;

  always @(*) begin
    case (step_reg)
      ST_PENDING: alu_next = dump_taken ? ST_GAP_LOW : block_close ? ST_MEASURE : ST_CPHASE;
      ST_MEAS: alu_next = live_dump ? ST_TOTAL : ST_FREQ_DIFF;
      ST_TOTAL: alu_next = ST_PLL_P;
      ST_PLL_P: alu_next = live_dump ? ST_FREQ_ADD : ST_PLL_F;
      ST_FREQ_SUB: alu_next = block_close ? ST_MEASURE : ST_FCW;
      ST_BLOCK_FLL: alu_next = dump_taken ? ST_FCW : ST_CPHASE;
      default: alu_next = step_reg + 1'b1;
    endcase
  end

  // Leave the block for the answer, or for the write of a dump left out
  wire [STEP_W-1:0] after_block = dump_taken ? ST_FCW : ST_CPHASE;

  // Update the code lock detector, on the pull-in threshold outside track
  wire [15:0] code_thr = (old_state == `XT_TSTATE_TRACK) ? cfg_cn0_thr : cfg_cn0_pull;
  wire code_in_lock = $signed(ctx_reg[`XT_CTX_CN0]) >= $signed(code_thr);
  wire code_lock_next;
  wire [7:0] code_count_next;
  wire code_fell;

  xt_trk_lock u_code_lock (
      .lock      (ctx_reg[`XT_CTX_KLOCK]),
      .count     (ctx_reg[`XT_CTX_KCOUNT]),
      .in_lock   (code_in_lock),
      .limit     (cfg_lock_count),
      .lock_next (code_lock_next),
      .count_next(code_count_next),
      .fell      (code_fell)
  );

  // Follow the locks with the state
  // Every dump gets the same rules, including those of a link in state 0 or 4, whose write the
  // store discards. The last dump of a pass settles the state even when it is left out, and a
  // left-out dump that closes a block follows the carrier lock that the block decided.
  wire carrier_lock = ctx_reg[`XT_CTX_CLOCK];
  wire code_lock = ctx_reg[`XT_CTX_KLOCK];
  wire pass_end = head_last && (head_lane == LANE_HANDOFF);
  wire tracked = (old_state == `XT_TSTATE_HANDOFF) || (old_state == `XT_TSTATE_PULL) ||
      (old_state == `XT_TSTATE_TRACK);
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    state_next = old_state;
    if (pass_end) begin
      state_next = code_lock ? `XT_TSTATE_PULL : `XT_TSTATE_LOST;
    end else if ((dump_taken || closed_reg) && old_state != `XT_TSTATE_HANDOFF) begin
      if (fell_reg) state_next = `XT_TSTATE_LOST;
      else if (old_state == `XT_TSTATE_PULL && carrier_lock) state_next = `XT_TSTATE_TRACK;
      else if (old_state == `XT_TSTATE_TRACK && !carrier_lock) state_next = `XT_TSTATE_PULL;
    end
  end

  wire lost_next = tracked && (state_next == `XT_TSTATE_LOST);

  // Give the period of the new state, or keep the pass period on the handoff lane
  wire [3:0] period_log2 = (head_lane == LANE_HANDOFF) ? log2t :
      (state_next == `XT_TSTATE_TRACK) ? cfg_reg[`XT_TCFG_LOG2T] : cfg_reg[`XT_TCFG_LOG2TP];

  // Step through the dump
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg  <= ST_IDLE;
      phase_reg <= 1'b0;
      count_reg <= 2'd0;
      link_reg  <= {LINK_W{1'b0}};
    end else begin
      case (step_reg)
        ST_IDLE: begin
          phase_reg <= 1'b0;
          count_reg <= 2'd0;
          if (take_dump) begin
            step_reg <= ST_READ;
            link_reg <= head_link;
          end
        end
        ST_READ: step_reg <= ST_LATCH;
        ST_LATCH: step_reg <= live_dump ? ST_PENDING : dump_taken ? ST_GAP_LOW : ST_CPHASE;
        ST_LOG_GAP, ST_LOG: begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == 2'd3) step_reg <= step_reg + 1'b1;
        end
        ST_WEIGHT: step_reg <= ST_CORDIC;
        ST_CORDIC: begin
          if (cordic_ready) step_reg <= ST_PHI;
        end
        ST_MEASURE: step_reg <= scale_one ? ST_BLOCK_DIFF : ST_MEASURE_WAIT;
        ST_MEASURE_WAIT: begin
          if (multiply_done) step_reg <= ST_BLOCK_DIFF;
        end
        ST_SPREAD: step_reg <= scale_one ? ST_BLOCK_FREQ : ST_SPREAD_WAIT;
        ST_SPREAD_WAIT: begin
          if (multiply_done) step_reg <= ST_BLOCK_FREQ;
        end
        ST_BLOCK_GATE: step_reg <= gate_next ? after_block : ST_BLOCK_PLL;
        ST_MULTIPLY: step_reg <= head_full ? ST_SIG_DIFF : ST_LOCK;
        ST_LOCK: step_reg <= ST_RATE0;
        ST_STATE: step_reg <= ST_WRITE;
        ST_WRITE: step_reg <= ST_IDLE;
        default: begin
          if (phase_reg || step_ready) phase_reg <= !phase_reg;
          if (phase_reg) step_reg <= alu_next;
        end
      endcase
    end
  end

  // Keep the gap, the exponents and the shifts of the weight
  always @(posedge clk) begin
    if (alu_write && step_reg == ST_GAP_LOW) begin
      elapsed_low_reg <= alu_result[HALF_TIME_W-1:0];
      borrow_reg <= alu_result[ALU_W-1];
    end
    if (alu_write && step_reg == ST_GAP_HIGH) elapsed_high_reg <= alu_result[HALF_TIME_W-1:0];
    if (step_reg == ST_LOG_GAP && count_reg == 2'd2) count_exp_reg <= log_exp[3:0];
    if (step_reg == ST_LOG_GAP && count_reg == 2'd3) elapsed_exp_reg <= log_exp;
    if (step_reg == ST_WEIGHT) begin
      base_shift_reg <= {1'b0, log2t} + {1'b0, log2t - count_exp_reg};
      gap_reg <= (head_first && elapsed_exp_reg > {2'd0, log2t}) ?
          elapsed_exp_reg - {2'd0, log2t} : {EXP_W{1'b0}};
    end
  end

  // Form the integrator shift while the CORDIC runs, and the integrator condition after phi
  always @(posedge clk) begin
    if (step_reg == ST_CORDIC) begin
      integrator_shift_reg <= slot_rate ?
          {2'd0, base_shift_reg} + {1'b0, gap_reg} + {3'd0, sched} :
          {2'd0, base_shift_reg} + {3'd0, cfg_ki};
    end
    if (step_reg == ST_DPHI_STEP) take_reg <= use_integrator;
  end

  // Wait out the second dump of a live slot, and mark a slot after a gap or without a first term
  always @(posedge clk) begin
    if (!rst_n) begin
      settle_wait_reg <= 1'b1;
      gapped_reg <= 1'b1;
    end else if (write_now && live_dump) begin
      if (head_first) begin
        settle_wait_reg <= 1'b1;
        gapped_reg <= dump_left_out || (gap_reg != {EXP_W{1'b0}});
      end else begin
        settle_wait_reg <= 1'b0;
      end
    end
  end

  // Keep the CORDIC and logarithm results
  always @(posedge clk) begin
    if (step_reg == ST_CORDIC && cordic_ready) begin
      angle_reg  <= cordic_angle;
      prompt_reg <= cordic_magnitude;
    end
    if (step_reg == ST_LOG && count_reg == 2'd2) log_sig_reg <= log_value;
    if (step_reg == ST_LOG && count_reg == 2'd3) log_dev_reg <= log_value;
  end

  // Write the adder result
  always @(posedge clk) begin
    if (alu_write) begin
      case (step_reg)
        ST_PHI: phi_reg <= alu_result[PHASE_ERR_W-1:0];
        ST_DPHI: dphi_reg <= alu_result[PHASE_ERR_W-1:0];
        ST_DPHI_STEP, ST_WORDS, ST_WORDS_PLL, ST_HALF: scratch_reg <= alu_result;
        ST_FREQ_DIFF, ST_FREQ_ADD, ST_BLOCK_DIFF: scratch_reg <= alu_result;
        ST_MEAS: meas_reg <= alu_result;
        ST_BLOCK_ABS: freq_mag_reg <= alu_result[FREQ_MAG_W-1:0];
        ST_SIG_DIFF: sig_diff_reg <= alu_result;
        ST_SIG_ABS, ST_DEV_DIFF, ST_CN0_LOG: scratch_reg <= alu_result;
        default: ;
      endcase
    end

    // Keep the block's mean in place of the pair's measurement, and the scaled indicator step
    if (step_reg == ST_MEASURE && scale_one) meas_reg <= total_wide;
    if (step_reg == ST_MEASURE_WAIT && multiply_done) meas_reg <= product_wide;
    if (step_reg == ST_SPREAD_WAIT && multiply_done) scratch_reg <= product_wide;
  end

  // Update the context in place
  always @(posedge clk) begin
    if (step_reg == ST_READ) cfg_reg <= trk_cfg[link_reg*CFG_W+:CFG_W];
    if (step_reg == ST_LATCH) ctx_reg <= ctx_rd_data;
    if (alu_write) begin
      case (step_reg)
        ST_PLL_P, ST_PLL_F, ST_BLOCK_PLL: ctx_reg[`XT_CTX_PLL_INT] <= alu_result[31:0];
        ST_FREQ, ST_FREQ_SUB, ST_BLOCK_FREQ, ST_BLOCK_FLL:
        ctx_reg[`XT_CTX_FREQ] <= alu_result[31:0];
        ST_RATE0: ctx_reg[`XT_CTX_RATE0] <= alu_result[RATE_W-1:0];
        ST_SIG: ctx_reg[`XT_CTX_SIG] <= alu_result[35:0];
        ST_DEV: ctx_reg[`XT_CTX_DEV] <= alu_result[35:0];
        ST_CN0: ctx_reg[`XT_CTX_CN0] <= alu_result[15:0];
        ST_CPHASE: ctx_reg[`XT_CTX_CPHASE] <= alu_result[31:0];
        default: ;
      endcase
    end

    // Step the slot-rate schedule, or shut the gate on a carried phase past 3/16 cycle
    if (alu_write && step_reg == ST_PLL_P && slot_rate) begin
      if (take_reg) begin
        ctx_reg[`XT_CTX_SCHED] <= sched_next;
      end else if (gate) begin
        ctx_reg[`XT_CTX_GATE]  <= 1'b0;
        ctx_reg[`XT_CTX_SCHED] <= 4'd0;
      end
    end

    // Count the block, move the gate and decide carrier lock
    if (step_reg == ST_BLOCK_GATE) begin
      ctx_reg[`XT_CTX_SLOTS]  <= slots_next;
      ctx_reg[`XT_CTX_GATE]   <= gate_next;
      ctx_reg[`XT_CTX_CLOCK]  <= carrier_lock_next;
      ctx_reg[`XT_CTX_CCOUNT] <= carrier_count_next;
      if (gate && !gate_next) ctx_reg[`XT_CTX_SCHED] <= 4'd0;
    end

    if (step_reg == ST_LOCK && head_full) begin
      ctx_reg[`XT_CTX_KLOCK]  <= code_lock_next;
      ctx_reg[`XT_CTX_KCOUNT] <= code_count_next;
    end
    if (step_reg == ST_STATE) begin
      ctx_reg[`XT_CTX_CHIP]  <= head[`XT_DUMP_CHIP];
      ctx_reg[`XT_CTX_FRAC]  <= head[`XT_DUMP_FRAC];
      ctx_reg[`XT_CTX_TIME]  <= head_time;
      ctx_reg[`XT_CTX_STATE] <= state_next;
      ctx_reg[`XT_CTX_GEN]   <= head[`XT_DUMP_GEN];
      if (!end_mark) ctx_reg[`XT_CTX_ANGLE_VALID] <= dump_taken;
      if (dump_taken) ctx_reg[`XT_CTX_ANGLE] <= angle_reg;
      if (head_full) ctx_reg[`XT_CTX_SIG_VALID] <= 1'b1;
      if (dump_left_out && !end_mark && skipped != SKIP_MAX) begin
        ctx_reg[`XT_CTX_SKIPPED] <= skipped + 1'b1;
      end
      if (live_dump) ctx_reg[`XT_CTX_COARSE] <= 1'b0;

      // Leave a pass without carrier lock, to be earned again across the slot gaps
      if (pass_end && code_lock) begin
        ctx_reg[`XT_CTX_CLOCK]  <= 1'b0;
        ctx_reg[`XT_CTX_CCOUNT] <= 8'd0;
      end
    end
  end

  // Keep the integrator as read and the answer of a full dump
  always @(posedge clk) begin
    if (step_reg == ST_LATCH) pll_old_reg <= ctx_rd_data[`XT_CTX_PLL_INT];
    if (alu_write && step_reg == ST_FCW) fcw_reg <= alu_result[31:0];
    if (alu_write && (step_reg == ST_RATE_AID || step_reg == ST_RATE_DLL))
      rate_reg <= alu_result[RATE_W-1:0];
  end

  // Hold the outcome for the write
  always @(posedge clk) begin
    if (step_reg == ST_LATCH) begin
      fell_reg   <= 1'b0;
      closed_reg <= 1'b0;
    end
    if (step_reg == ST_LOCK) fell_reg <= code_fell && head_full;
    if (step_reg == ST_BLOCK_GATE) closed_reg <= 1'b1;
    if (step_reg == ST_STATE) begin
      lost_reg  <= lost_next;
      log2t_reg <= period_log2;
    end
  end

  // Write the context and answer a full dump
  // The step register still shows the write in the first cycle of a reset, so the pulses are
  // held low by the reset itself and nothing leaves the processor while it is in reset.
  assign write_now = (step_reg == ST_WRITE) && rst_n;

  assign ctx_rd_link = link_reg;
  assign ctx_wr_valid = write_now;
  assign ctx_wr_link = link_reg;
  assign ctx_wr_data = ctx_reg;
  assign m_upd_valid = write_now && head_full;
  assign m_upd_lane = head_lane;

  // Widen the link to its answer field
  reg [`XT_LINK_W-1:0] upd_link;

  always @(*) begin
    upd_link = {`XT_LINK_W{1'b0}};
    upd_link[LINK_W-1:0] = link_reg;
  end

  // Answer a live slot's first dump with its phase step
  wire [PHASE_STEP_W-1:0] answer_step = live_first ? phi_word : {PHASE_STEP_W{1'b0}};

  assign m_upd = {answer_step, log2t_reg, fcw_reg, rate_reg, upd_link};
  assign ho_written = write_now && (head_lane == LANE_HANDOFF);

  // Report a loss in the cycle after a write that the store took
  // A stop or a handoff of the link since the dump's lane run started leaves the write untaken.
  always @(posedge clk) begin
    if (!rst_n) lost_check_reg <= 1'b0;
    else lost_check_reg <= write_now && lost_reg && ctx_wr_taken;
  end

  assign lost_pulse = lost_check_reg && rst_n;

endmodule
