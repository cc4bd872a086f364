// Tracker cover points
`include "xt_defs.vh"

module xt_trk_cover #(
    parameter int LINKS  = `XT_LINKS,
    parameter int LINK_W = `XT_LINK_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [LINKS*`XT_TSTATE_W-1:0] link_state,
    input logic                              stop_valid,
    input logic [           LINK_W-1:0] stop_link,
    input logic                              drop_pulse,
    input logic                              overlap_pulse
);

  localparam int TW = `XT_TSTATE_W;

  // Strobe overlap and sample FIFO drop
  c_strobe_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) overlap_pulse);
  c_fifo_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_pulse);

  // Delay the states and stops of every link
  logic [LINKS*TW-1:0] state_reg;
  logic [LINKS-1:0] stop_reg;
  logic [LINKS-1:0] stop_prev_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= '0;
      stop_reg <= '0;
      stop_prev_reg <= '0;
    end else begin
      state_reg <= link_state;
      stop_prev_reg <= stop_reg;
      for (int link = 0; link < LINKS; link++)
      stop_reg[link] <= stop_valid && stop_link == link[LINK_W-1:0];
    end
  end

  // Decode the state changes of any link
  logic moved_0_1;
  logic moved_1_2;
  logic moved_1_4;
  logic moved_2_3;
  logic moved_3_2;
  logic moved_2_4;
  logic moved_3_4;
  logic stopped;
  always_comb begin
    moved_0_1 = 1'b0;
    moved_1_2 = 1'b0;
    moved_1_4 = 1'b0;
    moved_2_3 = 1'b0;
    moved_3_2 = 1'b0;
    moved_2_4 = 1'b0;
    moved_3_4 = 1'b0;
    stopped   = 1'b0;
    for (int link = 0; link < LINKS; link++) begin
      case ({
        state_reg[link*TW+:TW], link_state[link*TW+:TW]
      })
        {`XT_TSTATE_OFF, `XT_TSTATE_HANDOFF} : moved_0_1 = 1'b1;
        {`XT_TSTATE_HANDOFF, `XT_TSTATE_PULL} : moved_1_2 = 1'b1;
        {`XT_TSTATE_HANDOFF, `XT_TSTATE_LOST} : moved_1_4 = 1'b1;
        {`XT_TSTATE_PULL, `XT_TSTATE_TRACK} : moved_2_3 = 1'b1;
        {`XT_TSTATE_TRACK, `XT_TSTATE_PULL} : moved_3_2 = 1'b1;
        {`XT_TSTATE_PULL, `XT_TSTATE_LOST} : moved_2_4 = 1'b1;
        {`XT_TSTATE_TRACK, `XT_TSTATE_LOST} : moved_3_4 = 1'b1;
        default: ;
      endcase
      // A stop reaches the state one cycle after the command
      if (state_reg[link*TW+:TW] != `XT_TSTATE_OFF && link_state[link*TW+:TW] == `XT_TSTATE_OFF &&
          (stop_reg[link] || stop_prev_reg[link]))
        stopped = 1'b1;
    end
  end

  // State changes
  c_trk_0_to_1 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_0_1);
  c_trk_1_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_1_2);
  c_trk_1_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_1_4);
  c_trk_2_to_3 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_2_3);
  c_trk_3_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_3_2);
  c_trk_2_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_2_4);
  c_trk_3_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n) moved_3_4);
  c_trk_stop_to_0 :
  cover property (@(posedge clk) disable iff (!rst_n) stopped);

endmodule

bind xt_trk xt_trk_cover #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_trk_cover (
    .clk(clk),
    .rst_n(rst_n),
    .link_state(link_state),
    .stop_valid(stop_valid),
    .stop_link(stop_link),
    .drop_pulse(drop_pulse),
    .overlap_pulse(overlap_pulse)
);

// Loop processor cover points of the slot-rate loop
module xt_trk_loop_cover #(
    parameter int LINKS  = `XT_LINKS,
    parameter int LINK_W = `XT_LINK_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             1:0] s_dump_valid,
    input logic [             1:0] s_dump_ready,
    input logic [2*`XT_DUMP_W-1:0] s_dump,
    input logic                    take_dump,
    input logic                    head_lane,
    input logic                    ctx_wr_valid,
    input logic [      LINK_W-1:0] ctx_wr_link,
    input logic [   `XT_CTX_W-1:0] ctx_wr_data,
    input logic                    ctx_wr_taken,
    input logic                    m_upd_valid,
    input logic                    m_upd_lane,
    input logic [   `XT_UPD_W-1:0] m_upd
);

  localparam int LANE_LIVE = 0;
  localparam int DEPTH = 4;

  // Shadow of each lane's queued dumps, and the lane of the dump in service
  logic [`XT_DUMP_W-1:0] entry_reg[2][DEPTH];
  logic [2:0] count_reg[2];
  logic served_lane_reg;

  wire [1:0] accept = s_dump_valid & s_dump_ready;
  wire [`XT_DUMP_W-1:0] served = entry_reg[served_lane_reg][0];
  wire served_live = served_lane_reg == LANE_LIVE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_reg[0] <= '0;
      count_reg[1] <= '0;
      served_lane_reg <= 1'b0;
    end else begin
      if (take_dump) served_lane_reg <= head_lane;
      for (int lane = 0; lane < 2; lane++) begin
        logic pop;
        logic [2:0] count;
        pop   = ctx_wr_valid && served_lane_reg == lane && count_reg[lane] != 0;
        count = count_reg[lane];
        if (pop) begin
          for (int i = 0; i < DEPTH - 1; i++) entry_reg[lane][i] <= entry_reg[lane][i+1];
          count = count - 1'b1;
        end
        if (accept[lane] && count < DEPTH) begin
          entry_reg[lane][count] <= s_dump[lane*`XT_DUMP_W+:`XT_DUMP_W];
          count = count + 1'b1;
        end
        count_reg[lane] <= count;
      end
    end
  end

  // Stored gate, angle flag and carrier lock of every link, from the taken writes
  logic [LINKS-1:0] gate_reg;
  logic [LINKS-1:0] angle_reg;
  logic [LINKS-1:0] clock_reg;
  logic [LINKS-1:0] ccount_reg;
  logic [4:0] pairs_reg;
  logic paired_reg;

  wire written = ctx_wr_valid && ctx_wr_taken;
  wire gate_new = ctx_wr_data[`XT_CTX_GATE];
  wire left_out = !ctx_wr_data[`XT_CTX_ANGLE_VALID];
  wire first = served[`XT_DUMP_FIRST];
  wire last = served[`XT_DUMP_LAST];
  wire pair = served[`XT_DUMP_FULL] && !first && angle_reg[ctx_wr_link];
  wire [4:0] pairs = (first ? 5'd0 : pairs_reg) + {4'd0, pair};
  wire any_pair = (!first && paired_reg) || pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_reg <= '0;
      angle_reg <= '0;
      clock_reg <= '0;
      ccount_reg <= '0;
      pairs_reg <= '0;
      paired_reg <= 1'b0;
    end else begin
      if (written) begin
        gate_reg[ctx_wr_link] <= gate_new;
        angle_reg[ctx_wr_link] <= ctx_wr_data[`XT_CTX_ANGLE_VALID];
        clock_reg[ctx_wr_link] <= ctx_wr_data[`XT_CTX_CLOCK];
        ccount_reg[ctx_wr_link] <= ctx_wr_data[`XT_CTX_CCOUNT] != '0;
      end
      if (ctx_wr_valid && served_live) begin
        pairs_reg <= (pairs == `XT_TRK_BLOCK_PAIRS || last) ? 5'd0 : pairs;
        paired_reg <= any_pair;
      end
    end
  end

  // Gate of a live write against the stored one
  wire live_write = written && served_live;
  wire gate_opened = live_write && gate_new && !gate_reg[ctx_wr_link];
  wire gate_closed = live_write && !gate_new && gate_reg[ctx_wr_link];

  // Blocks of the live lane
  wire block_sixteen = ctx_wr_valid && served_live && !left_out && pairs == `XT_TRK_BLOCK_PAIRS && !last;
  wire block_left_out = ctx_wr_valid && served_live && left_out && last && pairs != 0;
  wire slot_no_pair = ctx_wr_valid && served_live && last && !any_pair;

  // Carrier lock flipped after a run of at least two blocks
  wire carrier_gained = live_write && ctx_wr_data[`XT_CTX_CLOCK] && !clock_reg[ctx_wr_link] &&
      ccount_reg[ctx_wr_link];
  wire carrier_lost = live_write && !ctx_wr_data[`XT_CTX_CLOCK] && clock_reg[ctx_wr_link] &&
      ccount_reg[ctx_wr_link];

  // Phase steps: answered to the live lane, and applied by it alone or inside a pair
  wire [`XT_DUMP_W-1:0] live_dump = s_dump[LANE_LIVE*`XT_DUMP_W+:`XT_DUMP_W];
  wire step_answered = m_upd_valid && m_upd_lane == LANE_LIVE && m_upd[`XT_UPD_STEP] != '0;
  wire step_applied = accept[LANE_LIVE] && live_dump[`XT_DUMP_STEP] != '0;
  wire step_in_pair = step_applied && live_dump[`XT_DUMP_FULL] && !live_dump[`XT_DUMP_FIRST];

  c_trk_gate_open :
  cover property (@(posedge clk) disable iff (!rst_n) gate_opened);
  c_trk_gate_close_phase :
  cover property (@(posedge clk) disable iff (!rst_n) gate_closed && first);
  c_trk_gate_close_block :
  cover property (@(posedge clk) disable iff (!rst_n) gate_closed && !first);
  c_trk_block_sixteen_pairs :
  cover property (@(posedge clk) disable iff (!rst_n) block_sixteen);
  c_trk_block_left_out_end :
  cover property (@(posedge clk) disable iff (!rst_n) block_left_out);
  c_trk_slot_without_pair :
  cover property (@(posedge clk) disable iff (!rst_n) slot_no_pair);
  c_trk_step_answer_live :
  cover property (@(posedge clk) disable iff (!rst_n) step_answered);
  c_trk_step_applied_live :
  cover property (@(posedge clk) disable iff (!rst_n) step_applied);
  c_trk_step_applied_in_pair :
  cover property (@(posedge clk) disable iff (!rst_n) step_in_pair);
  c_trk_carrier_gained_run :
  cover property (@(posedge clk) disable iff (!rst_n) carrier_gained);
  c_trk_carrier_lost_run :
  cover property (@(posedge clk) disable iff (!rst_n) carrier_lost);

endmodule

bind xt_trk_loop xt_trk_loop_cover #(
    .LINKS (LINKS),
    .LINK_W(LINK_W)
) u_loop_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_dump_valid(s_dump_valid),
    .s_dump_ready(s_dump_ready),
    .s_dump(s_dump),
    .take_dump(take_dump),
    .head_lane(head_lane),
    .ctx_wr_valid(ctx_wr_valid),
    .ctx_wr_link(ctx_wr_link),
    .ctx_wr_data(ctx_wr_data),
    .ctx_wr_taken(ctx_wr_taken),
    .m_upd_valid(m_upd_valid),
    .m_upd_lane(m_upd_lane),
    .m_upd(m_upd)
);
