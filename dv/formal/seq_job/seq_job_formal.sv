// Sequencer job proof harness
`include "xt_defs.vh"

module seq_job_formal (
    input logic                  clk,
    input logic                  rst_in,
    input logic                  job_submit,
    input logic                  job_link,
    input logic [           1:0] job_steps,
    input logic [           1:0] job_bins,
    input logic                  job_handoff,
    input logic                  job_abort,
    input logic [`XT_LINK_W-1:0] job_abort_link,
    input logic [ `XT_LINKS-1:0] trk_tracked,
    input logic                  ho_done,
    input logic                  cap_start,
    input logic                  cap_done,
    input logic                  cap_drop,
    input logic [           5:0] mem_err_pulse,
    input logic                  s_cell_valid,
    input logic                  s_cell_candidate,
    input logic                  s_vdone_valid,
    input logic                  s_vdone_confirmed,
    input logic [`XT_LINK_W-1:0] chosen_link,
    input logic                  sched_idle,
    input logic                  sched_drained,
    input logic                  setup_ready,
    input logic                  setup_kept,
    input logic                  budget_spent
);

  // Jobs of N = 1,024, F = 4, Nth = 2 and K = 1 with steps of 1,024 chips,
  // one to three steps and one to three bins, on links 0 and 1. The budget
  // flag is free, so the budget field stays zero
  localparam logic [`XT_CODE_W-1:0] STEP = 25'd1024;
  localparam logic [`XT_CODE_W-1:0] LENGTH = 25'd4095;

  logic [`XT_JOB_W-1:0] job;
  logic [`XT_LINKS*`XT_CODE_CFG_W-1:0] code_cfg_all;

  always_comb begin
    job = '0;
    job[`XT_JOB_LINK] = {2'd0, job_link};
    job[`XT_JOB_LOG2N] = 4'd10;
    job[`XT_JOB_F] = 6'd4;
    job[`XT_JOB_NTH] = 3'd2;
    job[`XT_JOB_HANDOFF] = job_handoff;
    job[`XT_JOB_STEP] = STEP;
    job[`XT_JOB_WIN_SPAN] = STEP * 25'(job_steps);
    job[`XT_JOB_BINS] = {6'd0, job_bins};
    for (int l = 0; l < `XT_LINKS; l++) begin
      code_cfg_all[l*`XT_CODE_CFG_W+:`XT_CODE_CFG_W] = {LENGTH, 25'd1, 5'd12, 25'h000829};
    end
  end

  m_job_size :
  assume property (@(posedge clk) job_steps != 2'd0 && job_bins != 2'd0);

  logic rst_n;
  logic ho_valid;
  logic [`XT_HO_W-1:0] ho_cmd;
  logic job_answer;
  logic job_accept;
  logic [`XT_REASON_W-1:0] job_reason;
  logic [`XT_LINKS*`XT_JSTATE_W-1:0] link_state;
  logic engine_busy;
  logic res_valid;
  logic [`XT_RES_W-1:0] res;
  logic cap_arm;
  logic [`XT_LINK_W-1:0] cap_link;
  logic [`XT_LOG2N_W-1:0] cap_log2n;
  logic [`XT_LOG2K_W-1:0] cap_log2k;
  logic cap_abort;
  logic [`XT_BANKS*`XT_PORT_W-1:0] bank_owner;
  logic [2:0] m_prep_valid;
  logic [3*`XT_DESC_W-1:0] m_prep_desc;
  logic [2:0] m_go;
  logic [2:0] m_flush;
  logic [`XT_JOB_W-1:0] job_active;
  logic [`XT_CODE_CFG_W-1:0] code_cfg_active;
  logic verify_grant;
  logic verify_abort;

  // Start in reset, then reset at will
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_seq dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_submit       (job_submit),
      .job              (job),
      .job_abort        (job_abort),
      .job_abort_link   (job_abort_link),
      .code_cfg_all     (code_cfg_all),
      .trk_tracked      (trk_tracked),
      .ho_valid         (ho_valid),
      .ho_cmd           (ho_cmd),
      .ho_done          (ho_done),
      .job_answer       (job_answer),
      .job_accept       (job_accept),
      .job_reason       (job_reason),
      .link_state       (link_state),
      .engine_busy      (engine_busy),
      .res_valid        (res_valid),
      .res              (res),
      .cap_arm          (cap_arm),
      .cap_link         (cap_link),
      .cap_log2n        (cap_log2n),
      .cap_log2k        (cap_log2k),
      .cap_abort        (cap_abort),
      .cap_start        (cap_start),
      .cap_time         (48'd0),
      .cap_half         (1'b0),
      .cap_done         (cap_done),
      .cap_drop         (cap_drop),
      .bank_owner       (bank_owner),
      .mem_err_pulse    (mem_err_pulse),
      .m_prep_valid     (m_prep_valid),
      .s_prep_ready     (3'd0),
      .m_prep_desc      (m_prep_desc),
      .s_prep_done      (3'd0),
      .m_go             (m_go),
      .m_flush          (m_flush),
      .job_active       (job_active),
      .code_cfg_active  (code_cfg_active),
      .s_fr_valid       (1'b0),
      .s_fr_last        (1'b0),
      .s_eng_valid      (1'b0),
      .s_eng_last       (1'b0),
      .s_done_valid     (1'b0),
      .s_done_desc      ({`XT_DESC_W{1'b0}}),
      .m_exc_valid      (),
      .s_exc_ready      (1'b0),
      .m_exc_pass       (),
      .m_exc_frame      (),
      .m_exc_phase      (),
      .m_exc_base0      (),
      .m_exc_desc       (),
      .s_exc_done       (4'd0),
      .m_exc_flush      (),
      .exc_shift        ({`XT_EXC_SHIFT_W{1'b0}}),
      .exc_zeroed       ({`XT_EXC_COUNT_W{1'b0}}),
      .s_cell_valid     (s_cell_valid),
      .s_cell_step      (16'd0),
      .s_cell_bin       (8'd0),
      .s_cell_candidate (s_cell_candidate),
      .verify_grant     (verify_grant),
      .verify_abort     (verify_abort),
      .s_vdone_valid    (s_vdone_valid),
      .s_vdone_confirmed(s_vdone_confirmed),
      .s_vdone_chips    ({`XT_CODE_W{1'b0}}),
      .s_vdone_frac     (8'd0),
      .s_vdone_segment  (8'd0),
      .s_vdone_ns       (3'd0),
      .s_vdone_bin      (8'd0),
      .s_vdone_fcw      (32'd0),
      .s_vdone_metric   (32'd0)
  );

  // Read the job store and the saved cursors
  localparam int CELL_W = 188;

  logic [`XT_LINKS*`XT_JOB_W-1:0] store_job;
  logic [`XT_LINKS*CELL_W-1:0] store_cursor;

  always_comb begin
    for (int l = 0; l < `XT_LINKS; l++) begin
      store_job[l*`XT_JOB_W+:`XT_JOB_W] = dut.u_queue.job_store_reg[l];
      store_cursor[l*CELL_W+:CELL_W] = dut.u_queue.cursor_store_reg[l];
    end
  end

  xt_seq_formal_sva u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .state_reg       (dut.state_reg),
      .job_reg         (dut.job_reg),
      .job_submit      (job_submit),
      .job_answer      (job_answer),
      .job_abort       (job_abort),
      .job_abort_link  (job_abort_link),
      .accept          (dut.u_queue.accept_now),
      .accept_job      (dut.u_queue.sub_job_reg),
      .cap_arm         (cap_arm),
      .cap_start       (cap_start),
      .cap_done        (cap_done),
      .cap_drop        (cap_drop),
      .cap_abort       (cap_abort),
      .sched_stop      (dut.sched_stop),
      .sched_start     (dut.sched_restart || dut.sched_search || dut.sched_prefill),
      .flush           (dut.flush_reg),
      .input_idle      (dut.input_idle),
      .drained         (dut.drained),
      .setup_ready     (dut.setup_ready),
      .s_cell_valid    (s_cell_valid),
      .s_cell_candidate(s_cell_candidate),
      .verify_grant    (verify_grant),
      .verify_abort    (verify_abort),
      .s_vdone_valid   (s_vdone_valid),
      .abort_here      (dut.u_control.abort_here),
      .error_here      (dut.u_control.error_here),
      .cursor_step     (dut.cursor_step),
      .cursor_bin      (dut.cursor_bin_index),
      .cursor_busy     (dut.cursor_busy),
      .cursor_advance  (dut.cursor_advance),
      .res_valid       (res_valid),
      .res             (res),
      .chosen_free     (chosen_link),
      .link_state      (link_state),
      .store_saved     (dut.u_queue.saved_reg),
      .store_job       (store_job),
      .store_cursor    (store_cursor),
      .saved           (dut.u_control.saved_reg),
      .saved_cell      (dut.saved_cell_reg),
      .cursor_cell     (dut.cursor_cell),
      .cursor_init     (dut.cursor_init),
      .cursor_load     (dut.cursor_load),
      .cursor_set      (dut.u_control.cursor_set_reg),
      .save            (dut.save),
      .submit_stages   ({dut.u_queue.stage2_reg, dut.u_queue.stage1_reg}),
      .abort_pending   (dut.u_control.abort_pending_reg),
      .set_state       (dut.set_state),
      .set_link        (dut.set_link),
      .set_value       (dut.set_value),
      .outcome         (dut.u_control.outcome_reg),
      .drain_wait      (dut.u_control.drain_wait_reg)
  );

  // Jobs of these proofs never ask for excision, so the excision stage stays idle; the facts are
  // asserted so that the induction may use them
  logic no_excise_store;
  always_comb begin
    no_excise_store = 1'b1;
    for (int l = 0; l < `XT_LINKS; l++)
      if (store_job[l*`XT_JOB_W+`XT_JOB_EXCISE] &&
          (link_state[3*l+:3] == `XT_JSTATE_QUEUED || link_state[3*l+:3] == `XT_JSTATE_ACTIVE))
        no_excise_store = 1'b0;
  end

  a_no_excise_job :
  assert property (@(posedge clk) !rst_n || (no_excise_store && !dut.job_reg[`XT_JOB_EXCISE] &&
                                           (!dut.u_queue.sub_job_reg[`XT_JOB_EXCISE] ||
                                            !(dut.u_queue.stage1_reg || dut.u_queue.stage2_reg ||
                                              job_answer))));
  a_excise_idle :
  assert property (@(posedge clk) !rst_n || (dut.state_reg != 4'd12 && !dut.excise_start &&
                                           !dut.excise_stop && !dut.u_control.excise_stop_reg &&
                                           !dut.u_control.cleaned_reg && !dut.excise_active &&
                                           dut.excise_idle && dut.excise_engine == '0 &&
                                           !dut.u_excise.m_prep_valid && !dut.u_excise.m_go &&
                                           !dut.u_excise.m_cmd_valid && !dut.u_excise.m_flush));

endmodule
