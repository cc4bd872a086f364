// Job sequencer and search scheduler
`include "xt_defs.vh"

module xt_seq (
    input  wire                                clk,
    input  wire                                rst_n,
    // registers
    input  wire                                job_submit,
    input  wire [               `XT_JOB_W-1:0] job,
    input  wire                                job_abort,
    input  wire [              `XT_LINK_W-1:0] job_abort_link,
    input  wire [`XT_LINKS*`XT_CODE_CFG_W-1:0] code_cfg_all,
    input  wire [               `XT_LINKS-1:0] trk_tracked,
    output reg                                 ho_valid,
    output reg  [                `XT_HO_W-1:0] ho_cmd,
    input  wire                                ho_done,
    output wire                                job_answer,
    output wire                                job_accept,
    output wire [            `XT_REASON_W-1:0] job_reason,
    output wire [  `XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    output wire                                engine_busy,
    output reg                                 res_valid,
    output reg  [               `XT_RES_W-1:0] res,
    // capture
    output wire                                cap_arm,
    output wire [              `XT_LINK_W-1:0] cap_link,
    output wire [             `XT_LOG2N_W-1:0] cap_log2n,
    output wire [             `XT_LOG2K_W-1:0] cap_log2k,
    output reg                                 cap_abort,
    input  wire                                cap_start,
    input  wire [              `XT_TIME_W-1:0] cap_time,
    input  wire                                cap_done,
    input  wire                                cap_drop,
    // memory
    output wire [    `XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    input  wire [                         5:0] mem_err_pulse,
    // frame sources
    output wire [                         2:0] m_prep_valid,
    input  wire [                         2:0] s_prep_ready,
    output wire [            3*`XT_DESC_W-1:0] m_prep_desc,
    input  wire [                         2:0] s_prep_done,
    output wire [                         2:0] m_go,
    output wire [                         2:0] m_flush,
    output wire [               `XT_JOB_W-1:0] job_active,
    output wire [          `XT_CODE_CFG_W-1:0] code_cfg_active,
    // engine and writer
    input  wire                                s_fr_valid,
    input  wire                                s_fr_last,
    input  wire                                s_eng_valid,
    input  wire                                s_eng_last,
    input  wire                                s_done_valid,
    input  wire [              `XT_DESC_W-1:0] s_done_desc,
    // excision unit
    output wire                                m_exc_valid,
    input  wire                                s_exc_ready,
    output wire [                         1:0] m_exc_pass,
    output wire [                         1:0] m_exc_frame,
    output wire [                         1:0] m_exc_phase,
    output wire [             `XT_LANE_AW-1:0] m_exc_base0,
    output wire [             `XT_LANE_AW-1:0] m_exc_base1,
    output wire [             `XT_LANE_AW-1:0] m_exc_base2,
    output wire [              `XT_DESC_W-1:0] m_exc_desc,
    input  wire [                         3:0] s_exc_done,
    output wire                                m_exc_flush,
    input  wire [         `XT_EXC_SHIFT_W-1:0] exc_shift,
    input  wire [         `XT_EXC_COUNT_W-1:0] exc_zeroed,
    // verifier
    input  wire                                s_cell_valid,
    input  wire [                        15:0] s_cell_step,
    input  wire [                         7:0] s_cell_bin,
    input  wire                                s_cell_candidate,
    output reg                                 verify_grant,
    output reg                                 verify_abort,
    output reg                                 verify_clear,
    input  wire                                s_vdone_valid,
    input  wire                                s_vdone_confirmed,
    input  wire [              `XT_CODE_W-1:0] s_vdone_chips,
    input  wire [                         7:0] s_vdone_frac,
    input  wire [                         7:0] s_vdone_segment,
    input  wire [                         2:0] s_vdone_ns,
    input  wire [                         7:0] s_vdone_bin,
    input  wire [                        31:0] s_vdone_fcw,
    input  wire [                        31:0] s_vdone_metric
);

  localparam CELL_W = 188;
  localparam EXCISE_FRAMES = 12;
  localparam CW = `XT_CODE_W;
  localparam [`XT_REASON_W-1:0] REASON_TRACKED = `XT_REASON_TRACKED;

  localparam S_IDLE = 4'd0;
  localparam S_ARM = 4'd1;
  localparam S_ARMED = 4'd2;
  localparam S_CAPTURE = 4'd3;
  localparam S_PREP = 4'd4;
  localparam S_PREP_WAIT = 4'd5;
  localparam S_SEARCH = 4'd6;
  localparam S_STOP = 4'd7;
  localparam S_DRAIN = 4'd8;
  localparam S_VERIFY = 4'd9;
  localparam S_QUIESCE = 4'd10;
  localparam S_END = 4'd11;
  localparam S_EXCISE = 4'd12;

  localparam OUT_PARK = 3'd0;
  localparam OUT_VERIFY = 3'd1;
  localparam OUT_DETECTED = 3'd3;
  localparam OUT_NOT_FOUND = 3'd4;
  localparam OUT_ABORTED = 3'd5;
  localparam OUT_ERROR = 3'd6;
  localparam OUT_DROP = 3'd7;

  localparam USE_NONE = 2'd0;
  localparam USE_INGRESS = 2'd1;
  localparam USE_WIPE = 2'd2;
  localparam USE_TRACKER = 2'd3;

  reg [3:0] state_reg;
  reg [2:0] outcome_reg;
  reg [`XT_JOB_W-1:0] job_reg;
  reg [`XT_CODE_CFG_W-1:0] cfg_reg;
  reg saved_reg;
  reg [CELL_W-1:0] saved_cell_reg;
  reg [1:0] capture_use_reg;
  reg buffers_on_reg;
  reg started_reg;
  reg [`XT_TIME_W-1:0] time_reg;
  reg [5:0] quiet_reg;
  reg flush_reg;
  reg [1:0] drain_wait_reg;
  reg [`XT_LINKS-1:0] abort_pending_reg;
  reg [`XT_RES_W-1:0] detect_reg;
  reg cursor_set_reg;
  reg prefill_reg;
  reg ho_hold_reg;
  reg excise_stop_reg;
  reg cleaned_reg;
  reg [`XT_EXC_SHIFT_W-1:0] cleaned_shift_reg;
  reg [`XT_EXC_COUNT_W-1:0] cleaned_zeroed_reg;

  // Job fields
  wire [`XT_LINK_W-1:0] link = job_reg[`XT_JOB_LINK];
  wire [`XT_LOG2N_W-1:0] log2n = job_reg[`XT_JOB_LOG2N];
  wire [`XT_LOG2K_W-1:0] log2k = job_reg[`XT_JOB_LOG2K];
  wire [CW-1:0] step = job_reg[`XT_JOB_STEP];
  wire [CW-1:0] span = job_reg[`XT_JOB_WIN_SPAN];
  wire [7:0] bin_count = job_reg[`XT_JOB_BINS];
  wire [31:0] center_fcw = job_reg[`XT_JOB_CENTER_FCW];
  wire [31:0] step_fcw = job_reg[`XT_JOB_STEP_FCW];
  wire [31:0] budget = job_reg[`XT_JOB_BUDGET];
  wire [CW-1:0] length = cfg_reg[`XT_CODE_LENGTH];
  wire excise_job = job_reg[`XT_JOB_EXCISE];

  // Job store
  wire pick_valid;
  wire [`XT_LINK_W-1:0] pick_link;
  wire [`XT_JOB_W-1:0] rd_job;
  wire [`XT_CODE_CFG_W-1:0] rd_cfg;
  wire rd_saved;
  wire [CELL_W-1:0] rd_cursor;
  reg set_state;
  reg [`XT_LINK_W-1:0] set_link;
  reg [`XT_JSTATE_W-1:0] set_value;
  reg save;
  wire [CELL_W-1:0] cursor_cell;
  wire can_pick;

  xt_seq_queue #(
      .CELL_W(CELL_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .job_submit(job_submit),
      .job(job),
      .code_cfg_all(code_cfg_all),
      .trk_tracked(trk_tracked),
      .job_answer(job_answer),
      .job_accept(job_accept),
      .job_reason(job_reason),
      .link_state(link_state),
      .set_state(set_state),
      .set_link(set_link),
      .set_value(set_value),
      .pick_valid(pick_valid),
      .pick_link(pick_link),
      .arm(can_pick),
      .rd_link(pick_link),
      .rd_job(rd_job),
      .rd_cfg(rd_cfg),
      .rd_saved(rd_saved),
      .rd_cursor(rd_cursor),
      .save(save),
      .save_link(link),
      .save_cursor(cursor_cell)
  );

  // Activation arithmetic
  wire setup_ready;
  wire [CW-1:0] step_mod;
  wire [CW-1:0] base_offset;
  wire [CW-1:0] window_start;
  wire kept;
  wire [2:0] slots;

  xt_seq_setup u_setup (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_reg == S_ARM),
      .job(job_reg),
      .length(length),
      .cap_start(cap_start && state_reg == S_ARMED),
      .cap_time(cap_time),
      .ready(setup_ready),
      .step_mod(step_mod),
      .base_offset(base_offset),
      .window_start(window_start),
      .kept(kept),
      .slots(slots)
  );

  // Activation cycles
  wire [31:0] cycles;
  wire spent;

  xt_seq_budget u_budget (
      .clk(clk),
      .rst_n(rst_n),
      .restart(cap_start && state_reg == S_ARMED),
      .budget(budget),
      .cycles(cycles),
      .spent(spent)
  );

  // Visited cursor
  reg cursor_init;
  reg cursor_load;
  reg cursor_advance;
  wire [7:0] cursor_bin;
  wire [7:0] cursor_bin_index;
  wire [31:0] cursor_fcw;
  wire [CW-1:0] cursor_step;
  wire [CW-1:0] cursor_base;
  wire cursor_last_step;
  wire cursor_last_bin;
  wire cursor_busy;

  xt_seq_cell #(
      .CELL_W(CELL_W)
  ) u_cursor (
      .clk(clk),
      .rst_n(rst_n),
      .init(cursor_init),
      .load(cursor_load),
      .load_cell(saved_cell_reg),
      .advance(cursor_advance),
      .step(step),
      .step_mod(step_mod),
      .base_offset(base_offset),
      .length(length),
      .span(span),
      .bin_count(bin_count),
      .center_fcw(center_fcw),
      .step_fcw(step_fcw),
      .cell_state(cursor_cell),
      .bin_index(cursor_bin_index),
      .bin_value(cursor_bin),
      .fcw(cursor_fcw),
      .step_index(cursor_step),
      .base(cursor_base),
      .last_step(cursor_last_step),
      .last_bin(cursor_last_bin),
      .busy(cursor_busy)
  );



  // Excision stage signals
  reg excise_start;
  reg excise_stop;
  wire excise_prep_valid;
  wire [`XT_DESC_W-1:0] excise_prep_desc;
  wire excise_go;
  wire excise_flush;
  wire excise_ingress;
  wire [EXCISE_FRAMES-1:0] excise_engine;
  wire excise_active;
  wire excise_idle;
  wire excise_done;

  // Frame walker and issue
  wire [2:0] sched_prep_valid;
  wire [3*`XT_DESC_W-1:0] sched_prep_desc;
  wire [2:0] sched_go;
  wire [2:0] sched_flush;
  wire done_excise = (s_done_desc[`XT_DESC_KIND] == `XT_KIND_E);
  reg sched_restart;
  reg sched_prefill;
  reg sched_search;
  reg sched_stop;
  wire x_go_valid;
  wire [`XT_KIND_W-1:0] x_go_kind;
  wire x_go_chan;
  wire [1:0] x_go_phase;
  wire [2:0] x_go_slot;
  wire x_end_valid;
  wire [`XT_KIND_W-1:0] x_end_kind;
  wire x_end_chan;
  wire [2:0] x_end_slot;
  wire [7:0] x_ready;
  wire [6:0] slot_ready;
  wire [7*16-1:0] slot_tag;
  wire input_idle;
  wire drained;
  wire walk_done;
  wire banks_free;

  xt_seq_sched #(
      .CELL_W(CELL_W)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .restart(sched_restart),
      .prefill(sched_prefill),
      .search(sched_search),
      .stop(sched_stop),
      .flush(flush_reg),
      .start_cell(cursor_cell),
      .log2n(log2n),
      .log2k(log2k),
      .link(link),
      .kept(kept),
      .length(length),
      .window_start(window_start),
      .step(step),
      .step_mod(step_mod),
      .base_offset(base_offset),
      .span(span),
      .bin_count(bin_count),
      .center_fcw(center_fcw),
      .step_fcw(step_fcw),
      .x_ready(x_ready),
      .slot_ready(slot_ready),
      .slot_tag(slot_tag),
      .m_prep_valid(sched_prep_valid),
      .s_prep_ready(s_prep_ready),
      .m_prep_desc(sched_prep_desc),
      .s_prep_done(s_prep_done),
      .m_go(sched_go),
      .m_flush(sched_flush),
      .s_fr_valid(s_fr_valid && excise_idle),
      .s_fr_last(s_fr_last),
      .s_eng_valid(s_eng_valid && excise_idle),
      .s_eng_last(s_eng_last),
      .s_done_valid(s_done_valid && !done_excise),
      .go_valid(x_go_valid),
      .go_kind(x_go_kind),
      .go_chan(x_go_chan),
      .go_phase(x_go_phase),
      .go_slot(x_go_slot),
      .end_valid(x_end_valid),
      .end_kind(x_end_kind),
      .end_chan(x_end_chan),
      .end_slot(x_end_slot),
      .input_idle(input_idle),
      .drained(drained),
      .walk_done(walk_done)
  );

  // Excision of the capture
  xt_seq_excise #(
      .FRAMES(EXCISE_FRAMES)
  ) u_excise (
      .clk(clk),
      .rst_n(rst_n),
      .start(excise_start),
      .stop(excise_stop),
      .log2n(log2n),
      .log2k(log2k),
      .m_prep_valid(excise_prep_valid),
      .s_prep_ready(s_prep_ready[0]),
      .m_prep_desc(excise_prep_desc),
      .s_prep_done(s_prep_done[0]),
      .m_go(excise_go),
      .m_flush(excise_flush),
      .m_cmd_valid(m_exc_valid),
      .s_cmd_ready(s_exc_ready),
      .m_cmd_pass(m_exc_pass),
      .m_cmd_frame(m_exc_frame),
      .m_cmd_phase(m_exc_phase),
      .m_cmd_base0(m_exc_base0),
      .m_cmd_base1(m_exc_base1),
      .m_cmd_base2(m_exc_base2),
      .m_cmd_desc(m_exc_desc),
      .s_done(s_exc_done),
      .s_fr_valid(s_fr_valid),
      .s_fr_last(s_fr_last),
      .s_done_valid(s_done_valid),
      .s_done_desc(s_done_desc),
      .capture_ingress(excise_ingress),
      .engine_owner(excise_engine),
      .active(excise_active),
      .idle(excise_idle),
      .done(excise_done)
  );

  // The wipe serves the excision frames before the search
  assign m_prep_valid = sched_prep_valid | {2'b00, excise_prep_valid};
  assign m_prep_desc = {
    sched_prep_desc[`XT_DESC_W+:2*`XT_DESC_W],
    excise_prep_valid ? excise_prep_desc : sched_prep_desc[0+:`XT_DESC_W]
  };
  assign m_go = sched_go | {2'b00, excise_go};
  assign m_flush = sched_flush | {2'b00, excise_flush};
  assign m_exc_flush = excise_flush;

  wire [1:0] capture_use = ho_hold_reg ? USE_TRACKER :
      (excise_active && excise_ingress) ? USE_INGRESS : capture_use_reg;

  // Bank owners
  xt_seq_banks #(
      .EXCISE_FRAMES(EXCISE_FRAMES)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .log2n(log2n),
      .log2k(log2k),
      .kept(kept),
      .slots(slots),
      .capture_use(capture_use),
      .buffers_on(buffers_on_reg),
      .clear(state_reg == S_ARM),
      .excise_on(excise_active),
      .excise_engine(excise_engine),
      .go_valid(x_go_valid),
      .go_kind(x_go_kind),
      .go_chan(x_go_chan),
      .go_phase(x_go_phase),
      .go_slot(x_go_slot),
      .end_valid(x_end_valid),
      .end_kind(x_end_kind),
      .end_chan(x_end_chan),
      .end_slot(x_end_slot),
      .s_done_valid(s_done_valid),
      .s_done_desc(s_done_desc),
      .x_ready(x_ready),
      .slot_ready(slot_ready),
      .slot_tag(slot_tag),
      .bank_owner(bank_owner),
      .banks_free(banks_free)
  );

  wire unused_cursor = ^{cursor_bin_index, cursor_fcw, cursor_base, mem_err_pulse[5],
                         mem_err_pulse[0], job_reg[`XT_JOB_RSVD], walk_done, s_cell_step, s_cell_bin, cursor_bin, cursor_step};

  // Job events
  wire busy_job = (state_reg != S_IDLE);
  wire abort_here = job_abort && busy_job && (job_abort_link == link);
  wire error_here = busy_job && (|mem_err_pulse[4:1]);
  wire [2:0] stop_outcome = error_here ? OUT_ERROR : OUT_ABORTED;
  wire last_cell = cursor_last_step && cursor_last_bin;
  wire overridable = (outcome_reg == OUT_VERIFY) || (outcome_reg == OUT_PARK) ||
      (outcome_reg == OUT_DROP);
  wire cursor_settled = !cursor_busy && !cursor_init && !cursor_load && !cursor_advance;
  // A state written this cycle is not yet in pick_valid, so an aborted job could be picked.
  // A pending abort of any link holds the pick, which also keeps its emit clear of a rejection.
  assign can_pick = (state_reg == S_IDLE) && pick_valid && drained && banks_free &&
      !(|abort_pending_reg) && !job_abort && !set_state;

  // Judge an abort on the state being written when the write names its link, because
  // link_state shows that state one cycle later
  wire abort_link_written = set_state && (set_link == job_abort_link);
  wire [`XT_JSTATE_W-1:0] abort_state = abort_link_written ? set_value :
      link_state[job_abort_link*`XT_JSTATE_W+:`XT_JSTATE_W];
  wire abort_take = job_abort && (abort_state == `XT_JSTATE_QUEUED) &&
      !(busy_job && job_abort_link == link) && !abort_pending_reg[job_abort_link];
  wire [`XT_LINKS-1:0] abort_set = {{(`XT_LINKS - 1) {1'b0}}, abort_take} << job_abort_link;

  // Emit the lowest pending link, never next to another result
  reg [`XT_LINK_W-1:0] emit_link;
  integer a;
  always @(*) begin
    emit_link = {`XT_LINK_W{1'b0}};
    for (a = `XT_LINKS - 1; a >= 0; a = a - 1) begin
      if (abort_pending_reg[a]) emit_link = a[`XT_LINK_W-1:0];
    end
  end

  wire fsm_sets_state = (state_reg == S_ARMED && cap_start) ||
      (state_reg == S_CAPTURE && cap_drop) || (state_reg == S_END);
  wire abort_emit = (|abort_pending_reg) && !fsm_sets_state && !res_valid;
  wire [`XT_LINKS-1:0] abort_clear = {{(`XT_LINKS - 1) {1'b0}}, abort_emit} << emit_link;

  // Job state machine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      outcome_reg <= OUT_PARK;
      job_reg <= {`XT_JOB_W{1'b0}};
      cfg_reg <= {`XT_CODE_CFG_W{1'b0}};
      saved_reg <= 1'b0;
      capture_use_reg <= USE_NONE;
      buffers_on_reg <= 1'b0;
      started_reg <= 1'b0;
      time_reg <= {`XT_TIME_W{1'b0}};
      quiet_reg <= 6'd0;
      flush_reg <= 1'b0;
      drain_wait_reg <= 2'd0;
      cap_abort <= 1'b0;
      verify_grant <= 1'b0;
      verify_abort <= 1'b0;
      verify_clear <= 1'b0;
      cursor_init <= 1'b0;
      cursor_load <= 1'b0;
      cursor_advance <= 1'b0;
      sched_restart <= 1'b0;
      sched_prefill <= 1'b0;
      sched_search <= 1'b0;
      sched_stop <= 1'b0;
      cursor_set_reg <= 1'b0;
      prefill_reg <= 1'b0;
      set_state <= 1'b0;
      set_link <= {`XT_LINK_W{1'b0}};
      set_value <= `XT_JSTATE_IDLE;
      save <= 1'b0;
      res_valid <= 1'b0;
      res <= {`XT_RES_W{1'b0}};
      detect_reg <= {`XT_RES_W{1'b0}};
      abort_pending_reg <= {`XT_LINKS{1'b0}};
      ho_valid <= 1'b0;
      ho_hold_reg <= 1'b0;
      ho_cmd <= {`XT_HO_W{1'b0}};
      excise_start <= 1'b0;
      excise_stop <= 1'b0;
      excise_stop_reg <= 1'b0;
      cleaned_reg <= 1'b0;
    end else begin
      excise_start <= 1'b0;
      excise_stop <= 1'b0;
      ho_valid <= 1'b0;
      if (ho_done) ho_hold_reg <= 1'b0;
      cap_abort <= 1'b0;
      verify_grant <= 1'b0;
      verify_abort <= 1'b0;
      verify_clear <= 1'b0;
      cursor_init <= 1'b0;
      cursor_load <= 1'b0;
      cursor_advance <= 1'b0;
      sched_restart <= 1'b0;
      sched_prefill <= 1'b0;
      sched_search <= 1'b0;
      sched_stop <= 1'b0;
      set_state <= 1'b0;
      save <= 1'b0;
      res_valid <= 1'b0;
      flush_reg <= 1'b0;
      if (quiet_reg != 6'd0) quiet_reg <= quiet_reg - 1'b1;

      // Abort of a queued job
      abort_pending_reg <= (abort_pending_reg & ~abort_clear) | abort_set;
      if (abort_emit) begin
        set_state <= 1'b1;
        set_link <= emit_link;
        set_value <= `XT_JSTATE_ABORTED;
        res_valid <= 1'b1;
        res <= {`XT_RES_W{1'b0}};
        res[`XT_RES_LINK] <= emit_link;
        res[`XT_RES_STATE] <= `XT_JSTATE_ABORTED;
      end

      case (state_reg)
        S_IDLE: begin
          if (can_pick && trk_tracked[pick_link]) begin
            // Refuse a job whose link became tracked while it was queued
            set_state <= 1'b1;
            set_link <= pick_link;
            set_value <= `XT_JSTATE_REJECTED;
            res_valid <= 1'b1;
            res <= {`XT_RES_W{1'b0}};
            res[`XT_RES_LINK] <= pick_link;
            res[`XT_RES_STATE] <= `XT_JSTATE_REJECTED;
            res[`XT_RES_REASON] <= REASON_TRACKED[3:0];
          end else if (can_pick) begin
            job_reg <= rd_job;
            cfg_reg <= rd_cfg;
            saved_reg <= rd_saved;
            started_reg <= 1'b0;
            cleaned_reg <= 1'b0;
            outcome_reg <= OUT_PARK;
            state_reg <= S_ARM;
          end
        end
        S_ARM, S_ARMED: begin
          // End the job before its capture. From S_ARM the setup started there stops in its
          // wait state until the next pick restarts it, and cap_abort is harmless because
          // cap_arm never rose.
          if (abort_here || error_here) begin
            cap_abort   <= 1'b1;
            outcome_reg <= stop_outcome;
            state_reg   <= S_QUIESCE;
            quiet_reg   <= 6'd63;
          end else if (state_reg == S_ARM) begin
            capture_use_reg <= USE_INGRESS;
            state_reg <= S_ARMED;
          end else if (cap_start) begin
            cursor_set_reg <= 1'b0;
            prefill_reg <= 1'b0;
            started_reg <= 1'b1;
            time_reg <= cap_time;
            buffers_on_reg <= 1'b1;
            set_state <= 1'b1;
            set_link <= link;
            set_value <= `XT_JSTATE_ACTIVE;
            state_reg <= S_CAPTURE;
          end
        end
        S_CAPTURE: begin
          if (abort_here || error_here) begin
            cap_abort   <= 1'b1;
            outcome_reg <= stop_outcome;
            sched_stop  <= 1'b1;
            state_reg   <= S_STOP;
            quiet_reg   <= 6'd63;
          end else if (cap_drop) begin
            outcome_reg <= OUT_DROP;
            sched_stop  <= 1'b1;
            state_reg   <= S_STOP;
          end else if (cap_done) begin
            // Clear the verifier before the search. A job that ended between a candidate and
            // its grant leaves the candidate held there, and it would drop every cell result.
            verify_clear <= 1'b1;
            capture_use_reg <= USE_WIPE;
            excise_start <= excise_job;
            state_reg <= excise_job ? S_EXCISE : S_PREP;
          end else if (setup_ready && !cursor_set_reg) begin
            cursor_init <= !saved_reg;
            cursor_load <= saved_reg;
            cursor_set_reg <= 1'b1;
          end else if (cursor_set_reg && cursor_settled && kept && !prefill_reg && !excise_job) begin
            // Start the replica frames, the engine is idle during the capture
            sched_prefill <= 1'b1;
            prefill_reg   <= 1'b1;
          end
        end
        S_EXCISE: begin
          // Stop the excision frames and wait until the stage has drained
          if ((abort_here || error_here) && !excise_stop_reg) begin
            outcome_reg <= stop_outcome;
            if (excise_done) begin
              sched_stop <= 1'b1;
              state_reg  <= S_STOP;
            end else begin
              excise_stop <= 1'b1;
              excise_stop_reg <= 1'b1;
            end
          end else if (excise_stop_reg) begin
            if (excise_idle && !excise_stop) begin
              excise_stop_reg <= 1'b0;
              sched_stop <= 1'b1;
              state_reg <= S_STOP;
            end
          end else if (excise_done) begin
            cleaned_reg <= 1'b1;
            cleaned_shift_reg <= exc_shift;
            cleaned_zeroed_reg <= exc_zeroed;
            state_reg <= S_PREP;
          end
        end
        S_PREP: begin
          if (abort_here || error_here) begin
            outcome_reg <= stop_outcome;
            sched_stop  <= 1'b1;
            state_reg   <= S_STOP;
          end else if (cursor_set_reg) begin
            state_reg <= S_PREP_WAIT;
          end else if (setup_ready) begin
            cursor_init <= !saved_reg;
            cursor_load <= saved_reg;
            cursor_set_reg <= 1'b1;
            state_reg <= S_PREP_WAIT;
          end
        end
        S_PREP_WAIT: begin
          if (abort_here || error_here) begin
            outcome_reg <= stop_outcome;
            sched_stop  <= 1'b1;
            state_reg   <= S_STOP;
          end else if (cursor_settled) begin
            sched_restart <= !prefill_reg;
            sched_search <= prefill_reg;
            prefill_reg <= 1'b0;
            state_reg <= S_SEARCH;
          end
        end
        S_SEARCH: begin
          if (abort_here || error_here) begin
            outcome_reg <= stop_outcome;
            sched_stop  <= 1'b1;
            state_reg   <= S_STOP;
          end else if (s_cell_valid && s_cell_candidate) begin
            outcome_reg <= OUT_VERIFY;
            sched_stop  <= 1'b1;
            state_reg   <= S_STOP;
          end else if (s_cell_valid) begin
            if (last_cell) begin
              outcome_reg <= OUT_NOT_FOUND;
              sched_stop  <= 1'b1;
              state_reg   <= S_STOP;
            end else begin
              cursor_advance <= 1'b1;
              if (spent) begin
                outcome_reg <= OUT_PARK;
                sched_stop  <= 1'b1;
                state_reg   <= S_STOP;
              end
            end
          end
        end
        S_STOP: begin
          if ((abort_here || error_here) && overridable) outcome_reg <= stop_outcome;
          if (input_idle) begin
            flush_reg <= 1'b1;
            drain_wait_reg <= 2'd3;
            state_reg <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if ((abort_here || error_here) && overridable) outcome_reg <= stop_outcome;
          if (drain_wait_reg != 2'd0) drain_wait_reg <= drain_wait_reg - 1'b1;
          else if (drained && quiet_reg == 6'd0) begin
            if (outcome_reg == OUT_VERIFY && !abort_here && !error_here) begin
              verify_grant <= 1'b1;
              state_reg <= S_VERIFY;
            end else begin
              state_reg <= S_END;
            end
          end
        end
        S_VERIFY: begin
          if (abort_here || error_here) begin
            verify_abort <= 1'b1;
            outcome_reg <= stop_outcome;
            quiet_reg <= 6'd63;
            state_reg <= S_QUIESCE;
          end else if (s_vdone_valid && s_vdone_confirmed) begin
            outcome_reg <= OUT_DETECTED;
            detect_reg <= {`XT_RES_W{1'b0}};
            detect_reg[`XT_RES_NS] <= s_vdone_ns;
            detect_reg[`XT_RES_SEGMENT] <= s_vdone_segment;
            detect_reg[`XT_RES_BIN] <= s_vdone_bin;
            detect_reg[`XT_RES_FCW] <= s_vdone_fcw;
            detect_reg[`XT_RES_CHIPS] <= s_vdone_chips;
            detect_reg[`XT_RES_FRAC] <= s_vdone_frac;
            detect_reg[`XT_RES_METRIC] <= s_vdone_metric;
            state_reg <= S_END;
          end else if (s_vdone_valid) begin
            if (last_cell) begin
              outcome_reg <= OUT_NOT_FOUND;
              state_reg   <= S_END;
            end else begin
              cursor_advance <= 1'b1;
              if (spent) begin
                outcome_reg <= OUT_PARK;
                state_reg   <= S_END;
              end else begin
                state_reg <= S_PREP_WAIT;
              end
            end
          end
        end
        S_QUIESCE: begin
          if (quiet_reg == 6'd0) state_reg <= S_END;
        end
        S_END: begin
          // Wait out the result of an abort emitted in the cycle before
          if (!cursor_busy && !cursor_advance && !res_valid) begin
            capture_use_reg <= USE_NONE;
            buffers_on_reg <= 1'b0;
            set_state <= 1'b1;
            set_link <= link;
            state_reg <= S_IDLE;
            if (outcome_reg == OUT_PARK) begin
              save <= 1'b1;
              set_value <= `XT_JSTATE_QUEUED;
            end else if (outcome_reg == OUT_DROP) begin
              set_value <= `XT_JSTATE_QUEUED;
            end else begin
              set_value <= outcome_reg;
              res_valid <= 1'b1;
              res <= (outcome_reg == OUT_DETECTED) ? detect_reg : {`XT_RES_W{1'b0}};
              res[`XT_RES_LINK] <= link;
              res[`XT_RES_STATE] <= outcome_reg;
              res[`XT_RES_TIME] <= started_reg ? time_reg : {`XT_TIME_W{1'b0}};
              res[`XT_RES_CYCLES] <= started_reg ? cycles : 32'd0;
              res[`XT_RES_EXC_ON] <= cleaned_reg;
              res[`XT_RES_EXC_SHIFT] <= cleaned_reg ? cleaned_shift_reg : {`XT_EXC_SHIFT_W{1'b0}};
              res[`XT_RES_EXC_ZEROED] <= cleaned_reg ? cleaned_zeroed_reg : {`XT_EXC_COUNT_W{1'b0}};
            end

            // Hand the capture to the tracker
            if (outcome_reg == OUT_DETECTED && job_reg[`XT_JOB_HANDOFF]) begin
              ho_valid <= 1'b1;
              ho_hold_reg <= 1'b1;
              ho_cmd[`XT_HO_LINK] <= link;
              ho_cmd[`XT_HO_LOG2N] <= log2n;
              ho_cmd[`XT_HO_LOG2K] <= log2k;
              ho_cmd[`XT_HO_CHIPS] <= detect_reg[`XT_RES_CHIPS];
              ho_cmd[`XT_HO_FRAC] <= detect_reg[`XT_RES_FRAC];
              ho_cmd[`XT_HO_FCW] <= detect_reg[`XT_RES_FCW];
              ho_cmd[`XT_HO_TIME] <= time_reg;
              ho_cmd[`XT_HO_CFG] <= cfg_reg;
            end
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) saved_cell_reg <= {CELL_W{1'b0}};
    else if (state_reg == S_IDLE && can_pick) saved_cell_reg <= rd_cursor;
  end

  assign job_active = job_reg;
  assign code_cfg_active = cfg_reg;
  assign cap_arm = (state_reg == S_ARMED);
  assign cap_link = link;
  assign cap_log2n = log2n;
  assign cap_log2k = log2k;
  assign engine_busy = (state_reg > S_ARMED) || !drained;

endmodule
