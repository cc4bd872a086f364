// Correlator lane checker
`include "xt_defs.vh"

module xt_trk_lane_sva (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      load,
    input wire [ `XT_TRK_GEN_W-1:0] load_gen,
    input wire                      idle,
    input wire                      dump_free,
    input wire                      s_valid,
    input wire                      s_ready,
    input wire [               7:0] s_i,
    input wire [               7:0] s_q,
    input wire                      s_last,
    input wire                      close,
    input wire                      upd_valid,
    input wire [`XT_TRK_STEP_W-1:0] upd_step,
    input wire                      m_dump_valid,
    input wire                      m_dump_ready,
    input wire [    `XT_DUMP_W-1:0] m_dump,
    input wire                      dump_written,
    input wire [               1:0] state_reg,
    input wire                      start_load,
    input wire                      step,
    input wire [              33:0] ahead_reg,
    input wire                      period_end,
    input wire                      apply,
    input wire                      next_match_reg,
    input wire [`XT_TRK_STEP_W-1:0] next_step_reg,
    input wire [              31:0] theta_reg,
    input wire [              31:0] fcw_reg,
    input wire                      wait_written_reg,
    input wire [               7:1] tok_dump_reg,
    input wire                      dump_valid_reg
);

  localparam [1:0] STATE_RUN = 2'd3;

  // Count samples, dumped samples and periods of the slot
  reg [31:0] taken_reg;
  reg [31:0] dumped_reg;
  reg [31:0] periods_reg;
  reg first_due_reg;
  reg [`XT_TRK_GEN_W-1:0] gen_reg;
  wire accept = s_valid && s_ready;
  wire handed = m_dump_valid && m_dump_ready;
  wire [16:0] dump_count = m_dump[`XT_DUMP_COUNT];
  wire [3:0] dump_log2t = m_dump[`XT_DUMP_LOG2T];
  wire [16:0] dump_length = 17'd1 << dump_log2t;

  always @(posedge clk) begin
    if (!rst_n || start_load) begin
      taken_reg   <= 32'd0;
      dumped_reg  <= 32'd0;
      periods_reg <= 32'd0;
    end else begin
      if (accept) taken_reg <= taken_reg + 32'd1;
      if (handed) dumped_reg <= dumped_reg + {15'd0, dump_count};
      if (period_end) periods_reg <= periods_reg + 32'd1;
    end
  end

  // Count the answers and dumps of the slot, keeping the last answers' steps
  localparam STEPS = 4;
  reg [31:0] answers_reg;
  reg [31:0] dumps_reg;
  reg [`XT_TRK_STEP_W-1:0] answer_step_reg[STEPS];
  wire taken_answer = upd_valid && state_reg == STATE_RUN;
  wire [31:0] step_index = dumps_reg - 32'd2;

  always @(posedge clk) begin
    if (!rst_n || start_load) begin
      answers_reg <= 32'd0;
      dumps_reg   <= 32'd0;
    end else begin
      if (taken_answer) answers_reg <= answers_reg + 32'd1;
      if (handed) dumps_reg <= dumps_reg + 32'd1;
    end
  end

  always @(posedge clk) begin
    if (taken_answer) answer_step_reg[answers_reg[1:0]] <= upd_step;
  end

  // Keep the marks of the slot's latest handed dump
  reg last_full_reg;
  reg last_marked_reg;

  always @(posedge clk) begin
    if (!rst_n || start_load) begin
      last_full_reg   <= 1'b0;
      last_marked_reg <= 1'b0;
    end else if (handed) begin
      last_full_reg   <= m_dump[`XT_DUMP_FULL];
      last_marked_reg <= m_dump[`XT_DUMP_LAST];
    end
  end

  // Load only an idle lane
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> idle);

  a_reset_idle :
  assert property (@(posedge clk) $rose(rst_n) |-> idle);

  // Take samples only while a slot is loaded and primed
  a_sample_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> state_reg == STATE_RUN);

  a_run_after_prime :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      state_reg == STATE_RUN
  ) |-> $past(
      start_load, 3
  ));

  a_ready_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ready && (close || (accept && s_last)) |=> !s_ready);

  a_idle_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !s_ready);

  // Hold an offered sample until it is taken
  a_sample_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready && !close |=> s_valid && $stable(
      {s_i, s_q, s_last}
  ));

  // Advance the generator by at most two chips
  a_generator_step :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> ahead_reg[33:32] != 2'd3);

  // Find the loop answer in time for every period from the third on
  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      period_end && periods_reg != 32'd0 |-> next_match_reg);

  // Dump a full period with its length, a short one with fewer samples
  a_full_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid && m_dump[`XT_DUMP_FULL] |-> dump_count == dump_length);

  a_short_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid && !m_dump[`XT_DUMP_FULL] |-> dump_count < dump_length);

  // Carry no samples only in the end mark of a slot that stopped on a
  // period boundary: a last dump after a full one, without a step
  wire end_mark = m_dump_valid && dump_count == 17'd0;

  a_end_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_mark |-> m_dump[`XT_DUMP_LAST] && !m_dump[`XT_DUMP_FULL] && !m_dump[`XT_DUMP_FIRST] &&
      m_dump[`XT_DUMP_STEP] == '0 && last_full_reg);

  a_short_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid && !m_dump[`XT_DUMP_LAST] |-> m_dump[`XT_DUMP_FULL]);

  a_period_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid |-> dump_log2t >= `XT_TRK_LOG2TP_MIN);

  // Hold a dump until the loop takes it
  a_dump_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid && !m_dump_ready |=> m_dump_valid && $stable(
      m_dump
  ));

  // Advance the carrier by the word of the period, and by the answer's
  // phase step at the first sample of the period that the answer starts
  wire [31:0] answer_phase = apply ? {next_step_reg, 16'd0} : 32'd0;
  wire [31:0] theta_expected = theta_reg + fcw_reg + answer_phase;

  a_carrier_advance :
  assert property (@(posedge clk) disable iff (!rst_n) step && !start_load |=> theta_reg == $past(
      theta_expected
  ));

  // Report no step in the first two dumps of a slot, and in every later one
  // the step of the answer to the dump two before it
  a_step_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid && dumps_reg < 32'd2 |-> m_dump[`XT_DUMP_STEP] == '0);

  a_step_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid && !end_mark && dumps_reg >= 32'd2 |-> answers_reg > step_index &&
      m_dump[`XT_DUMP_STEP] == answer_step_reg[step_index[1:0]]);

  // Mark the first dump of each slot and carry the generation of its start
  always @(posedge clk) begin
    if (!rst_n) first_due_reg <= 1'b0;
    else if (start_load) first_due_reg <= 1'b1;
    else if (handed) first_due_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (start_load) gen_reg <= load_gen;
  end

  a_dump_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid |-> m_dump[`XT_DUMP_FIRST] == first_due_reg);

  a_dump_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dump_valid |-> m_dump[`XT_DUMP_GEN] == gen_reg);

  // Take no sample while a pass dump waits for its write, and close only with room
  a_wait_written :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !wait_written_reg);

  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> dump_free);

  // Close only a primed slot, whose first sample has been taken
  a_close_running :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> state_reg == STATE_RUN);

  a_written_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) dump_written |-> wait_written_reg && !m_dump_valid);

  // End every slot, however it ends, with a dump that carries the last
  // mark, so that the loop closes the slot's open block
  a_slot_end_closes_block :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(idle) && dumps_reg != 32'd0 |-> last_marked_reg);

  // Dump every sample taken exactly once by the end of the slot
  a_dump_count :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(idle) |-> dumped_reg == taken_reg);

  a_dump_no_excess :
  assert property (@(posedge clk) disable iff (!rst_n) dumped_reg <= taken_reg);

  // Keep at most one dump in flight, the depth of the dump field store
  a_dumps_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {tok_dump_reg, dump_valid_reg}
  ) <= 1);

endmodule
