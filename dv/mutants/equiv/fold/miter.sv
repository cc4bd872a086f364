// Fold miter for the reset values of last2_reg (FOLD_LAST2) and active_f_reg
`include "xt_defs.vh"

module miter (
    input wire                      clk,
    input wire                      rst_n,
    input wire [     `XT_JOB_W-1:0] job,
    input wire [`XT_CODE_CFG_W-1:0] code_cfg,
    input wire                      s_prep_valid,
    input wire [    `XT_DESC_W-1:0] s_prep_desc,
    input wire                      go,
    input wire                      flush,
    input wire                      m_jreq_ready,
    input wire                      s_jresp_valid,
    input wire [    `XT_CODE_W-1:0] s_jresp_state,
    input wire [    `XT_CODE_W-1:0] s_jresp_phase
);

  wire                      s_prep_ready[0:1];
  wire                      prep_done   [0:1];
  wire                      m_jreq_valid[0:1];
  wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg  [0:1];
  wire [    `XT_CODE_W-1:0] m_jreq_phase[0:1];
  wire                      m_fr_valid  [0:1];
  wire                      m_fr_first  [0:1];
  wire                      m_fr_last   [0:1];
  wire [ `XT_FR_DATA_W-1:0] m_fr_data0  [0:1];
  wire [ `XT_FR_DATA_W-1:0] m_fr_data1  [0:1];
  wire [    `XT_DESC_W-1:0] m_fr_desc   [0:1];
  wire [  `XT_FR_EXP_W-1:0] m_fr_exp    [0:1];

  xt_fold gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .code_cfg     (code_cfg),
      .s_prep_valid (s_prep_valid),
      .s_prep_ready (s_prep_ready[0]),
      .s_prep_desc  (s_prep_desc),
      .prep_done    (prep_done[0]),
      .go           (go),
      .flush        (flush),
      .m_jreq_valid (m_jreq_valid[0]),
      .m_jreq_ready (m_jreq_ready),
      .m_jreq_cfg   (m_jreq_cfg[0]),
      .m_jreq_phase (m_jreq_phase[0]),
      .s_jresp_valid(s_jresp_valid),
      .s_jresp_state(s_jresp_state),
      .s_jresp_phase(s_jresp_phase),
      .m_fr_valid   (m_fr_valid[0]),
      .m_fr_first   (m_fr_first[0]),
      .m_fr_last    (m_fr_last[0]),
      .m_fr_data0   (m_fr_data0[0]),
      .m_fr_data1   (m_fr_data1[0]),
      .m_fr_desc    (m_fr_desc[0]),
      .m_fr_exp     (m_fr_exp[0])
  );

  xt_fold_gate gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .code_cfg     (code_cfg),
      .s_prep_valid (s_prep_valid),
      .s_prep_ready (s_prep_ready[1]),
      .s_prep_desc  (s_prep_desc),
      .prep_done    (prep_done[1]),
      .go           (go),
      .flush        (flush),
      .m_jreq_valid (m_jreq_valid[1]),
      .m_jreq_ready (m_jreq_ready),
      .m_jreq_cfg   (m_jreq_cfg[1]),
      .m_jreq_phase (m_jreq_phase[1]),
      .s_jresp_valid(s_jresp_valid),
      .s_jresp_state(s_jresp_state),
      .s_jresp_phase(s_jresp_phase),
      .m_fr_valid   (m_fr_valid[1]),
      .m_fr_first   (m_fr_first[1]),
      .m_fr_last    (m_fr_last[1]),
      .m_fr_data0   (m_fr_data0[1]),
      .m_fr_data1   (m_fr_data1[1]),
      .m_fr_desc    (m_fr_desc[1]),
      .m_fr_exp     (m_fr_exp[1])
  );

  // Mark the first step
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Registers without reset, and those that steer them during reset
  wire same_unreset =
      (gold.hold_desc_reg == gate.hold_desc_reg) &&
      (gold.hold_cfg_reg == gate.hold_cfg_reg) &&
      (gold.hold_n_reg == gate.hold_n_reg) &&
      (gold.hold_excess_reg == gate.hold_excess_reg) &&
      (gold.segment_phase_reg == gate.segment_phase_reg) &&
      (gold.segment_next_reg == gate.segment_next_reg) &&
      (gold.phase_sum_reg == gate.phase_sum_reg) &&
      (gold.phase_over_reg == gate.phase_over_reg) &&
      (gold.bank_state_reg[0] == gate.bank_state_reg[0]) &&
      (gold.bank_state_reg[1] == gate.bank_state_reg[1]) &&
      (gold.bank_phase_reg[0] == gate.bank_phase_reg[0]) &&
      (gold.bank_phase_reg[1] == gate.bank_phase_reg[1]) &&
      (gold.launch_desc_reg == gate.launch_desc_reg) &&
      (gold.launch_cfg_reg == gate.launch_cfg_reg) &&
      (gold.launch_f_reg == gate.launch_f_reg) &&
      (gold.active_desc_reg == gate.active_desc_reg) &&
      (gold.f1_reg == gate.f1_reg) &&
      (gold.ones1_reg[0] == gate.ones1_reg[0]) &&
      (gold.ones1_reg[1] == gate.ones1_reg[1]) &&
      (gold.ones1_reg[2] == gate.ones1_reg[2]) &&
      (gold.ones1_reg[3] == gate.ones1_reg[3]) &&
      (gold.f2_reg == gate.f2_reg) &&
      (gold.ones2_reg == gate.ones2_reg) &&
      (gold.request_wait_reg == gate.request_wait_reg) &&
      (gold.request_drop_reg == gate.request_drop_reg) &&
      (gold.answer_count_reg == gate.answer_count_reg);

  // Register pairs outside the mutation, held equal after reset
`ifdef FOLD_LAST2
  wire same_ungated =
      (gold.active_f_reg == gate.active_f_reg) &&
      (gold.f1_reg == gate.f1_reg) &&
      (gold.f2_reg == gate.f2_reg);
`else
  wire same_ungated = (gold.last2_reg == gate.last2_reg);
`endif

  // Register pairs held equal after reset
  wire same_state =
      (gold.hold_valid_reg == gate.hold_valid_reg) &&
      (gold.prep_fresh_reg == gate.prep_fresh_reg) &&
      (gold.hold_f_reg == gate.hold_f_reg) &&
      (gold.request_count_reg == gate.request_count_reg) &&
      (gold.answer_count_reg == gate.answer_count_reg) &&
      (gold.request_valid_reg == gate.request_valid_reg) &&
      (gold.request_wait_reg == gate.request_wait_reg) &&
      (gold.request_drop_reg == gate.request_drop_reg) &&
      (gold.bank_busy_reg == gate.bank_busy_reg) &&
      (gold.launch_reg == gate.launch_reg) &&
      (gold.lead_reg == gate.lead_reg) &&
      (gold.stream_reg == gate.stream_reg) &&
      (gold.beat_reg == gate.beat_reg) &&
      (gold.beat_last_reg == gate.beat_last_reg) &&
      (gold.active_mask_reg == gate.active_mask_reg) &&
      (gold.hold_desc_reg == gate.hold_desc_reg) &&
      (gold.hold_cfg_reg == gate.hold_cfg_reg) &&
      (gold.hold_n_reg == gate.hold_n_reg) &&
      (gold.hold_excess_reg == gate.hold_excess_reg) &&
      (gold.segment_phase_reg == gate.segment_phase_reg) &&
      (gold.segment_next_reg == gate.segment_next_reg) &&
      (gold.phase_sum_reg == gate.phase_sum_reg) &&
      (gold.phase_over_reg == gate.phase_over_reg) &&
      (gold.bank_state_reg[0] == gate.bank_state_reg[0]) &&
      (gold.bank_state_reg[1] == gate.bank_state_reg[1]) &&
      (gold.bank_phase_reg[0] == gate.bank_phase_reg[0]) &&
      (gold.bank_phase_reg[1] == gate.bank_phase_reg[1]) &&
      (gold.launch_desc_reg == gate.launch_desc_reg) &&
      (gold.launch_cfg_reg == gate.launch_cfg_reg) &&
      (gold.launch_f_reg == gate.launch_f_reg) &&
      (gold.active_desc_reg == gate.active_desc_reg) &&
      (gold.ones1_reg[0] == gate.ones1_reg[0]) &&
      (gold.ones1_reg[1] == gate.ones1_reg[1]) &&
      (gold.ones1_reg[2] == gate.ones1_reg[2]) &&
      (gold.ones1_reg[3] == gate.ones1_reg[3]) &&
      (gold.ones2_reg == gate.ones2_reg) &&
      same_ungated &&
      (gold.valid1_reg == gate.valid1_reg) &&
      (gold.first1_reg == gate.first1_reg) &&
      (gold.last1_reg == gate.last1_reg) &&
      (gold.valid2_reg == gate.valid2_reg) &&
      (gold.first2_reg == gate.first2_reg) &&
      (gold.valid3_reg == gate.valid3_reg) &&
      (gold.first3_reg == gate.first3_reg) &&
      (gold.last3_reg == gate.last3_reg) &&
      (gold.value3_reg == gate.value3_reg) &&
      (gold.desc3_reg == gate.desc3_reg) &&
      (gold.g_segment[0].u_gen.state_reg == gate.g_segment[0].u_gen.state_reg) &&
      (gold.g_segment[0].u_gen.phase_reg == gate.g_segment[0].u_gen.phase_reg) &&
      (gold.g_segment[0].u_gen.last_reg == gate.g_segment[0].u_gen.last_reg) &&
      (gold.g_segment[0].u_gen.last2_reg == gate.g_segment[0].u_gen.last2_reg) &&
      (gold.g_segment[0].u_gen.chip_reg == gate.g_segment[0].u_gen.chip_reg) &&
      (gold.g_segment[0].u_gen.mask_reg == gate.g_segment[0].u_gen.mask_reg) &&
      (gold.g_segment[0].u_gen.top_reg == gate.g_segment[0].u_gen.top_reg) &&
      (gold.g_segment[0].u_gen.tap1_reg == gate.g_segment[0].u_gen.tap1_reg) &&
      (gold.g_segment[0].u_gen.init_reg == gate.g_segment[0].u_gen.init_reg) &&
      (gold.g_segment[0].u_gen.init1_reg == gate.g_segment[0].u_gen.init1_reg) &&
      (gold.g_segment[0].u_gen.length_m3_reg == gate.g_segment[0].u_gen.length_m3_reg) &&
      (gold.g_segment[0].u_gen.length_m4_reg == gate.g_segment[0].u_gen.length_m4_reg) &&
      (gold.g_segment[0].u_gen.length1_reg == gate.g_segment[0].u_gen.length1_reg) &&
      (gold.g_segment[0].u_gen.length2_reg == gate.g_segment[0].u_gen.length2_reg) &&
      (gold.g_segment[0].u_gen.length3_reg == gate.g_segment[0].u_gen.length3_reg) &&
      (gold.g_segment[1].u_gen.state_reg == gate.g_segment[1].u_gen.state_reg) &&
      (gold.g_segment[1].u_gen.phase_reg == gate.g_segment[1].u_gen.phase_reg) &&
      (gold.g_segment[1].u_gen.last_reg == gate.g_segment[1].u_gen.last_reg) &&
      (gold.g_segment[1].u_gen.last2_reg == gate.g_segment[1].u_gen.last2_reg) &&
      (gold.g_segment[1].u_gen.chip_reg == gate.g_segment[1].u_gen.chip_reg) &&
      (gold.g_segment[1].u_gen.mask_reg == gate.g_segment[1].u_gen.mask_reg) &&
      (gold.g_segment[1].u_gen.top_reg == gate.g_segment[1].u_gen.top_reg) &&
      (gold.g_segment[1].u_gen.tap1_reg == gate.g_segment[1].u_gen.tap1_reg) &&
      (gold.g_segment[1].u_gen.init_reg == gate.g_segment[1].u_gen.init_reg) &&
      (gold.g_segment[1].u_gen.init1_reg == gate.g_segment[1].u_gen.init1_reg) &&
      (gold.g_segment[1].u_gen.length_m3_reg == gate.g_segment[1].u_gen.length_m3_reg) &&
      (gold.g_segment[1].u_gen.length_m4_reg == gate.g_segment[1].u_gen.length_m4_reg) &&
      (gold.g_segment[1].u_gen.length1_reg == gate.g_segment[1].u_gen.length1_reg) &&
      (gold.g_segment[1].u_gen.length2_reg == gate.g_segment[1].u_gen.length2_reg) &&
      (gold.g_segment[1].u_gen.length3_reg == gate.g_segment[1].u_gen.length3_reg);

  wire same_outputs =
      (s_prep_ready[0] == s_prep_ready[1]) &&
      (prep_done[0] == prep_done[1]) &&
      (m_jreq_valid[0] == m_jreq_valid[1]) &&
      (m_jreq_cfg[0] == m_jreq_cfg[1]) &&
      (m_jreq_phase[0] == m_jreq_phase[1]) &&
      (m_fr_valid[0] == m_fr_valid[1]) &&
      (m_fr_first[0] == m_fr_first[1]) &&
      (m_fr_last[0] == m_fr_last[1]) &&
      (m_fr_data0[0] == m_fr_data0[1]) &&
      (m_fr_data1[0] == m_fr_data1[1]) &&
      (m_fr_desc[0] == m_fr_desc[1]) &&
      (m_fr_exp[0] == m_fr_exp[1]);

  // Reset both copies from the same power-up state in the first step
  always @* begin
    if (!started) begin
      assume (!rst_n);
      assume (same_unreset);
    end
  end

  // Compare the outputs after reset, with the gated registers as lemmas
  always @* begin
    if (started) begin
      assert (same_outputs);
      assert (same_state);
`ifdef FOLD_LAST2
      assert (!gold.valid2_reg || (gold.last2_reg == gate.last2_reg));
`else
      assert (!gold.stream_reg || (gold.active_f_reg == gate.active_f_reg));
      assert (!gold.valid1_reg || (gold.f1_reg == gate.f1_reg));
      assert (!gold.valid2_reg || (gold.f2_reg == gate.f2_reg));
`endif
    end
  end

  // Expect this to fail in the vacuity run, which shows the mutant is reached
`ifdef VACUITY
  always @* begin
`ifdef FOLD_LAST2
    if (started) assert (gold.last2_reg == gate.last2_reg);
`else
    if (started) assert (gold.active_f_reg == gate.active_f_reg);
`endif
  end
`endif

endmodule
