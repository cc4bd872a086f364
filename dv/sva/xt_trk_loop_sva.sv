// Loop processor checker
`include "xt_defs.vh"

module xt_trk_loop_sva #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire        [             1:0] s_dump_valid,
    input wire        [             1:0] s_dump_ready,
    input wire        [2*`XT_DUMP_W-1:0] s_dump,
    input wire        [       LINKS-1:0] pending,
    input wire                           ho_written,
    input wire        [      LINK_W-1:0] ctx_rd_link,
    input wire        [   `XT_CTX_W-1:0] ctx_rd_data,
    input wire                           ctx_wr_valid,
    input wire        [      LINK_W-1:0] ctx_wr_link,
    input wire        [   `XT_CTX_W-1:0] ctx_wr_data,
    input wire                           ctx_wr_taken,
    input wire                           m_upd_valid,
    input wire                           m_upd_lane,
    input wire        [   `XT_UPD_W-1:0] m_upd,
    input wire                           lost_pulse,
    input wire                           take_dump,
    input wire                           head_lane,
    input wire                           dump_left_out,
    input wire                           error_start,
    input wire                           error_done,
    input wire                           multiply_start,
    input wire                           scale_start,
    input wire                           multiply_done,
    input wire                           steady_done,
    input wire signed [            31:0] block_total,
    input wire        [             4:0] block_pairs,
    input wire signed [            15:0] block_pending
);

  localparam LANES = 2;
  localparam LANE_LIVE = 0;
  localparam LANE_HANDOFF = 1;
  localparam SHADOW = 4;
  localparam LATENCY = `XT_TRK_LOOP_LATENCY;
  localparam PHASE_W = 105;
  localparam AGE_W = 12;
  localparam ERROR_LATENCY = 40;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam STEP_W = `XT_TRK_STEP_W;
  localparam [4:0] BLOCK_PAIRS = `XT_TRK_BLOCK_PAIRS;
  localparam [3:0] SLOTS_MAX = `XT_TRK_SLOTS_MAX;

  function automatic [PHASE_W-1:0] dump_phases(input [`XT_DUMP_W-1:0] dump);
    dump_phases = {dump[`XT_DUMP_TIME], dump[`XT_DUMP_FRAC], dump[`XT_DUMP_CHIP]};
  endfunction

  function automatic [2:0] capacity(input integer lane);
    capacity = (lane == LANE_LIVE) ? `XT_TRK_LIVE_ENTRIES : `XT_TRK_HO_ENTRIES;
  endfunction

  wire [PHASE_W-1:0] write_phases = {
    ctx_wr_data[`XT_CTX_TIME], ctx_wr_data[`XT_CTX_FRAC], ctx_wr_data[`XT_CTX_CHIP]
  };

  // Shadow of each lane's entries in arrival order
  reg [`XT_DUMP_W-1:0] entry_reg[LANES][SHADOW];
  reg [AGE_W-1:0] arrival_age_reg[LANES][SHADOW];
  reg [2:0] count_reg[LANES];
  reg busy_reg;
  reg served_lane_reg;
  reg [AGE_W-1:0] service_reg;

  wire [1:0] accept = s_dump_valid & s_dump_ready;
  wire [`XT_DUMP_W-1:0] offered[LANES];
  assign offered[LANE_LIVE] = s_dump[LANE_LIVE*`XT_DUMP_W+:`XT_DUMP_W];
  assign offered[LANE_HANDOFF] = s_dump[LANE_HANDOFF*`XT_DUMP_W+:`XT_DUMP_W];

  wire [`XT_DUMP_W-1:0] served = entry_reg[served_lane_reg][0];
  wire [2:0] served_count = count_reg[served_lane_reg];
  wire served_full = served[`XT_DUMP_FULL];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) count_reg[lane] <= 3'd0;
      busy_reg <= 1'b0;
      served_lane_reg <= 1'b0;
      service_reg <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        automatic
        logic
        pop = ctx_wr_valid && busy_reg && served_lane_reg == lane && count_reg[lane] != 0;
        automatic logic [2:0] place = count_reg[lane] - {2'd0, pop};
        for (int i = 0; i < SHADOW; i++) begin
          if (pop && i + 1 < SHADOW) begin
            entry_reg[lane][i] <= entry_reg[lane][i+1];
            arrival_age_reg[lane][i] <= (arrival_age_reg[lane][i+1] == AGE_MAX) ? AGE_MAX :
                arrival_age_reg[lane][i+1] + 1'b1;
          end else if (arrival_age_reg[lane][i] != AGE_MAX) begin
            arrival_age_reg[lane][i] <= arrival_age_reg[lane][i] + 1'b1;
          end
        end
        if (accept[lane] && place < SHADOW) begin
          entry_reg[lane][place] <= offered[lane];
          arrival_age_reg[lane][place] <= '0;
        end
        count_reg[lane] <= (place + {2'd0, accept[lane]} > SHADOW) ? SHADOW[2:0] :
            place + {2'd0, accept[lane]};
      end
      if (take_dump) begin
        busy_reg <= 1'b1;
        served_lane_reg <= head_lane;
        service_reg <= '0;
      end else if (ctx_wr_valid) begin
        busy_reg <= 1'b0;
      end else if (service_reg != AGE_MAX) begin
        service_reg <= service_reg + 1'b1;
      end
    end
  end

  // Links the shadow holds
  reg [LINKS-1:0] shadow_links;
  always @(*) begin
    shadow_links = {LINKS{1'b0}};
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < SHADOW; i++) begin
        if (i < count_reg[lane]) shadow_links[entry_reg[lane][i][`XT_DUMP_LINK]] = 1'b1;
      end
      if (s_dump_valid[lane]) shadow_links[offered[lane][`XT_DUMP_LINK]] = 1'b1;
    end
  end

  // Hold an offered dump until it is taken, and take it only into a free entry
  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      a_dump_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_dump_valid[lane] && !s_dump_ready[lane] |=>
          s_dump_valid[lane] && $stable(
          s_dump[lane*`XT_DUMP_W+:`XT_DUMP_W]
      ));

      a_dump_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_dump_ready[lane] == (count_reg[lane] < capacity(
          lane
      )));

      a_dump_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_dump_valid[lane] |-> offered[lane][`XT_DUMP_LANE] == lane);

      a_arrival_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          count_reg[lane] != 0 |-> arrival_age_reg[lane][0] < LATENCY);
    end
  endgenerate

  // Serve live dumps first, one at a time
  a_take_has_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_dump |-> !busy_reg && (count_reg[LANE_LIVE] != 0 || count_reg[LANE_HANDOFF] != 0));

  a_live_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_dump |-> head_lane == (count_reg[LANE_LIVE] == 0));

  a_take_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_reg && (count_reg[LANE_LIVE] != 0 || count_reg[LANE_HANDOFF] != 0) |-> take_dump);

  a_service_latency :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg |-> service_reg < LATENCY);

  // Keep pending in step with the queue
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending == shadow_links);

  // Write once per dump, from the head of the lane served
  a_write_has_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> busy_reg && served_count != 0);

  a_write_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> ctx_wr_link == served[`XT_DUMP_LINK]);

  a_write_phases :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |-> write_phases == dump_phases(
      served
  ));

  a_write_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> ctx_wr_data[`XT_CTX_GEN] == served[`XT_DUMP_GEN]);

  a_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |=> !ctx_wr_valid);

  a_read_link :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |-> ctx_rd_link == ctx_wr_link);

  a_taken_write :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_taken |-> ctx_wr_valid);

  // Tell the handoff lane when its dump is done
  a_ho_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_written == (ctx_wr_valid && served_lane_reg == LANE_HANDOFF));

  // Answer full dumps only, to the lane that sent them
  a_answer_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid == (ctx_wr_valid && busy_reg && served_full));

  a_answer_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid |-> m_upd_lane == served_lane_reg &&
      m_upd[`XT_UPD_LINK] == served[`XT_DUMP_LINK]);

  a_answer_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid |-> m_upd[`XT_UPD_LOG2T] >= `XT_TRK_LOG2TP_MIN);

  // Leave out only short dumps
  a_full_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && served_full |-> !dump_left_out);

  // Send nothing while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !ctx_wr_valid && !m_upd_valid && !lost_pulse && !ho_written);

  // Keep the context the processor read, two cycles after the take
  reg [`XT_CTX_W-1:0] read_ctx_reg;
  reg [1:0] read_delay_reg;

  always @(posedge clk) begin
    read_delay_reg <= {read_delay_reg[0], take_dump && rst_n};
    if (read_delay_reg[1]) read_ctx_reg <= ctx_rd_data;
  end

  wire [`XT_TSTATE_W-1:0] read_state = read_ctx_reg[`XT_CTX_STATE];
  wire [`XT_TRK_SKIP_W-1:0] read_skipped = read_ctx_reg[`XT_CTX_SKIPPED];
  wire read_tracked = read_state == `XT_TSTATE_HANDOFF || read_state == `XT_TSTATE_PULL ||
      read_state == `XT_TSTATE_TRACK;

  // Keep the angle for the FLL after every dump the loops take
  wire served_end_mark = served[`XT_DUMP_COUNT] == '0;

  a_angle_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> ctx_wr_data[`XT_CTX_ANGLE_VALID] ==
      (served_end_mark ? read_ctx_reg[`XT_CTX_ANGLE_VALID] : !dump_left_out));

  wire pass_end = served_lane_reg == LANE_HANDOFF && served[`XT_DUMP_LAST];

  // Shadow the live block's pairs, cleared by a slot's first dump and by a closing block
  reg [4:0] pairs_reg;
  wire served_live = served_lane_reg == LANE_LIVE;
  wire served_first = served[`XT_DUMP_FIRST];
  wire read_pair = read_ctx_reg[`XT_CTX_ANGLE_VALID] && !served_first && served_full;
  wire [4:0] pairs_counted = served_first ? 5'd0 : pairs_reg + {4'd0, read_pair};
  wire block_closes = served_live && pairs_counted != 5'd0 &&
      (served[`XT_DUMP_LAST] || pairs_counted == BLOCK_PAIRS);

  always @(posedge clk) begin
    if (!rst_n) pairs_reg <= 5'd0;
    else if (ctx_wr_valid && busy_reg && served_live)
      pairs_reg <= block_closes ? 5'd0 : pairs_counted;
  end

  // Keep the frequency indicator plus the integrator where neither a pass pair nor a block moved it
  // Every integrator step is taken from the indicator as well, so only a measurement moves the sum.
  wire [31:0] read_sum = read_ctx_reg[`XT_CTX_FREQ] + read_ctx_reg[`XT_CTX_PLL_INT];
  wire [31:0] write_sum = ctx_wr_data[`XT_CTX_FREQ] + ctx_wr_data[`XT_CTX_PLL_INT];
  wire measured = (read_pair && !served_live) || block_closes;

  a_freq_follows_integrator :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && !measured |-> write_sum == read_sum);

  // Follow the processor's pairs, never above a block
  a_pairs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) block_pairs <= BLOCK_PAIRS);

  a_pairs_between_dumps :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_reg |-> block_pairs == pairs_reg && block_pairs < BLOCK_PAIRS);

  // Clear the block at the first live dump, which is never a pair
  a_first_clears_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && served_live && served_first |->
      block_pairs == 5'd0 && block_total == 32'd0);

  a_empty_block_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_reg && block_pairs == 5'd0 |-> block_total == 32'd0);

  // Leave the block alone on the pass
  wire [52:0] block_now = {block_total, block_pairs, block_pending};
  reg  [52:0] block_before_reg;

  always @(posedge clk) block_before_reg <= block_now;

  a_pass_keeps_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_reg && !served_live |-> block_now == block_before_reg);

  // Count a slot per closing block, and move the gate, schedule and carrier lock only there,
  // at a slot-rate dump or at the end of the pass
  wire [3:0] read_slots = read_ctx_reg[`XT_CTX_SLOTS];
  wire [3:0] counted_slots = (read_slots == SLOTS_MAX) ? SLOTS_MAX : read_slots + 4'd1;

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg |->
      ctx_wr_data[`XT_CTX_SLOTS] == (block_closes ? counted_slots : read_slots));

  // Close an open block at every slot end, an end mark included
  a_slot_end_closes_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && served_live && served[`XT_DUMP_LAST] |->
      block_pairs == 5'd0 && block_total == 32'd0 &&
      (pairs_counted == 5'd0 || ctx_wr_data[`XT_CTX_SLOTS] == counted_slots));

  a_gate_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && !block_closes && !(served_live && served_first && !dump_left_out)
      |-> ctx_wr_data[`XT_CTX_GATE] == read_ctx_reg[`XT_CTX_GATE] &&
      ctx_wr_data[`XT_CTX_SCHED] == read_ctx_reg[`XT_CTX_SCHED]);

  a_gate_opens_per_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && !block_closes |->
      !(ctx_wr_data[`XT_CTX_GATE] && !read_ctx_reg[`XT_CTX_GATE]));

  a_carrier_lock_per_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && !block_closes && !pass_end |->
      ctx_wr_data[`XT_CTX_CLOCK] == read_ctx_reg[`XT_CTX_CLOCK] &&
      ctx_wr_data[`XT_CTX_CCOUNT] == read_ctx_reg[`XT_CTX_CCOUNT]);

  // Shadow the step that the lane has not applied yet
  // A slot's first dump clears it and, when the loops take it, sets it to that dump's phase error,
  // fold(a + step), with the angle a that the dump writes.
  reg [STEP_W-1:0] pending_shadow_reg;
  wire [STEP_W-1:0] served_step = served[`XT_DUMP_STEP];
  wire [STEP_W-1:0] opened = ctx_wr_data[`XT_CTX_ANGLE] + served_step;
  wire [STEP_W-1:0] pending_next = !served_first ? pending_shadow_reg - served_step :
      dump_left_out ? -served_step : {opened[STEP_W-2], opened[STEP_W-2:0]};

  always @(posedge clk) begin
    if (!rst_n) pending_shadow_reg <= '0;
    else if (ctx_wr_valid && busy_reg && served_live) pending_shadow_reg <= pending_next;
  end

  a_pending_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_reg |-> block_pending == pending_shadow_reg);

  // Write the carrier phase with the pending step on the live lane
  wire [31:0] expected_cphase = served[`XT_DUMP_CPHASE] +
      (served_live ? {pending_next, 16'd0} : 32'd0);

  a_write_cphase :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg |-> ctx_wr_data[`XT_CTX_CPHASE] == expected_cphase);

  // Answer a phase step only to a live slot's first dump
  a_answer_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid && busy_reg |->
      m_upd[`XT_UPD_STEP] == ((served_live && served_first) ? pending_next : '0));

  // Report a loss exactly for a taken write that moves a tracked link to state 4
  reg wrote_loss_reg;

  always @(posedge clk) begin
    wrote_loss_reg <= rst_n && ctx_wr_valid && ctx_wr_taken &&
        ctx_wr_data[`XT_CTX_STATE] == `XT_TSTATE_LOST && read_tracked;
  end

  a_lost :
  assert property (@(posedge clk) disable iff (!rst_n) lost_pulse == wrote_loss_reg);

  // Count the dumps left out, saturating
  a_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> ctx_wr_data[`XT_CTX_SKIPPED] ==
      ((dump_left_out && !served_end_mark && read_skipped != '1) ? read_skipped + 1'b1 : read_skipped));

  // Change only the phases, time and marks for a dump left out
  // The last dump of a pass also settles the state and the carrier lock.
  // A left-out dump that closes a block also moves the indicator, the integrator, the gate and
  // the carrier lock, and the state after them.
  function automatic [`XT_CTX_W-1:0] loop_fields(input [`XT_CTX_W-1:0] ctx, input settled,
                                                 input block);
    loop_fields = ctx;
    loop_fields[`XT_CTX_CHIP] = '0;
    loop_fields[`XT_CTX_FRAC] = '0;
    loop_fields[`XT_CTX_CPHASE] = '0;
    loop_fields[`XT_CTX_TIME] = '0;
    loop_fields[`XT_CTX_ANGLE_VALID] = 1'b0;
    loop_fields[`XT_CTX_SKIPPED] = '0;
    loop_fields[`XT_CTX_GEN] = '0;
    loop_fields[`XT_CTX_COARSE] = 1'b0;
    if (settled || block) begin
      loop_fields[`XT_CTX_STATE]  = '0;
      loop_fields[`XT_CTX_CLOCK]  = 1'b0;
      loop_fields[`XT_CTX_CCOUNT] = '0;
    end
    if (block) begin
      loop_fields[`XT_CTX_PLL_INT] = '0;
      loop_fields[`XT_CTX_FREQ] = '0;
      loop_fields[`XT_CTX_SLOTS] = '0;
      loop_fields[`XT_CTX_GATE] = 1'b0;
      loop_fields[`XT_CTX_SCHED] = '0;
    end
  endfunction

  a_left_out_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && dump_left_out |->
      loop_fields(
      ctx_wr_data, pass_end, block_closes
  ) == loop_fields(
      read_ctx_reg, pass_end, block_closes
  ));

  // Print the cycles of every dump from its take to its write
  reg print_cycles;
  initial print_cycles = $test$plusargs("trk_loop_cycles");

  always @(posedge clk) begin
    if (rst_n && ctx_wr_valid && busy_reg && print_cycles) begin
      $display("trk_loop_cycles: link %0d, %0s lane, %0s%0s%0s%0s, ", served[`XT_DUMP_LINK],
               served_lane_reg ? "handoff" : "live", served_full ? "full" : "short",
               served[`XT_DUMP_FIRST] ? ", first" : "", dump_left_out ? ", left out" : "",
               block_closes ? ", block" : "", "count %0d: %0d cycles, %0d from arrival",
               served[`XT_DUMP_COUNT], service_reg + 1'b1,
               arrival_age_reg[served_lane_reg][0] + 1'b1);
    end
  end

  // Start the code discriminator once per dump the loops take and hear back in time
  reg error_busy_reg;
  reg [5:0] error_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_busy_reg <= 1'b0;
      error_age_reg  <= 6'd0;
    end else begin
      if (error_start) error_busy_reg <= 1'b1;
      else if (error_done) error_busy_reg <= 1'b0;
      error_age_reg <= error_busy_reg ? error_age_reg + 6'd1 : 6'd0;
    end
  end

  a_error_start :
  assert property (@(posedge clk) disable iff (!rst_n) error_start |-> !error_busy_reg);

  a_error_done :
  assert property (@(posedge clk) disable iff (!rst_n) error_done |-> error_busy_reg && !error_start);

  a_error_latency :
  assert property (@(posedge clk) disable iff (!rst_n) error_age_reg < ERROR_LATENCY);

  a_error_before_answer :
  assert property (@(posedge clk) disable iff (!rst_n) m_upd_valid |-> !error_busy_reg);

  // Form both aiding products of a dump the loops take before its write
  // The aiding multiplier first divides a closing block's sum and indicator step, at most two
  // products of a live dump.
  reg multiply_busy_reg;
  reg scale_busy_reg;
  reg [1:0] aid_products_reg;
  reg [1:0] steady_products_reg;
  reg [1:0] scale_products_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      multiply_busy_reg <= 1'b0;
      scale_busy_reg <= 1'b0;
      aid_products_reg <= 2'd0;
      steady_products_reg <= 2'd0;
      scale_products_reg <= 2'd0;
    end else begin
      if (multiply_start || scale_start) begin
        multiply_busy_reg <= 1'b1;
        scale_busy_reg <= scale_start;
      end else if (multiply_done) begin
        multiply_busy_reg <= 1'b0;
        scale_busy_reg <= 1'b0;
      end
      if (ctx_wr_valid) begin
        aid_products_reg <= 2'd0;
        steady_products_reg <= 2'd0;
        scale_products_reg <= 2'd0;
      end else begin
        if (multiply_done && !scale_busy_reg) aid_products_reg <= aid_products_reg + 2'd1;
        if (multiply_done && scale_busy_reg) scale_products_reg <= scale_products_reg + 2'd1;
        if (steady_done) steady_products_reg <= steady_products_reg + 2'd1;
      end
    end
  end

  a_multiply_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      multiply_start || scale_start |-> !multiply_busy_reg && !(multiply_start && scale_start));

  a_multiply_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady_done == (multiply_done && !scale_busy_reg));

  a_scale_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      scale_start |-> busy_reg && served_live && scale_products_reg < 2'd2);

  a_products_before_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> aid_products_reg == {1'b0, !dump_left_out} &&
      steady_products_reg == {1'b0, !dump_left_out} && !multiply_busy_reg);

  a_scale_only_for_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && !block_closes |-> scale_products_reg == 2'd0);

endmodule
