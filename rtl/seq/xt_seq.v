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
    output wire                                ho_valid,
    output wire [                `XT_HO_W-1:0] ho_cmd,
    input  wire                                ho_done,
    output wire                                job_answer,
    output wire                                job_accept,
    output wire [            `XT_REASON_W-1:0] job_reason,
    output wire [  `XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    output wire                                engine_busy,
    output wire                                res_valid,
    output wire [               `XT_RES_W-1:0] res,
    // capture
    output wire                                cap_arm,
    output wire [              `XT_LINK_W-1:0] cap_link,
    output wire [             `XT_LOG2N_W-1:0] cap_log2n,
    output wire [             `XT_LOG2K_W-1:0] cap_log2k,
    output wire [             `XT_LOG2P_W-1:0] cap_log2p,
    output wire                                cap_abort,
    input  wire                                cap_start,
    input  wire [              `XT_TIME_W-1:0] cap_time,
    input  wire                                cap_half,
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
    output wire [             `XT_LOG2P_W-1:0] cfg_log2p,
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
    output wire [         `XT_EXC_FRAME_W-1:0] m_exc_frame,
    output wire [                         1:0] m_exc_phase,
    output wire [             `XT_LANE_AW-1:0] m_exc_base0,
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
    output wire                                verify_grant,
    output wire                                verify_abort,
    output wire                                verify_clear,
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
  localparam USE_INGRESS = 2'd1;
  localparam USE_TRACKER = 2'd3;

  localparam S_ARM = 4'd1;
  localparam S_ARMED = 4'd2;

  // Job control
  wire [3:0] state_reg;
  wire [`XT_JOB_W-1:0] job_reg;
  wire [`XT_CODE_CFG_W-1:0] cfg_reg;
  wire [CELL_W-1:0] saved_cell_reg;
  wire [1:0] capture_use0_reg;
  wire [1:0] capture_use1_reg;
  wire cap_complete_reg;
  wire buffers_on_reg;
  wire flush_reg;
  wire ho_hold_reg;

  // Job fields
  wire [`XT_LINK_W-1:0] link = job_reg[`XT_JOB_LINK];
  wire [`XT_LOG2N_W-1:0] log2n = job_reg[`XT_JOB_LOG2N];
  wire [`XT_LOG2K_W-1:0] log2k = job_reg[`XT_JOB_LOG2K];
  wire [`XT_LOG2P_W-1:0] log2p = job_reg[`XT_JOB_LOG2P];
  wire [CW-1:0] step = job_reg[`XT_JOB_STEP];
  wire [CW-1:0] span = job_reg[`XT_JOB_WIN_SPAN];
  wire [7:0] bin_count = job_reg[`XT_JOB_BINS];
  wire [31:0] center_fcw = job_reg[`XT_JOB_CENTER_FCW];
  wire [31:0] step_fcw = job_reg[`XT_JOB_STEP_FCW];
  wire [31:0] budget = job_reg[`XT_JOB_BUDGET];
  wire [CW-1:0] length = cfg_reg[`XT_CODE_LENGTH];

  // Job store
  wire pick_valid;
  wire [`XT_LINK_W-1:0] pick_link;
  wire [`XT_JOB_W-1:0] rd_job;
  wire [`XT_CODE_CFG_W-1:0] rd_cfg;
  wire rd_saved;
  wire [CELL_W-1:0] rd_cursor;
  wire set_state;
  wire [`XT_LINK_W-1:0] set_link;
  wire [`XT_JSTATE_W-1:0] set_value;
  wire save;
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
  wire [3:0] slots;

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
  wire cursor_init;
  wire cursor_load;
  wire cursor_advance;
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
  wire excise_start;
  wire excise_stop;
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
  wire sched_restart;
  wire sched_prefill;
  wire sched_search;
  wire sched_stop;
  wire x_go_valid;
  wire [`XT_KIND_W-1:0] x_go_kind;
  wire x_go_chan;
  wire [1:0] x_go_term;
  wire [2:0] x_go_slot;
  wire x_end_valid;
  wire [`XT_KIND_W-1:0] x_end_kind;
  wire x_end_chan;
  wire [2:0] x_end_slot;
  wire [7:0] x_ready;
  wire [7:0] slot_ready;
  wire [8*16-1:0] slot_tag;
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
      .log2p(log2p),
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
      .go_term(x_go_term),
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
      .cap_complete(cap_complete_reg),
      .log2n(log2n),
      .log2k(log2k),
      .log2p(log2p),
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

  // Capture banks: channel 1 and channel 2
  wire pack_writes = excise_active && excise_ingress;
  wire [1:0] capture_use0 = ho_hold_reg ? USE_TRACKER :
      pack_writes ? USE_INGRESS : capture_use0_reg;
  wire [1:0] capture_use1 = ho_hold_reg ? USE_TRACKER :
      pack_writes ? USE_INGRESS : capture_use1_reg;

  // Bank owners
  xt_seq_banks #(
      .EXCISE_FRAMES(EXCISE_FRAMES)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .log2n(log2n),
      .log2k(log2k),
      .log2p(log2p),
      .kept(kept),
      .slots(slots),
      .capture_use0(capture_use0),
      .capture_use1(capture_use1),
      .buffers_on(buffers_on_reg),
      .clear(state_reg == S_ARM),
      .excise_on(excise_active),
      .excise_engine(excise_engine),
      .go_valid(x_go_valid),
      .go_kind(x_go_kind),
      .go_chan(x_go_chan),
      .go_term(x_go_term),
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
                         mem_err_pulse[0], job_reg[`XT_JOB_CDC], job_reg[`XT_JOB_AID], walk_done, s_cell_step, s_cell_bin, cursor_bin, cursor_step};

  // Job state machine
  xt_seq_control #(
      .CELL_W(CELL_W)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .job_abort(job_abort),
      .job_abort_link(job_abort_link),
      .trk_tracked(trk_tracked),
      .link_state(link_state),
      .ho_done(ho_done),
      .pick_valid(pick_valid),
      .pick_link(pick_link),
      .rd_job(rd_job),
      .rd_cfg(rd_cfg),
      .rd_saved(rd_saved),
      .rd_cursor(rd_cursor),
      .cap_start(cap_start),
      .cap_time(cap_time),
      .cap_half(cap_half),
      .cap_done(cap_done),
      .cap_drop(cap_drop),
      .mem_error(mem_err_pulse[4:1]),
      .setup_ready(setup_ready),
      .kept(kept),
      .cycles(cycles),
      .spent(spent),
      .cursor_busy(cursor_busy),
      .cursor_last_step(cursor_last_step),
      .cursor_last_bin(cursor_last_bin),
      .input_idle(input_idle),
      .drained(drained),
      .banks_free(banks_free),
      .excise_idle(excise_idle),
      .excise_done(excise_done),
      .exc_shift(exc_shift),
      .exc_zeroed(exc_zeroed),
      .s_cell_valid(s_cell_valid),
      .s_cell_candidate(s_cell_candidate),
      .s_vdone_valid(s_vdone_valid),
      .s_vdone_confirmed(s_vdone_confirmed),
      .s_vdone_chips(s_vdone_chips),
      .s_vdone_frac(s_vdone_frac),
      .s_vdone_segment(s_vdone_segment),
      .s_vdone_ns(s_vdone_ns),
      .s_vdone_bin(s_vdone_bin),
      .s_vdone_fcw(s_vdone_fcw),
      .s_vdone_metric(s_vdone_metric),
      .state_reg(state_reg),
      .job_reg(job_reg),
      .cfg_reg(cfg_reg),
      .saved_cell_reg(saved_cell_reg),
      .capture_use0_reg(capture_use0_reg),
      .capture_use1_reg(capture_use1_reg),
      .cap_complete_reg(cap_complete_reg),
      .buffers_on_reg(buffers_on_reg),
      .flush_reg(flush_reg),
      .ho_hold_reg(ho_hold_reg),
      .can_pick(can_pick),
      .set_state(set_state),
      .set_link(set_link),
      .set_value(set_value),
      .save(save),
      .cursor_init(cursor_init),
      .cursor_load(cursor_load),
      .cursor_advance(cursor_advance),
      .sched_restart(sched_restart),
      .sched_prefill(sched_prefill),
      .sched_search(sched_search),
      .sched_stop(sched_stop),
      .excise_start(excise_start),
      .excise_stop(excise_stop),
      .cap_abort(cap_abort),
      .verify_grant(verify_grant),
      .verify_abort(verify_abort),
      .verify_clear(verify_clear),
      .res_valid(res_valid),
      .res(res),
      .ho_valid(ho_valid),
      .ho_cmd(ho_cmd)
  );

  assign job_active = job_reg;
  assign code_cfg_active = cfg_reg;
  assign cap_arm = (state_reg == S_ARMED);
  assign cap_link = link;
  assign cap_log2n = log2n;
  assign cap_log2k = log2k;
  assign cap_log2p = log2p;
  assign cfg_log2p = log2p;
  assign engine_busy = (state_reg > S_ARMED) || !drained;

endmodule
