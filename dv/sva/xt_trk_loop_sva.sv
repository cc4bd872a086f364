// Loop processor checker
`include "xt_defs.vh"

module xt_trk_loop_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire [               1:0] s_dump_valid,
    input wire [  2*`XT_DUMP_W-1:0] s_dump,
    input wire [               7:0] pending,
    input wire [               2:0] ctx_rd_link,
    input wire                      ctx_wr_valid,
    input wire [               2:0] ctx_wr_link,
    input wire [     `XT_CTX_W-1:0] ctx_wr_data,
    input wire                      m_upd_valid,
    input wire                      m_upd_lane,
    input wire [     `XT_UPD_W-1:0] m_upd,
    input wire [8*`XT_TSTATE_W-1:0] link_state,
    input wire                      lost_pulse,
    input wire                      error_start,
    input wire                      error_done,
    input wire                      multiply_start,
    input wire                      multiply_done,
    input wire                      steady_done
);

  localparam DEPTH = `XT_TRK_DUMP_QUEUE;
  localparam SHADOW = 8;
  localparam LATENCY = `XT_TRK_LOOP_LATENCY;
  localparam PHASE_W = 137;
  localparam ERROR_LATENCY = 40;

  // Shadow of the queue in arrival order
  reg [2:0] link_reg[0:SHADOW-1];
  reg lane_reg[0:SHADOW-1];
  reg full_reg[0:SHADOW-1];
  reg [PHASE_W-1:0] phase_reg[0:SHADOW-1];
  reg [9:0] arrival_age_reg[0:SHADOW-1];
  reg [3:0] count_reg;
  reg [9:0] age_reg;

  wire [`XT_DUMP_W-1:0] dump0 = s_dump[0+:`XT_DUMP_W];
  wire [`XT_DUMP_W-1:0] dump1 = s_dump[`XT_DUMP_W+:`XT_DUMP_W];
  wire [1:0] pushes = {1'b0, s_dump_valid[0]} + {1'b0, s_dump_valid[1]};
  wire [PHASE_W-1:0] write_phases = {
    ctx_wr_data[`XT_CTX_TIME],
    ctx_wr_data[`XT_CTX_CPHASE],
    ctx_wr_data[`XT_CTX_FRAC],
    ctx_wr_data[`XT_CTX_CHIP]
  };

  function automatic [PHASE_W-1:0] dump_phases(input [`XT_DUMP_W-1:0] dump);
    dump_phases = {
      dump[`XT_DUMP_TIME], dump[`XT_DUMP_CPHASE], dump[`XT_DUMP_FRAC], dump[`XT_DUMP_CHIP]
    };
  endfunction

  // Place of each arriving dump after this cycle's write
  wire pop = ctx_wr_valid && count_reg != 4'd0;
  wire [3:0] level0 = count_reg - {3'd0, pop};
  wire [3:0] level1 = level0 + {3'd0, s_dump_valid[0]};
  wire [3:0] level_next = level1 + {3'd0, s_dump_valid[1]};

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 4'd0;
      age_reg   <= 10'd0;
    end else begin
      for (i = 0; i < SHADOW; i = i + 1) begin
        if (arrival_age_reg[i] != 10'h3ff) arrival_age_reg[i] <= arrival_age_reg[i] + 10'd1;
      end
      if (pop) begin
        for (i = 0; i < SHADOW - 1; i = i + 1) begin
          link_reg[i]  <= link_reg[i+1];
          lane_reg[i]  <= lane_reg[i+1];
          full_reg[i]  <= full_reg[i+1];
          phase_reg[i] <= phase_reg[i+1];
          if (arrival_age_reg[i+1] != 10'h3ff) arrival_age_reg[i] <= arrival_age_reg[i+1] + 10'd1;
        end
      end
      if (s_dump_valid[0] && level0 < SHADOW) begin
        link_reg[level0[2:0]] <= dump0[`XT_DUMP_LINK];
        lane_reg[level0[2:0]] <= dump0[`XT_DUMP_LANE];
        full_reg[level0[2:0]] <= dump0[`XT_DUMP_FULL];
        phase_reg[level0[2:0]] <= dump_phases(dump0);
        arrival_age_reg[level0[2:0]] <= 10'd0;
      end
      if (s_dump_valid[1] && level1 < SHADOW) begin
        link_reg[level1[2:0]] <= dump1[`XT_DUMP_LINK];
        lane_reg[level1[2:0]] <= dump1[`XT_DUMP_LANE];
        full_reg[level1[2:0]] <= dump1[`XT_DUMP_FULL];
        phase_reg[level1[2:0]] <= dump_phases(dump1);
        arrival_age_reg[level1[2:0]] <= 10'd0;
      end
      count_reg <= (level_next > SHADOW) ? SHADOW : level_next;
      if (ctx_wr_valid || count_reg == 4'd0) age_reg <= 10'd0;
      else age_reg <= age_reg + 10'd1;
    end
  end

  // Links the shadow holds
  reg [7:0] shadow_links;
  integer j;
  always @(*) begin
    shadow_links = 8'd0;
    for (j = 0; j < SHADOW; j = j + 1) begin
      if (j < {28'd0, count_reg}) shadow_links[link_reg[j]] = 1'b1;
    end
    if (s_dump_valid[0]) shadow_links[dump0[`XT_DUMP_LINK]] = 1'b1;
    if (s_dump_valid[1]) shadow_links[dump1[`XT_DUMP_LINK]] = 1'b1;
  end

  // Never push into a full queue
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) {2'b00, count_reg} + {4'd0, pushes} <= DEPTH);

  // Answer the head within the latency, counted from its arrival
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age_reg < LATENCY);

  a_arrival_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_reg != 0 |-> arrival_age_reg[0] < LATENCY);

  // Keep pending in step with the queue
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending == shadow_links);

  // Write once per dump, in arrival order
  a_write_has_dump :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |-> count_reg != 0);

  a_write_link :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |-> ctx_wr_link == link_reg[0]);

  a_write_phases :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |-> write_phases == phase_reg[0]);

  a_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |=> !ctx_wr_valid);

  a_read_link :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wr_valid |-> ctx_rd_link == ctx_wr_link);

  // Answer full dumps only, to the lane that sent them
  a_answer_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid == (ctx_wr_valid && count_reg != 0 && full_reg[0]));

  a_answer_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid |-> m_upd_lane == lane_reg[0] && m_upd[`XT_UPD_LINK] == link_reg[0]);

  a_answer_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_upd_valid |-> m_upd[`XT_UPD_RATE] == ctx_wr_data[`XT_CTX_RATE] &&
      m_upd[`XT_UPD_FCW] == ctx_wr_data[`XT_CTX_FCW] &&
      m_upd[`XT_UPD_LOG2T] >= `XT_TRK_LOG2T_MIN);

  // Mark the angle of full dumps only
  a_angle_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_valid |-> ctx_wr_data[`XT_CTX_ANGLE_VALID] == full_reg[0]);

  // Send nothing while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctx_wr_valid && !m_upd_valid && !lost_pulse);

  // Report a loss only for a write that entered state 4 and that the store took
  reg wrote_lost_reg;
  reg [2:0] wrote_link_reg;

  always @(posedge clk) begin
    wrote_lost_reg <= rst_n && ctx_wr_valid && ctx_wr_data[`XT_CTX_STATE] == `XT_TSTATE_LOST;
    wrote_link_reg <= ctx_wr_link;
  end

  wire [`XT_TSTATE_W-1:0] wrote_state = link_state[wrote_link_reg*`XT_TSTATE_W+:`XT_TSTATE_W];

  a_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_pulse |-> wrote_lost_reg && wrote_state == `XT_TSTATE_LOST);

  a_lost_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lost_pulse |=> !lost_pulse);

  // Start the code discriminator once per full dump and hear back in time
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

  // Form both aiding products of a full dump before its write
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
      ctx_wr_valid |-> aid_products_reg == {1'b0, full_reg[0]} &&
      steady_products_reg == {1'b0, full_reg[0]} && !multiply_busy_reg);

endmodule
