// Job control state machine
`include "xt_defs.vh"

module xt_seq_control #(
    parameter CELL_W = 188
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // registers and job store
    input  wire                              job_abort,
    input  wire [            `XT_LINK_W-1:0] job_abort_link,
    input  wire [             `XT_LINKS-1:0] trk_tracked,
    input  wire [`XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    input  wire                              ho_done,
    input  wire                              pick_valid,
    input  wire [            `XT_LINK_W-1:0] pick_link,
    input  wire [             `XT_JOB_W-1:0] rd_job,
    input  wire [        `XT_CODE_CFG_W-1:0] rd_cfg,
    input  wire                              rd_saved,
    input  wire [                CELL_W-1:0] rd_cursor,
    // capture
    input  wire                              cap_start,
    input  wire [            `XT_TIME_W-1:0] cap_time,
    input  wire                              cap_half,
    input  wire                              cap_done,
    input  wire                              cap_drop,
    input  wire [                       3:0] mem_error,
    // search units
    input  wire                              setup_ready,
    input  wire                              kept,
    input  wire [                      31:0] cycles,
    input  wire                              spent,
    input  wire                              cursor_busy,
    input  wire                              cursor_last_step,
    input  wire                              cursor_last_bin,
    input  wire                              input_idle,
    input  wire                              drained,
    input  wire                              banks_free,
    input  wire                              excise_idle,
    input  wire                              excise_done,
    input  wire [       `XT_EXC_SHIFT_W-1:0] exc_shift,
    input  wire [       `XT_EXC_COUNT_W-1:0] exc_zeroed,
    // verifier
    input  wire                              s_cell_valid,
    input  wire                              s_cell_candidate,
    input  wire                              s_vdone_valid,
    input  wire                              s_vdone_confirmed,
    input  wire [            `XT_CODE_W-1:0] s_vdone_chips,
    input  wire [                       7:0] s_vdone_frac,
    input  wire [                       7:0] s_vdone_segment,
    input  wire [                       2:0] s_vdone_ns,
    input  wire [                       7:0] s_vdone_bin,
    input  wire [                      31:0] s_vdone_fcw,
    input  wire [                      31:0] s_vdone_metric,
    // job state
    output reg  [                       3:0] state_reg,
    output reg  [             `XT_JOB_W-1:0] job_reg,
    output reg  [        `XT_CODE_CFG_W-1:0] cfg_reg,
    output reg  [                CELL_W-1:0] saved_cell_reg,
    output reg  [                       1:0] capture_use0_reg,
    output reg  [                       1:0] capture_use1_reg,
    output reg                               cap_complete_reg,
    output reg                               buffers_on_reg,
    output reg                               flush_reg,
    output reg                               ho_hold_reg,
    output wire                              can_pick,
    // job store writes
    output reg                               set_state,
    output reg  [            `XT_LINK_W-1:0] set_link,
    output reg  [          `XT_JSTATE_W-1:0] set_value,
    output reg                               save,
    // unit controls
    output reg                               cursor_init,
    output reg                               cursor_load,
    output reg                               cursor_advance,
    output reg                               sched_restart,
    output reg                               sched_prefill,
    output reg                               sched_search,
    output reg                               sched_stop,
    output reg                               excise_start,
    output reg                               excise_stop,
    // capture and verifier
    output reg                               cap_abort,
    output reg                               verify_grant,
    output reg                               verify_abort,
    output reg                               verify_clear,
    // results and handoff
    output reg                               res_valid,
    output reg  [             `XT_RES_W-1:0] res,
    output reg                               ho_valid,
    output reg  [              `XT_HO_W-1:0] ho_cmd
);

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

  reg started_reg;
  reg [`XT_TIME_W-1:0] time_reg;
  reg [5:0] quiet_reg;
  reg [1:0] drain_wait_reg;
  reg [`XT_LINKS-1:0] abort_pending_reg;
  reg [`XT_RES_W-1:0] detect_reg;
  reg cursor_set_reg;
  reg prefill_reg;
  reg excise_stop_reg;
  reg half_reg;
  reg cleaned_reg;
  reg [`XT_EXC_SHIFT_W-1:0] cleaned_shift_reg;
  reg [`XT_EXC_COUNT_W-1:0] cleaned_zeroed_reg;
  reg [2:0] outcome_reg;
  reg saved_reg;
  wire abort_here;
  wire error_here;

  // Job fields
  wire [`XT_LINK_W-1:0] link = job_reg[`XT_JOB_LINK];
  wire [`XT_LOG2N_W-1:0] log2n = job_reg[`XT_JOB_LOG2N];
  wire [`XT_LOG2K_W-1:0] log2k = job_reg[`XT_JOB_LOG2K];
  wire excise_job = job_reg[`XT_JOB_EXCISE];

  // Job events
  wire busy_job = (state_reg != S_IDLE);
  assign abort_here = job_abort && busy_job && (job_abort_link == link);
  assign error_here = busy_job && (|mem_error);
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
      capture_use0_reg <= USE_NONE;
      capture_use1_reg <= USE_NONE;
      cap_complete_reg <= 1'b0;
      half_reg <= 1'b0;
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
            half_reg <= 1'b0;
            cap_complete_reg <= 1'b0;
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
            capture_use0_reg <= USE_INGRESS;
            capture_use1_reg <= USE_INGRESS;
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
            // A slot of one beat with tlast drops its capture in the cycle of the start
            if (cap_drop) begin
              outcome_reg <= OUT_DROP;
              sched_stop  <= 1'b1;
              state_reg   <= S_STOP;
            end else begin
              state_reg <= S_CAPTURE;
            end
          end
        end
        S_CAPTURE: begin
          // An excision job past cap_half stops its stage and drains it in S_EXCISE
          if (abort_here || error_here || cap_drop) begin
            if (abort_here || error_here) begin
              cap_abort   <= 1'b1;
              outcome_reg <= stop_outcome;
              quiet_reg   <= 6'd63;
            end else begin
              outcome_reg <= OUT_DROP;
            end
            sched_stop <= !half_reg;
            excise_stop <= half_reg;
            excise_stop_reg <= half_reg;
            state_reg <= half_reg ? S_EXCISE : S_STOP;
          end else if (cap_done) begin
            // Clear the verifier before the search. A job that ended between a candidate and
            // its grant leaves the candidate held there, and it would drop every cell result.
            verify_clear <= 1'b1;
            capture_use0_reg <= USE_WIPE;
            capture_use1_reg <= USE_WIPE;
            cap_complete_reg <= 1'b1;
            excise_start <= excise_job && !half_reg;
            state_reg <= excise_job ? S_EXCISE : S_PREP;
          end else if (cap_half && excise_job) begin
            // Clean the frames 0 while channel 2 is captured
            capture_use0_reg <= USE_WIPE;
            half_reg <= 1'b1;
            excise_start <= 1'b1;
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
          if ((abort_here || error_here) && overridable) outcome_reg <= stop_outcome;
          if (excise_stop_reg) begin
            if (excise_idle && !excise_stop) begin
              excise_stop_reg <= 1'b0;
              sched_stop <= 1'b1;
              state_reg <= S_STOP;
            end
          end else if (abort_here || error_here) begin
            if (excise_done) begin
              sched_stop <= 1'b1;
              state_reg  <= S_STOP;
            end else begin
              excise_stop <= 1'b1;
              excise_stop_reg <= 1'b1;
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
            capture_use0_reg <= USE_NONE;
            capture_use1_reg <= USE_NONE;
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
              ho_cmd[`XT_HO_LOG2P] <= job_reg[`XT_JOB_LOG2P];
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

endmodule
