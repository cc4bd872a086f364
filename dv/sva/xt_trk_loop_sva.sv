// Loop processor checker
`include "xt_defs.vh"

module xt_trk_loop_sva #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [             1:0] s_dump_valid,
    input wire [             1:0] s_dump_ready,
    input wire [2*`XT_DUMP_W-1:0] s_dump,
    input wire [       LINKS-1:0] pending,
    input wire                    ho_written,
    input wire [      LINK_W-1:0] ctx_rd_link,
    input wire [   `XT_CTX_W-1:0] ctx_rd_data,
    input wire                    ctx_wr_valid,
    input wire [      LINK_W-1:0] ctx_wr_link,
    input wire [   `XT_CTX_W-1:0] ctx_wr_data,
    input wire                    ctx_wr_taken,
    input wire                    m_upd_valid,
    input wire                    m_upd_lane,
    input wire [   `XT_UPD_W-1:0] m_upd,
    input wire                    lost_pulse,
    input wire                    take_dump,
    input wire                    head_lane,
    input wire                    dump_left_out,
    input wire                    error_start,
    input wire                    error_done,
    input wire                    multiply_start,
    input wire                    multiply_done,
    input wire                    steady_done
);

  localparam LANES = 2;
  localparam LANE_LIVE = 0;
  localparam LANE_HANDOFF = 1;
  localparam SHADOW = 4;
  localparam LATENCY = `XT_TRK_LOOP_LATENCY;
  localparam PHASE_W = 137;
  localparam AGE_W = 12;
  localparam ERROR_LATENCY = 40;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  function automatic [PHASE_W-1:0] dump_phases(input [`XT_DUMP_W-1:0] dump);
    dump_phases = {
      dump[`XT_DUMP_TIME], dump[`XT_DUMP_CPHASE], dump[`XT_DUMP_FRAC], dump[`XT_DUMP_CHIP]
    };
  endfunction

  function automatic [2:0] capacity(input integer lane);
    capacity = (lane == LANE_LIVE) ? `XT_TRK_LIVE_ENTRIES : `XT_TRK_HO_ENTRIES;
  endfunction

  wire [PHASE_W-1:0] write_phases = {
    ctx_wr_data[`XT_CTX_TIME],
    ctx_wr_data[`XT_CTX_CPHASE],
    ctx_wr_data[`XT_CTX_FRAC],
    ctx_wr_data[`XT_CTX_CHIP]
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
  a_angle_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> ctx_wr_data[`XT_CTX_ANGLE_VALID] == !dump_left_out);

  // Keep the frequency indicator plus the integrator where no pair was measured
  // Every integrator step is taken from the indicator as well, so only a measurement moves the sum.
  wire [31:0] read_sum = read_ctx_reg[`XT_CTX_FREQ] + read_ctx_reg[`XT_CTX_PLL_INT];
  wire [31:0] write_sum = ctx_wr_data[`XT_CTX_FREQ] + ctx_wr_data[`XT_CTX_PLL_INT];
  wire read_pair = read_ctx_reg[`XT_CTX_ANGLE_VALID] && !served[`XT_DUMP_FIRST] && served_full;

  a_freq_follows_integrator :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && busy_reg && !read_pair |-> write_sum == read_sum);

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
      ((dump_left_out && read_skipped != '1) ? read_skipped + 1'b1 : read_skipped));

  // Change only the phases, time and marks for a dump left out
  // The last dump of a pass also settles the state and the carrier lock.
  function automatic [`XT_CTX_W-1:0] loop_fields(input [`XT_CTX_W-1:0] ctx, input settled);
    loop_fields = ctx;
    loop_fields[`XT_CTX_CHIP] = '0;
    loop_fields[`XT_CTX_FRAC] = '0;
    loop_fields[`XT_CTX_CPHASE] = '0;
    loop_fields[`XT_CTX_TIME] = '0;
    loop_fields[`XT_CTX_ANGLE_VALID] = 1'b0;
    loop_fields[`XT_CTX_SKIPPED] = '0;
    loop_fields[`XT_CTX_GEN] = '0;
    loop_fields[`XT_CTX_COARSE] = 1'b0;
    if (settled) begin
      loop_fields[`XT_CTX_STATE]  = '0;
      loop_fields[`XT_CTX_CLOCK]  = 1'b0;
      loop_fields[`XT_CTX_CCOUNT] = '0;
    end
  endfunction

  wire pass_end = served_lane_reg == LANE_HANDOFF && served[`XT_DUMP_LAST];

  a_left_out_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid && dump_left_out |->
      loop_fields(
      ctx_wr_data, pass_end
  ) == loop_fields(
      read_ctx_reg, pass_end
  ));

  // Print the cycles of every dump from its take to its write
  reg print_cycles;
  initial print_cycles = $test$plusargs("trk_loop_cycles");

  always @(posedge clk) begin
    if (rst_n && ctx_wr_valid && busy_reg && print_cycles) begin
      $display(
          "trk_loop_cycles: link %0d, %0s lane, %0s%0s%0s, count %0d: %0d cycles, %0d from arrival",
          served[`XT_DUMP_LINK], served_lane_reg ? "handoff" : "live",
          served_full ? "full" : "short", served[`XT_DUMP_FIRST] ? ", first" : "",
          dump_left_out ? ", left out" : "", served[`XT_DUMP_COUNT], service_reg + 1'b1,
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
  reg multiply_busy_reg;
  reg [1:0] aid_products_reg;
  reg [1:0] steady_products_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      multiply_busy_reg <= 1'b0;
      aid_products_reg <= 2'd0;
      steady_products_reg <= 2'd0;
    end else begin
      if (multiply_start) multiply_busy_reg <= 1'b1;
      else if (multiply_done) multiply_busy_reg <= 1'b0;
      if (ctx_wr_valid) begin
        aid_products_reg <= 2'd0;
        steady_products_reg <= 2'd0;
      end else begin
        if (multiply_done) aid_products_reg <= aid_products_reg + 2'd1;
        if (steady_done) steady_products_reg <= steady_products_reg + 2'd1;
      end
    end
  end

  a_multiply_start :
  assert property (@(posedge clk) disable iff (!rst_n) multiply_start |-> !multiply_busy_reg);

  a_multiply_pair :
  assert property (@(posedge clk) disable iff (!rst_n) multiply_done == steady_done);

  a_products_before_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> aid_products_reg == {1'b0, !dump_left_out} &&
      steady_products_reg == {1'b0, !dump_left_out} && !multiply_busy_reg);

endmodule
