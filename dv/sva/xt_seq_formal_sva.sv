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
    parameter int T_SETUP     = `XT_SEQ_T_SETUP
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             3:0] state_reg,
    input logic [   `XT_JOB_W-1:0] job_reg,
    input logic                    job_submit,
    input logic                    job_answer,
    input logic                    job_abort,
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
    input logic [  `XT_LINK_W-1:0] chosen_free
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
  localparam int GROUP = `XT_SEQ_GROUP;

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
  logic [1:0] since_abort_reg;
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
      since_abort_reg <= 2'd3;
      stopped_reg <= 1'b1;
      idle_d1_reg <= 1'b0;
      drained_d1_reg <= 1'b0;
    end else begin
      if (sched_start) stopped_reg <= 1'b0;
      else if (sched_stop) stopped_reg <= 1'b1;
      idle_d1_reg <= input_idle;
      drained_d1_reg <= drained;
      if (job_abort) since_abort_reg <= 2'd1;
      else if (since_abort_reg != 2'd3) since_abort_reg <= since_abort_reg + 1'b1;
      if (job_submit) submit_open_reg <= 1'b1;
      else if (job_answer) submit_open_reg <= 1'b0;
      if (state_reg == S_ARM) setup_open_reg <= 1'b0;
      else if (state_reg == S_ARMED && cap_start) setup_open_reg <= 1'b1;
      setup_wait_reg <= (setup_open_reg && !setup_ready) ? setup_wait_reg + 1'b1 : '0;
      state_d1_reg <= state_reg;
      if (cap_start) capture_open_reg <= 1'b1;
      else if (cap_done || cap_drop || cap_abort) capture_open_reg <= 1'b0;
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
  // Register commands come at least three cycles apart, and none while a submission waits
  r_abort_held :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !job_abort || !submit_open_reg || job_answer);
  r_abort_spacing :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !job_abort || since_abort_reg == 2'd3);
  r_capture_armed :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !cap_start || (cap_arm && !capture_open_reg));
  r_capture_inside :
  `XT_SEQ_RULE property (@(posedge clk) !rst_n || !(cap_done || cap_drop) ||
                         (capture_open_reg && !(cap_done && cap_drop)));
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
        end else if (accept && accept_job[`XT_JOB_LINK] == chosen) begin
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
    .abort_here      (abort_here),
    .error_here      (error_here),
    .cursor_step     (cursor_step),
    .cursor_bin      (cursor_bin_index),
    .cursor_busy     (cursor_busy),
    .cursor_advance  (cursor_advance),
    .res_valid       (res_valid),
    .res             (res),
    .chosen_free     ({`XT_LINK_W{1'b0}})
);
`endif
