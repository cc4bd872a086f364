// Test plan cover points of the top level
`include "xt_defs.vh"

module xt_top_cover (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              cap_arm,
    input logic [             `XT_JOB_W-1:0] job_active,
    input logic [        `XT_CODE_CFG_W-1:0] code_cfg_active,
    input logic [                       3:0] seq_state,
    input logic                              seq_save,
    input logic                              job_answer,
    input logic                              job_accept,
    input logic [          `XT_REASON_W-1:0] job_reason,
    input logic                              res_valid,
    input logic [             `XT_RES_W-1:0] res,
    input logic                              job_abort,
    input logic [            `XT_LINK_W-1:0] job_abort_link,
    input logic [`XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    input logic                              slot_start,
    input logic [            `XT_LINK_W-1:0] slot_link,
    input logic                              trk_last,
    input logic [            `XT_LINK_W-1:0] trk_link,
    input logic [                       2:0] prep_valid,
    input logic [                       2:0] prep_ready,
    input logic [          3*`XT_DESC_W-1:0] prep_desc,
    input logic                              cand_valid,
    input logic [                       3:0] group_valid,
    input logic [                  4*13-1:0] group_d
);

  // Sequencer states of the sequencer page
  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_ARMED = 4'd2;
  localparam logic [3:0] S_CAPTURE = 4'd3;
  localparam logic [3:0] S_PREP = 4'd4;
  localparam logic [3:0] S_DRAIN = 4'd8;
  localparam logic [3:0] S_VERIFY = 4'd9;

  // Job fields at activation
  logic arm_reg;
  always_ff @(posedge clk) arm_reg <= rst_n && cap_arm;

  wire                   activated = cap_arm && !arm_reg;
  wire [`XT_LOG2N_W-1:0] log2n = job_active[`XT_JOB_LOG2N];
  wire [    `XT_F_W-1:0] folds = job_active[`XT_JOB_F];
  wire [`XT_LOG2K_W-1:0] log2k = job_active[`XT_JOB_LOG2K];
  wire [  `XT_NTH_W-1:0] nth = job_active[`XT_JOB_NTH];
  wire [  `XT_DEG_W-1:0] degree = code_cfg_active[`XT_CODE_DEGREE];
  wire [ `XT_LINK_W-1:0] job_link = job_active[`XT_JOB_LINK];
  wire [ `XT_CODE_W-1:0] code_length = code_cfg_active[`XT_CODE_LENGTH];
  wire [`XT_LOG2P_W-1:0] log2p = job_active[`XT_JOB_LOG2P];
  wire                   folded = log2p != 2'd0;
  wire [            4:0] log2nkp = {1'b0, log2n} + {3'b000, log2k} + {3'b000, log2p};

  c_n_1024 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2n == 4'd10);
  c_n_2048 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2n == 4'd11);
  c_n_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2n == 4'd12);
  c_n_8192 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2n == 4'd13);
  c_f_1 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && folds == 6'd1);
  c_f_between :
  cover property (@(posedge clk) disable iff (!rst_n) activated && folds > 6'd1 && folds < 6'd32);
  c_f_32 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && folds == 6'd32);
  c_k_1 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2k == 2'd0);
  c_k_2 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2k == 2'd1);
  c_k_4 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2k == 2'd2);
  c_nth_1 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && nth == 3'd1);
  c_nth_2 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && nth == 3'd2);
  c_nth_3 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && nth == 3'd3);
  c_nth_4 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && nth == 3'd4);
  c_degree_5 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && degree == 5'd5);
  c_degree_25 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && degree == 5'd25);

  // Fold factor of the input
  c_p_1 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2p == 2'd0);
  c_p_2 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2p == 2'd1);
  c_p_4 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2p == 2'd2);
  c_p_2_k_2 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2p == 2'd1 && log2k == 2'd1);
  c_p_2_nkp_16384 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2p == 2'd1 && log2nkp == 5'd14);
  c_p_4_nkp_16384 :
  cover property (@(posedge clk) disable iff (!rst_n) activated && log2p == 2'd2 && log2nkp == 5'd14);
  c_p_2_excise :
  cover property (@(posedge clk) disable iff (!rst_n)
                  activated && log2p == 2'd1 && job_active[`XT_JOB_EXCISE]);
  c_p_4_handoff :
  cover property (@(posedge clk) disable iff (!rst_n)
                  activated && log2p == 2'd2 && job_active[`XT_JOB_HANDOFF]);

  // X frame of the last window at P = 4
  wire [`XT_DESC_W-1:0] wipe_desc = prep_desc[0+:`XT_DESC_W];

  c_x_window_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  prep_valid[0] && prep_ready[0] && wipe_desc[`XT_DESC_KIND] == `XT_KIND_X &&
                  wipe_desc[`XT_DESC_WINDOW] == 2'd3);

  // Detection and search end of a folded job
  wire res_of_job = res_valid && res[`XT_RES_LINK] == job_link;

  c_p_2_detected :
  cover property (@(posedge clk) disable iff (!rst_n)
                  res_of_job && log2p == 2'd1 && res[`XT_RES_STATE] == `XT_JSTATE_DETECTED);
  c_p_4_detected :
  cover property (@(posedge clk) disable iff (!rst_n)
                  res_of_job && log2p == 2'd2 && res[`XT_RES_STATE] == `XT_JSTATE_DETECTED);
  c_p_2_not_found :
  cover property (@(posedge clk) disable iff (!rst_n)
                  res_of_job && log2p == 2'd1 && res[`XT_RES_STATE] == `XT_JSTATE_NOT_FOUND);

  // Replica whose segments run past the code end
  wire [`XT_DESC_W-1:0] fold_desc = prep_desc[`XT_DESC_W+:`XT_DESC_W];
  wire [`XT_LOG2N_W-1:0] fold_log2n = fold_desc[`XT_DESC_LOG2N];
  wire [`XT_CODE_W+1:0] fold_end = {2'b00, fold_desc[`XT_DESC_CODE_BASE]} +
      ({{(`XT_CODE_W - `XT_F_W + 2) {1'b0}}, folds} << fold_log2n);

  c_fold_code_end :
  cover property (@(posedge clk) disable iff (!rst_n)
                  prep_valid[1] && prep_ready[1] && fold_end > {2'b00, code_length});
  c_p_2_fold_code_end :
  cover property (@(posedge clk) disable iff (!rst_n)
                  prep_valid[1] && prep_ready[1] && fold_end > {2'b00, code_length} && folded);

  // Verified group at relative position 0
  wire [3:0] d_zero;
  assign d_zero[0] = group_d[0+:13] == 13'd0;
  assign d_zero[1] = group_d[13+:13] == 13'd0;
  assign d_zero[2] = group_d[26+:13] == 13'd0;
  assign d_zero[3] = group_d[39+:13] == 13'd0;

  c_relpos_zero :
  cover property (@(posedge clk) disable iff (!rst_n) cand_valid && |(group_valid & d_zero));
  c_p_2_relpos_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
                  cand_valid && |(group_valid & d_zero) && folded);

  // Slot of the job's link ending while its capture is searched
  logic slot_open_reg;
  logic [`XT_LINK_W-1:0] slot_link_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_open_reg <= 1'b0;
      slot_link_reg <= '0;
    end else if (slot_start) begin
      slot_open_reg <= 1'b1;
      slot_link_reg <= slot_link;
    end else if (trk_last) begin
      slot_open_reg <= 1'b0;
    end
  end

  wire slot_end = trk_last || (slot_start && slot_open_reg);
  wire [`XT_LINK_W-1:0] ended_link = trk_last ? trk_link : slot_link_reg;
  wire searching = seq_state >= S_PREP && seq_state <= S_VERIFY;

  c_slot_end_mid_search :
  cover property (@(posedge clk) disable iff (!rst_n)
                  slot_end && ended_link == job_link && searching);
  c_p_2_slot_end_mid_search :
  cover property (@(posedge clk) disable iff (!rst_n)
                  slot_end && ended_link == job_link && searching && folded);

  // Abort at each job stage
  wire busy_link = seq_state != S_IDLE && job_abort_link == job_link;
  wire [`XT_JSTATE_W-1:0] abort_link_state = link_state[job_abort_link*`XT_JSTATE_W+:`XT_JSTATE_W];
  wire abort_active = job_abort && busy_link;

  c_abort_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
                  job_abort && !busy_link && abort_link_state == `XT_JSTATE_QUEUED);
  c_abort_armed :
  cover property (@(posedge clk) disable iff (!rst_n) abort_active && seq_state == S_ARMED);
  c_abort_capture :
  cover property (@(posedge clk) disable iff (!rst_n) abort_active && seq_state == S_CAPTURE);
  c_abort_search :
  cover property (@(posedge clk) disable iff (!rst_n)
                  abort_active && seq_state >= S_PREP && seq_state <= S_DRAIN);
  c_p_2_abort_search :
  cover property (@(posedge clk) disable iff (!rst_n)
                  abort_active && seq_state >= S_PREP && seq_state <= S_DRAIN && folded);
  c_abort_verify :
  cover property (@(posedge clk) disable iff (!rst_n) abort_active && seq_state == S_VERIFY);

  // Pass split by the budget
  c_budget_split :
  cover property (@(posedge clk) disable iff (!rst_n) seq_save);

  // Rejection reasons, at submission or when a queued job is picked
  wire refused_at_pick = res_valid && res[`XT_RES_STATE] == `XT_JSTATE_REJECTED;
  wire [`XT_REASON_W-1:0] reason = refused_at_pick ? res[`XT_RES_REASON] : job_reason;
  wire refused = (job_answer && !job_accept) || refused_at_pick;

  c_reason_1 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd1);
  c_reason_2 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd2);
  c_reason_3 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd3);
  c_reason_4 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd4);
  c_reason_5 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd5);
  c_reason_6 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd6);
  c_reason_7 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd7);
  c_reason_8 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd8);
  c_reason_9 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd9);
  c_reason_10 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd10);
  c_reason_11 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd11);
  c_reason_12 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd12);
  c_reason_13 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd13);
  c_reason_14 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd14);
  c_reason_15 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 4'd15);
  c_reason_16 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == 5'd16);
  c_reason_17 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == `XT_REASON_FOLD);
  c_reason_18 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == `XT_REASON_FOLD_NTH);
  c_reason_19 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == `XT_REASON_FOLD_COVER);
  c_reason_20 :
  cover property (@(posedge clk) disable iff (!rst_n) refused && reason == `XT_REASON_FOLD_EXCISE);

endmodule

bind xt_top xt_top_cover u_top_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cap_arm(cap_arm),
    .job_active(job_active),
    .code_cfg_active(code_cfg_active),
    .seq_state(u_seq.state_reg),
    .seq_save(u_seq.save),
    .job_answer(job_answer),
    .job_accept(job_accept),
    .job_reason(job_reason),
    .res_valid(res_valid),
    .res(res),
    .job_abort(job_abort),
    .job_abort_link(job_abort_link),
    .link_state(link_state),
    .slot_start(slot_start),
    .slot_link(slot_link),
    .trk_last(trk_last),
    .trk_link(trk_link),
    .prep_valid(prep_valid),
    .prep_ready(prep_ready),
    .prep_desc(prep_desc),
    .cand_valid(u_verify.cand_valid),
    .group_valid(u_verify.group_valid),
    .group_d(u_verify.group_d)
);
