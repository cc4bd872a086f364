// Sequencer visit order and job progress checker
`include "xt_defs.vh"

// Answer times of the sequencer's partners: assumed by the proof, asserted
// wherever the checker is bound to the sequencer
`ifdef FORMAL
`define XT_SEQ_RULE assume
`else
`define XT_SEQ_RULE assert
`endif

// Longest answer of each partner, in cycles: small in the proof, and in
// simulation from the specification's sizes (a capture of 4NK samples at
// one in 16 cycles, a cell of at most 16 frames N cycles apart plus the fold
// and engine latencies, four frames in flight, eight verifier passes)
`ifdef FORMAL
`define XT_SEQ_LINK_CHECKS 1
`define XT_SEQ_T_CAPTURE 8
`define XT_SEQ_T_CELL 8
`define XT_SEQ_T_IDLE 4
`define XT_SEQ_T_DRAIN 6
`define XT_SEQ_T_VERIFY 8
`define XT_SEQ_T_SETUP 6
`else
`define XT_SEQ_LINK_CHECKS `XT_LINKS
`define XT_SEQ_T_CAPTURE (64 << `XT_LOG2NK_MAX)
`define XT_SEQ_T_CELL ((16 << `XT_LOG2N_MAX) + 4096)
`define XT_SEQ_T_IDLE ((4 << `XT_LOG2N_MAX) + 64)
`define XT_SEQ_T_DRAIN ((4 << `XT_LOG2N_MAX) + 4096)
`define XT_SEQ_T_VERIFY (8 * ((2 << `XT_LOG2NK_MAX) + 1024))
`define XT_SEQ_T_SETUP 208
`endif

// A proof task checks one group of assertions, or all of them without XT_SEQ_FORMAL_GROUP:
// 1 the visit order, 2 the time in each state, 3 the time between visits and per activation
`ifdef XT_SEQ_FORMAL_GROUP
`define XT_SEQ_GROUP `XT_SEQ_FORMAL_GROUP
`else
`define XT_SEQ_GROUP 0
`endif

module xt_seq_formal_sva #(
    parameter int LINK_CHECKS = `XT_SEQ_LINK_CHECKS,
    parameter int T_CAPTURE   = `XT_SEQ_T_CAPTURE,
    parameter int T_CELL      = `XT_SEQ_T_CELL,
    parameter int T_IDLE      = `XT_SEQ_T_IDLE,
    parameter int T_DRAIN     = `XT_SEQ_T_DRAIN,
    parameter int T_VERIFY    = `XT_SEQ_T_VERIFY,
    parameter int T_SETUP     = `XT_SEQ_T_SETUP,
    parameter int CELL_W      = 188
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             3:0] state_reg,
    input logic [   `XT_JOB_W-1:0] job_reg,
    input logic                    job_submit,
    input logic                    job_answer,
    input logic                    job_abort,
    input logic [  `XT_LINK_W-1:0] job_abort_link,
    input logic                    accept,
    input logic [   `XT_JOB_W-1:0] accept_job,
    input logic                    cap_arm,
    input logic                    cap_start,
    input logic                    cap_done,
    input logic                    cap_drop,
    input logic                    cap_abort,
    input logic                    sched_stop,
    input logic                    sched_start,
    input logic                    flush,
    input logic                    input_idle,
    input logic                    drained,
    input logic                    setup_ready,
    input logic                    s_cell_valid,
    input logic                    s_cell_candidate,
    input logic                    verify_grant,
    input logic                    verify_abort,
    input logic                    s_vdone_valid,
    input logic                    abort_here,
    input logic                    error_here,
    input logic [  `XT_CODE_W-1:0] cursor_step,
    input logic [             7:0] cursor_bin,
    input logic                    cursor_busy,
    input logic                    cursor_advance,
    input logic                    res_valid,
    input logic [   `XT_RES_W-1:0] res,
    input logic [  `XT_LINK_W-1:0] chosen_free,
    // Job store and cursor
    input logic [`XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    input logic [             `XT_LINKS-1:0] store_saved,
    input logic [  `XT_LINKS*`XT_JOB_W-1:0] store_job,
    input logic [       `XT_LINKS*CELL_W-1:0] store_cursor,
    input logic                              saved,
    input logic [                CELL_W-1:0] saved_cell,
    input logic [                CELL_W-1:0] cursor_cell,
    input logic                              cursor_init,
    input logic                              cursor_load,
    input logic                              cursor_set,
    input logic                              save,
    input logic [                       1:0] submit_stages,
    input logic [             `XT_LINKS-1:0] abort_pending,
    input logic                              set_state,
    input logic [            `XT_LINK_W-1:0] set_link,
    input logic [          `XT_JSTATE_W-1:0] set_value,
    input logic [                       2:0] outcome,
    input logic [                       1:0] drain_wait
);

  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_ARM = 4'd1;
  localparam logic [3:0] S_ARMED = 4'd2;
  localparam logic [3:0] S_CAPTURE = 4'd3;
  localparam logic [3:0] S_PREP = 4'd4;
  localparam logic [3:0] S_PREP_WAIT = 4'd5;
  localparam logic [3:0] S_SEARCH = 4'd6;
  localparam logic [3:0] S_STOP = 4'd7;
  localparam logic [3:0] S_DRAIN = 4'd8;
  localparam logic [3:0] S_VERIFY = 4'd9;
  localparam logic [3:0] S_QUIESCE = 4'd10;
  localparam logic [3:0] S_END = 4'd11;
  localparam int CW = `XT_CODE_W;
  localparam int JW = `XT_JOB_W;
  localparam int SW = `XT_JSTATE_W;
  localparam logic [2:0] OUT_PARK = 3'd0;
  localparam logic [2:0] OUT_VERIFY = 3'd1;
  localparam logic [2:0] OUT_DETECTED = 3'd3;
  localparam logic [2:0] OUT_NOT_FOUND = 3'd4;
  localparam logic [2:0] OUT_ABORTED = 3'd5;
  localparam logic [2:0] OUT_ERROR = 3'd6;
  localparam logic [2:0] OUT_DROP = 3'd7;

  // Cursor fields: bin index at the top, step index above the base, chip reach at the bottom
  localparam int CELL_BIN = CELL_W - 8;
  localparam int CELL_STEP = 2 * CW + 1;
  localparam int GROUP = `XT_SEQ_GROUP;

  // Longest wait of a pending abort: the end of a job, then one result every other cycle
  localparam int T_ABORT = 8 + 2 * `XT_LINKS;

  // Longest time between two visits, or from the capture start to the first
  // visit, or from the last visit to the end: every wait at most once, the
  // 63-cycle quiet time of an abort and 16 cycles of steps
  localparam int T_SEGMENT = T_CAPTURE + T_SETUP + T_CELL + T_IDLE + T_DRAIN + T_VERIFY + 63 + 16;
  localparam int WAIT_W = $clog2(T_SEGMENT + 2);

  // A cell result is taken when it is not a candidate, and a verification when it ends
  logic link_active;
  logic visit;
  logic [`XT_LINK_W-1:0] link;

  assign link = job_reg[`XT_JOB_LINK];
  assign link_active = state_reg != S_IDLE;
  assign visit = !abort_here && !error_here && ((state_reg == S_SEARCH && s_cell_valid &&
      !s_cell_candidate) || (state_reg == S_VERIFY && s_vdone_valid));

  // ---------------------------------------------------------------------------
  // Partners answer in time, which the visit order does not rely on
  logic capture_open_reg;
  logic stop_open_reg;
  logic flush_open_reg;
  logic verify_open_reg;
  logic [WAIT_W-1:0] capture_wait_reg;
  logic [WAIT_W-1:0] stop_wait_reg;
  logic [WAIT_W-1:0] flush_wait_reg;
  logic [WAIT_W-1:0] cell_wait_reg;
  logic [WAIT_W-1:0] verify_wait_reg;
  logic [3:0] state_d1_reg;
  logic setup_open_reg;
  logic submit_open_reg;
  logic stopped_reg;
  logic idle_d1_reg;
  logic drained_d1_reg;
  logic [WAIT_W-1:0] setup_wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_open_reg <= 1'b0;
      stop_open_reg <= 1'b0;
      flush_open_reg <= 1'b0;
      verify_open_reg <= 1'b0;
      capture_wait_reg <= '0;
      stop_wait_reg <= '0;
      flush_wait_reg <= '0;
      cell_wait_reg <= '0;
      verify_wait_reg <= '0;
      state_d1_reg <= S_IDLE;
      setup_open_reg <= 1'b0;
      setup_wait_reg <= '0;
      submit_open_reg <= 1'b0;
      stopped_reg <= 1'b1;
      idle_d1_reg <= 1'b0;
      drained_d1_reg <= 1'b0;
    end else begin
      if (sched_start) stopped_reg <= 1'b0;
      else if (sched_stop) stopped_reg <= 1'b1;
      idle_d1_reg <= input_idle;
      drained_d1_reg <= drained;
      if (job_submit) submit_open_reg <= 1'b1;
      else if (job_answer) submit_open_reg <= 1'b0;
      if (state_reg == S_ARM) setup_open_reg <= 1'b0;
      else if (state_reg == S_ARMED && cap_start) setup_open_reg <= 1'b1;
      setup_wait_reg <= (setup_open_reg && !setup_ready) ? setup_wait_reg + 1'b1 : '0;
      state_d1_reg <= state_reg;
      capture_open_reg <= (capture_open_reg || cap_start) && !cap_done && !cap_drop && !cap_abort;
      if (sched_stop) stop_open_reg <= 1'b1;
      else if (input_idle) stop_open_reg <= 1'b0;
      if (flush) flush_open_reg <= 1'b1;
      else if (drained) flush_open_reg <= 1'b0;
      if (verify_grant) verify_open_reg <= 1'b1;
      else if (s_vdone_valid || verify_abort) verify_open_reg <= 1'b0;
      capture_wait_reg <= (capture_open_reg && !cap_done && !cap_drop && !cap_abort) ?
          capture_wait_reg + 1'b1 : '0;
      stop_wait_reg <= (stop_open_reg && !input_idle) ? stop_wait_reg + 1'b1 : '0;
      flush_wait_reg <= (flush_open_reg && !drained) ? flush_wait_reg + 1'b1 : '0;
      cell_wait_reg <= (state_reg == S_SEARCH && state_d1_reg == S_SEARCH && !s_cell_valid) ?
          cell_wait_reg + 1'b1 : '0;
      verify_wait_reg <= (verify_open_reg && !s_vdone_valid && !verify_abort) ?
          verify_wait_reg + 1'b1 : '0;
    end
  end

  r_submit_single :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !job_submit || !submit_open_reg || job_answer);
  // A start comes while armed, or with the abort that cancels it. A drop may come with its start.
  r_capture_armed :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !cap_start ||
                         (!capture_open_reg && (cap_arm || cap_abort)));
  r_capture_inside :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !(cap_done || cap_drop) ||
                         (!(cap_done && cap_drop) && (capture_open_reg || (cap_drop && cap_start))));
  if (GROUP != 1) begin : g_r_capture_time
    r_capture_time :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || capture_wait_reg < WAIT_W'(T_CAPTURE));
  end
  if (GROUP != 1) begin : g_r_stop_time
    r_stop_time :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || stop_wait_reg < WAIT_W'(T_IDLE));
  end
  if (GROUP != 1) begin : g_r_stopped_idle
    r_stopped_idle :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || !stopped_reg || !idle_d1_reg || input_idle);
  end
  if (GROUP != 1) begin : g_r_stopped_drained
    r_stopped_drained :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || !stopped_reg || !drained_d1_reg || drained);
  end
  if (GROUP != 1) begin : g_r_flush_time
    r_flush_time :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || flush_wait_reg < WAIT_W'(T_DRAIN));
  end
  if (GROUP != 1) begin : g_r_cell_time
    r_cell_time :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || cell_wait_reg < WAIT_W'(T_CELL));
  end
  r_cell_settled :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || state_reg != S_SEARCH || !s_cell_valid ||
                         (!cursor_busy && !cursor_advance));
  if (GROUP != 1) begin : g_r_setup_time
    r_setup_time :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || setup_wait_reg < WAIT_W'(T_SETUP));
  end
  if (GROUP != 1) begin : g_r_verify_time
    r_verify_time :
    `XT_SEQ_RULE property (@(posedge clk) !rst_n || verify_wait_reg < WAIT_W'(T_VERIFY));
  end
  r_verify_granted :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !s_vdone_valid || verify_open_reg);

  // ---------------------------------------------------------------------------
  // Each activation ends or yields, and between two visits no more than one of every wait
  logic [WAIT_W-1:0] segment_reg;
  logic [47:0] active_reg;
  logic [15:0] visits_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active || (state_reg == S_ARMED && !cap_start)) begin
      segment_reg <= '0;
      active_reg  <= '0;
      visits_reg  <= '0;
    end else begin
      segment_reg <= visit ? '0 : segment_reg + 1'b1;
      active_reg  <= active_reg + 1'b1;
      visits_reg  <= visits_reg + 16'(visit);
    end
  end

  // Each state is left, or a cell visited, within the answer time of the partner it waits for
  logic [WAIT_W-1:0] dwell_reg;
  logic [WAIT_W-1:0] dwell_limit;

  always_ff @(posedge clk) begin
    if (!rst_n || state_reg != state_d1_reg || visit) dwell_reg <= '0;
    else if (dwell_reg != '1) dwell_reg <= dwell_reg + 1'b1;
  end

  always_comb begin
    case (state_d1_reg)
      S_CAPTURE: dwell_limit = WAIT_W'(T_CAPTURE);
      S_PREP: dwell_limit = WAIT_W'(T_SETUP);
      S_SEARCH: dwell_limit = WAIT_W'(T_CELL);
      S_STOP: dwell_limit = WAIT_W'(T_IDLE);
      S_DRAIN: dwell_limit = WAIT_W'(T_DRAIN + 66);
      S_VERIFY: dwell_limit = WAIT_W'(T_VERIFY);
      S_QUIESCE: dwell_limit = WAIT_W'(64);
      S_IDLE, S_ARMED: dwell_limit = '1;
      default: dwell_limit = WAIT_W'(4);
    endcase
  end

  if (GROUP == 0 || GROUP == 2) begin : g_a_state_bound
    a_state_bound :
    assert property (@(posedge clk) !rst_n || state_reg != state_d1_reg || state_d1_reg == S_IDLE ||
                     state_d1_reg == S_ARMED || dwell_reg < dwell_limit);
  end
  if (GROUP == 0 || GROUP == 3) begin : g_a_segment_bound
    a_segment_bound :
    assert property (@(posedge clk) !rst_n || segment_reg <= WAIT_W'(T_SEGMENT));
  end
  if (GROUP == 0 || GROUP == 1) begin : g_a_visit_settled
    a_visit_settled :
    assert property (@(posedge clk) !rst_n || !visit || (!cursor_busy && !cursor_advance));
  end

  // ---------------------------------------------------------------------------
  // Job store and cursor invariants, which make the visit order provable without a bound

  // Record the link whose pass the cursor holds, from its last init or load
  logic holder_valid_reg;
  logic [`XT_LINK_W-1:0] holder_reg;
  logic cursor_needed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holder_valid_reg <= 1'b0;
      holder_reg <= '0;
    end else if (cursor_init || cursor_load) begin
      holder_valid_reg <= 1'b1;
      holder_reg <= link;
    end else if (accept && accept_job[`XT_JOB_LINK] == holder_reg) begin
      holder_valid_reg <= 1'b0;
    end
  end

  // The cursor is set for this activation, or will be visited or saved
  assign cursor_needed = ((state_reg == S_CAPTURE || state_reg == S_PREP) && cursor_set) ||
      state_reg == S_PREP_WAIT || state_reg == S_SEARCH || state_reg == S_VERIFY ||
      ((state_reg == S_STOP || state_reg == S_DRAIN || state_reg == S_END) &&
       (outcome == OUT_VERIFY || outcome == OUT_PARK || outcome == OUT_NOT_FOUND));

  if (GROUP == 0 || GROUP == 1) begin : g_a_cursor_holder
    a_cursor_holder :
    assert property (@(posedge clk) !rst_n || !link_active || !cursor_needed ||
                     cursor_init || cursor_load || (holder_valid_reg && holder_reg == link));
  end

  // The cursor is set during the capture or just before the search, and steps after a visit
  if (GROUP == 0 || GROUP == 1) begin : g_a_cursor_pulse
    a_cursor_pulse :
    assert property (@(posedge clk) !rst_n ||
                     ((!(cursor_init || cursor_load) ||
                       state_reg == S_CAPTURE || state_reg == S_PREP_WAIT) &&
                      (!cursor_advance || state_reg == S_SEARCH || state_reg == S_STOP ||
                       state_reg == S_PREP_WAIT || state_reg == S_END)));
  end

  // Visits and saves find the cursor at rest
  if (GROUP == 0 || GROUP == 1) begin : g_a_cursor_rest
    a_cursor_rest :
    assert property (@(posedge clk) !rst_n || !(state_reg == S_VERIFY ||
                     (state_reg == S_DRAIN && drain_wait == 2'd0)) ||
                     (!cursor_busy && !cursor_advance));
  end

  // Entries of the job store by link
  logic [SW-1:0] entry_states[`XT_LINKS];
  logic [JW-1:0] entry_jobs[`XT_LINKS];
  logic [CELL_W-1:0] entry_cells[`XT_LINKS];

  always_comb begin
    for (int l = 0; l < `XT_LINKS; l++) begin
      entry_states[l] = link_state[l*SW+:SW];
      entry_jobs[l] = store_job[l*JW+:JW];
      entry_cells[l] = store_cursor[l*CELL_W+:CELL_W];
    end
  end

  // The active job is its stored entry, with the saved flag and the saved cursor read at the pick
  logic [SW-1:0] active_state;
  logic [JW-1:0] active_job;
  logic [CELL_W-1:0] active_cell;
  assign active_state = entry_states[link];
  assign active_job = entry_jobs[link];
  assign active_cell = entry_cells[link];

  if (GROUP == 0 || GROUP == 1) begin : g_a_active_entry
    a_active_entry :
    assert property (@(posedge clk) !rst_n || !link_active ||
                     ((active_state == `XT_JSTATE_QUEUED || active_state == `XT_JSTATE_ACTIVE) &&
                      job_reg[`XT_JOB_STEP] == active_job[`XT_JOB_STEP] &&
                      job_reg[`XT_JOB_WIN_SPAN] == active_job[`XT_JOB_WIN_SPAN] &&
                      job_reg[`XT_JOB_BINS] == active_job[`XT_JOB_BINS] &&
                      saved == store_saved[link] &&
                      (!saved || (saved_cell[CELL_BIN+:8] == active_cell[CELL_BIN+:8] &&
                                  saved_cell[CELL_STEP+:CW] == active_cell[CELL_STEP+:CW] &&
                                  saved_cell[CW:0] == active_cell[CW:0]))));
  end

  // A result is written to the link state in the next cycle, and every final state comes with one
  if (GROUP == 0 || GROUP == 1) begin : g_a_result_state
    a_result_state :
    assert property (@(posedge clk) !rst_n || (res_valid == (set_state &&
                     set_value != `XT_JSTATE_QUEUED && set_value != `XT_JSTATE_ACTIVE)) &&
                     (!res_valid || (set_link == res[`XT_RES_LINK] &&
                                     set_value == res[`XT_RES_STATE])) &&
                     (!set_state || !link_active || set_link != link ||
                      set_value == `XT_JSTATE_ACTIVE));
  end

  // Submissions are answered three cycles later, one at a time
  logic [2:0] submit_age_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) submit_age_reg <= '0;
    else submit_age_reg <= {submit_age_reg[1:0], job_submit};
  end

  if (GROUP == 0 || GROUP == 1) begin : g_a_submit_answer
    a_submit_answer :
    assert property (@(posedge clk) !rst_n || ({job_answer, submit_stages} == submit_age_reg &&
                     submit_open_reg == (|submit_age_reg) &&
                     (submit_age_reg & (submit_age_reg - 3'd1)) == 3'd0));
  end

  // A job is accepted only for a link without a queued or active job
  logic [SW-1:0] accept_state;
  assign accept_state = entry_states[accept_job[`XT_JOB_LINK]];

  if (GROUP == 0 || GROUP == 1) begin : g_a_accept_closed
    a_accept_closed :
    assert property (@(posedge clk) !rst_n || !accept ||
                     (accept_state != `XT_JSTATE_QUEUED && accept_state != `XT_JSTATE_ACTIVE));
  end

  // A pending abort is for a queued job that is not active
  logic abort_pending_queued;

  always_comb begin
    abort_pending_queued = 1'b1;
    for (int l = 0; l < `XT_LINKS; l++) begin
      if (abort_pending[l] && (entry_states[l] != `XT_JSTATE_QUEUED ||
                               (link_active && link == `XT_LINK_W'(l))))
        abort_pending_queued = 1'b0;
    end
  end

  if (GROUP == 0 || GROUP == 1) begin : g_a_abort_waiting
    a_abort_waiting :
    assert property (@(posedge clk) !rst_n || abort_pending_queued);
  end

  // A pending abort is emitted unless the state machine writes a state or a result was written
  logic emit_due_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) emit_due_reg <= 1'b0;
    else
      emit_due_reg <= (|abort_pending) && !res_valid && state_reg != S_END &&
          !(state_reg == S_ARMED && cap_start) && !(state_reg == S_CAPTURE && cap_drop);
  end

  if (GROUP == 0 || GROUP == 1) begin : g_a_abort_emit
    a_abort_emit :
    assert property (@(posedge clk) !rst_n || !emit_due_reg ||
                     (res_valid && res[`XT_RES_STATE] == `XT_JSTATE_ABORTED));
  end

  // Outcomes that each state can hold
  logic outcome_allowed;

  always_comb begin
    case (state_reg)
      S_ARM, S_ARMED, S_CAPTURE, S_PREP: outcome_allowed = outcome == OUT_PARK;
      S_PREP_WAIT, S_SEARCH: outcome_allowed = outcome == OUT_PARK || outcome == OUT_VERIFY;
      S_VERIFY: outcome_allowed = outcome == OUT_VERIFY;
      S_QUIESCE: outcome_allowed = outcome == OUT_ABORTED || outcome == OUT_ERROR;
      S_STOP, S_DRAIN: outcome_allowed = outcome != 3'd2 && outcome != OUT_DETECTED;
      S_END: outcome_allowed = outcome != 3'd2 && outcome != OUT_VERIFY;
      default: outcome_allowed = 1'b1;
    endcase
  end

  if (GROUP == 0 || GROUP == 1) begin : g_a_outcome_state
    a_outcome_state :
    assert property (@(posedge clk) !rst_n || outcome_allowed);
  end

  // A queued or active entry holds a job of its own link
  genvar e;
  generate
    for (e = 0; e < `XT_LINKS; e = e + 1) begin : g_entry
      logic [SW-1:0] entry_state;
      logic [JW-1:0] entry_job;
      assign entry_state = entry_states[e];
      assign entry_job = entry_jobs[e];
      if (GROUP == 0 || GROUP == 1) begin : g_a_entry_link
        a_entry_link :
        assert property (@(posedge clk) !rst_n || !(entry_state == `XT_JSTATE_QUEUED ||
                         entry_state == `XT_JSTATE_ACTIVE) ||
                         entry_job[`XT_JOB_LINK] == `XT_LINK_W'(e));
      end
    end
  endgenerate

  // Follow one link chosen freely in the proof, and every link in simulation
`ifdef FORMAL
  logic [`XT_LINK_W-1:0] chosen_reg;
  always_ff @(posedge clk) chosen_reg <= chosen_free;
  m_chosen_fixed :
  assume property (@(posedge clk) !rst_n || chosen_free == chosen_reg);
`endif

  // ---------------------------------------------------------------------------
  // Every pass visits its cells in order, each once, across parks, drops and false alarms
  genvar g;
  generate
    for (g = 0; g < LINK_CHECKS; g = g + 1) begin : g_link
      logic [`XT_LINK_W-1:0] chosen;
      if (LINK_CHECKS == 1) begin : g_free
        assign chosen = chosen_free;
      end else begin : g_each
        assign chosen = `XT_LINK_W'(g);
      end

      logic pass_reg;
      logic [CW-1:0] step_size_reg;
      logic [CW-1:0] span_reg;
      logic [7:0] bins_reg;
      logic [CW-1:0] next_step_reg;
      logic [7:0] next_bin_reg;
      logic [CW:0] reach_reg;
      logic [23:0] cells_reg;
      logic mine;
      logic ended;

      assign mine = link_active && link == chosen;
      assign ended = res_valid && res[`XT_RES_LINK] == chosen;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pass_reg <= 1'b0;
          next_step_reg <= '0;
          next_bin_reg <= '0;
        end else if (accept && accept_job[`XT_JOB_LINK] == chosen && !ended) begin
          // A result of the link written in the same cycle overwrites the accepted state
          pass_reg <= 1'b1;
          step_size_reg <= accept_job[`XT_JOB_STEP];
          span_reg <= accept_job[`XT_JOB_WIN_SPAN];
          bins_reg <= accept_job[`XT_JOB_BINS];
          next_step_reg <= '0;
          next_bin_reg <= '0;
          reach_reg <= {1'b0, accept_job[`XT_JOB_STEP]};
        end else begin
          if (ended) pass_reg <= 1'b0;
          if (visit && mine) begin
            if (reach_reg >= {1'b0, span_reg}) begin
              next_step_reg <= '0;
              next_bin_reg <= next_bin_reg + 1'b1;
              reach_reg <= {1'b0, step_size_reg};
            end else begin
              next_step_reg <= next_step_reg + 1'b1;
              reach_reg <= reach_reg + {1'b0, step_size_reg};
            end
          end
        end
      end


      // A visit since the last save or acceptance, so the store is behind the pass
      logic moved_reg;
      always_ff @(posedge clk) begin
        if (!rst_n) moved_reg <= 1'b0;
        else if ((save && link == chosen) || (accept && accept_job[`XT_JOB_LINK] == chosen))
          moved_reg <= 1'b0;
        else if (visit && mine) moved_reg <= 1'b1;
      end

      logic [SW-1:0] entry_state;
      logic [JW-1:0] entry_job;
      logic [CELL_W-1:0] entry_cell;
      logic entry_open;
      logic holder;
      logic at_end;
      logic entry_at_next;
      logic cursor_at_next;

      assign entry_state = entry_states[chosen];
      assign entry_job = entry_jobs[chosen];
      assign entry_cell = entry_cells[chosen];
      assign entry_open = entry_state == `XT_JSTATE_QUEUED || entry_state == `XT_JSTATE_ACTIVE;
      assign holder = holder_valid_reg && holder_reg == chosen;
      assign at_end = link == chosen && (outcome == OUT_NOT_FOUND || outcome == OUT_DETECTED) &&
          ((link_active && (state_reg == S_STOP || state_reg == S_DRAIN || state_reg == S_END)) ||
           (!link_active && ended));
      assign entry_at_next = entry_cell[CELL_STEP+:CW] == next_step_reg &&
          entry_cell[CELL_BIN+:8] == next_bin_reg && entry_cell[CW:0] == reach_reg;
      assign cursor_at_next = cursor_cell[CELL_STEP+:CW] == next_step_reg &&
          cursor_cell[CELL_BIN+:8] == next_bin_reg && cursor_cell[CW:0] == reach_reg;

      // The pass lasts while the entry is queued or active, and the entry holds its job
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_entry
        a_pass_entry :
        assert property (@(posedge clk) !rst_n || (pass_reg == entry_open));
      end
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_job
        a_pass_job :
        assert property (@(posedge clk) !rst_n || !pass_reg ||
                         (entry_job[`XT_JOB_STEP] == step_size_reg &&
                          entry_job[`XT_JOB_WIN_SPAN] == span_reg &&
                          entry_job[`XT_JOB_BINS] == bins_reg));
      end

      // Before its first visit a pass is at its first cell, and a parked pass at its saved cell
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_first
        a_pass_first :
        assert property (@(posedge clk) !rst_n || !pass_reg || store_saved[chosen] || moved_reg ||
                         (next_step_reg == '0 && next_bin_reg == '0 &&
                          reach_reg == {1'b0, step_size_reg}));
      end
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_saved
        a_pass_saved :
        assert property (@(posedge clk) !rst_n || !pass_reg || !store_saved[chosen] ||
                         moved_reg || entry_at_next);
      end

      // The cursor that holds the pass is at its next cell, apart from the step in flight
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_cursor
        a_pass_cursor :
        assert property (@(posedge clk) !rst_n || !pass_reg || !holder || cursor_init ||
                         cursor_load || cursor_advance || at_end || cursor_at_next);
      end

      // A pass that has moved is in its activation, or saving or ending
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_moved
        a_pass_moved :
        assert property (@(posedge clk) !rst_n || !pass_reg || !moved_reg ||
                         (holder && link == chosen && outcome != OUT_DROP &&
                          ((link_active && state_reg != S_ARM && state_reg != S_ARMED &&
                            state_reg != S_CAPTURE && state_reg != S_PREP) ||
                           (!link_active && (save || ended)))));
      end

      // Past the last cell only on the way to not found
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_inside
        a_pass_inside :
        assert property (@(posedge clk) !rst_n || !pass_reg || next_bin_reg < bins_reg ||
                         (next_bin_reg == bins_reg && next_step_reg == '0 && at_end));
      end
      if (GROUP == 0 || GROUP == 1) begin : g_a_pass_not_found
        a_pass_not_found :
        assert property (@(posedge clk) !rst_n || !mine || outcome != OUT_NOT_FOUND ||
                         (next_bin_reg == bins_reg && next_step_reg == '0));
      end

      // Cells of the pass, for the stated bound
`ifdef FORMAL
      assign cells_reg = 24'(bins_reg) * ((span_reg <= step_size_reg) ? 24'd1 :
                                          (span_reg <= 2 * step_size_reg) ? 24'd2 : 24'd3);
`else
      assign cells_reg = 24'(bins_reg) * 24'((span_reg + step_size_reg - 1) / step_size_reg);
`endif

      // The visit is the next cell of the pass
      if (GROUP == 0 || GROUP == 1) begin : g_a_visit_order
        a_visit_order :
        assert property (@(posedge clk) !rst_n || !visit || !mine ||
                         (pass_reg && cursor_step == next_step_reg && cursor_bin == next_bin_reg));
      end
      if (GROUP == 0 || GROUP == 1) begin : g_a_visit_inside
        a_visit_inside :
        assert property (@(posedge clk) !rst_n || !visit || !mine || next_bin_reg < bins_reg);
      end

      // Not found only after the last cell
      if (GROUP == 0 || GROUP == 1) begin : g_a_not_found_all
        a_not_found_all :
        assert property (@(posedge clk) !rst_n || !ended ||
                         res[`XT_RES_STATE] != `XT_JSTATE_NOT_FOUND ||
                         (next_bin_reg == bins_reg && next_step_reg == '0));
      end

      // An abort of a queued job owes the link one aborted result. The state it is judged on
      // includes a write of the same cycle, which link_state shows only in the next.
      logic [SW-1:0] judged_state;
      logic abort_taken;
      logic owed_reg;
      logic [5:0] owed_age_reg;

      assign judged_state = (set_state && set_link == chosen) ? set_value : entry_state;
      assign abort_taken = job_abort && job_abort_link == chosen &&
          judged_state == `XT_JSTATE_QUEUED && !mine;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          owed_reg <= 1'b0;
          owed_age_reg <= '0;
        end else begin
          if (abort_taken) owed_reg <= 1'b1;
          else if (ended) owed_reg <= 1'b0;
          owed_age_reg <= (owed_reg && !ended && owed_age_reg != '1) ? owed_age_reg + 1'b1 : '0;
        end
      end

      // Every result ends an open job, so no job gets two, and an owed result is the abort
      if (GROUP == 0 || GROUP == 1) begin : g_a_result_once
        a_result_once :
        assert property (@(posedge clk) !rst_n || !ended ||
                         (pass_reg && !(accept && accept_job[`XT_JOB_LINK] == chosen)));
      end
      if (GROUP == 0 || GROUP == 1) begin : g_a_abort_result
        a_abort_result :
        assert property (@(posedge clk) !rst_n || !ended || !owed_reg ||
                         res[`XT_RES_STATE] == `XT_JSTATE_ABORTED);
      end

      // The owed abort stays pending until its result, and its job never runs
      if (GROUP == 0 || GROUP == 1) begin : g_a_abort_pending
        a_abort_pending :
        assert property (@(posedge clk) !rst_n ||
                         ((!abort_pending[chosen] || owed_reg) &&
                          (!owed_reg || abort_pending[chosen] || ended) && !(owed_reg && mine)));
      end

      // A pending abort waits at most for one job end and the results of the other links. The
      // proofs show a_abort_emit instead, and the state bound limits the job end.
      if (GROUP == 0) begin : g_a_abort_time
        a_abort_time :
        assert property (@(posedge clk) !rst_n || owed_age_reg < 6'(T_ABORT));
      end

      // An activation ends within one segment per cell of its pass and one more
      if (GROUP == 0 || GROUP == 3) begin : g_a_job_bound
        a_job_bound :
        assert property (@(posedge clk) !rst_n || !mine || !pass_reg ||
                         active_reg <= 48'(T_SEGMENT) * (48'(cells_reg) + 48'd1));
      end
    end
  endgenerate

endmodule

`undef XT_SEQ_RULE
`undef XT_SEQ_GROUP
`undef XT_SEQ_LINK_CHECKS
`undef XT_SEQ_T_CAPTURE
`undef XT_SEQ_T_CELL
`undef XT_SEQ_T_IDLE
`undef XT_SEQ_T_DRAIN
`undef XT_SEQ_T_VERIFY
`undef XT_SEQ_T_SETUP

`ifndef FORMAL
bind xt_seq xt_seq_formal_sva u_formal_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_reg       (state_reg),
    .job_reg         (job_reg),
    .job_submit      (job_submit),
    .job_answer      (job_answer),
    .job_abort       (job_abort),
    .job_abort_link  (job_abort_link),
    .accept          (u_queue.accept_now),
    .accept_job      (u_queue.sub_job_reg),
    .cap_arm         (cap_arm),
    .cap_start       (cap_start),
    .cap_done        (cap_done),
    .cap_drop        (cap_drop),
    .cap_abort       (cap_abort),
    .sched_stop      (sched_stop),
    .sched_start     (sched_restart || sched_search || sched_prefill),
    .flush           (flush_reg),
    .input_idle      (input_idle),
    .drained         (drained),
    .setup_ready     (setup_ready),
    .s_cell_valid    (s_cell_valid),
    .s_cell_candidate(s_cell_candidate),
    .verify_grant    (verify_grant),
    .verify_abort    (verify_abort),
    .s_vdone_valid   (s_vdone_valid),
    .abort_here      (u_control.abort_here),
    .error_here      (u_control.error_here),
    .cursor_step     (cursor_step),
    .cursor_bin      (cursor_bin_index),
    .cursor_busy     (cursor_busy),
    .cursor_advance  (cursor_advance),
    .res_valid       (res_valid),
    .res             (res),
    .chosen_free     ({`XT_LINK_W{1'b0}}),
    .link_state      (link_state),
    .store_saved     (u_queue.saved_reg),
    .store_job       ({u_queue.job_store_reg[7], u_queue.job_store_reg[6],
                       u_queue.job_store_reg[5], u_queue.job_store_reg[4],
                       u_queue.job_store_reg[3], u_queue.job_store_reg[2],
                       u_queue.job_store_reg[1], u_queue.job_store_reg[0]}),
    .store_cursor    ({u_queue.cursor_store_reg[7], u_queue.cursor_store_reg[6],
                       u_queue.cursor_store_reg[5], u_queue.cursor_store_reg[4],
                       u_queue.cursor_store_reg[3], u_queue.cursor_store_reg[2],
                       u_queue.cursor_store_reg[1], u_queue.cursor_store_reg[0]}),
    .saved           (u_control.saved_reg),
    .saved_cell      (saved_cell_reg),
    .cursor_cell     (cursor_cell),
    .cursor_init     (cursor_init),
    .cursor_load     (cursor_load),
    .cursor_set      (u_control.cursor_set_reg),
    .save            (save),
    .submit_stages   ({u_queue.stage2_reg, u_queue.stage1_reg}),
    .abort_pending   (u_control.abort_pending_reg),
    .set_state       (set_state),
    .set_link        (set_link),
    .set_value       (set_value),
    .outcome         (u_control.outcome_reg),
    .drain_wait      (u_control.drain_wait_reg)
);
`endif
