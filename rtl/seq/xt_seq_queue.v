// Job store and submission checks
`include "xt_defs.vh"

module xt_seq_queue #(
    parameter CELL_W = 188
) (
    input  wire                                clk,
    input  wire                                rst_n,
    // submission
    input  wire                                job_submit,
    input  wire [               `XT_JOB_W-1:0] job,
    input  wire [`XT_LINKS*`XT_CODE_CFG_W-1:0] code_cfg_all,
    input  wire [               `XT_LINKS-1:0] trk_tracked,
    output reg                                 job_answer,
    output wire                                job_accept,
    output wire [            `XT_REASON_W-1:0] job_reason,
    // link states
    output wire [  `XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    input  wire                                set_state,
    input  wire [              `XT_LINK_W-1:0] set_link,
    input  wire [            `XT_JSTATE_W-1:0] set_value,
    // next link to arm
    output reg                                 pick_valid,
    output reg  [              `XT_LINK_W-1:0] pick_link,
    input  wire                                arm,
    // entry read
    input  wire [              `XT_LINK_W-1:0] rd_link,
    output wire [               `XT_JOB_W-1:0] rd_job,
    output wire [          `XT_CODE_CFG_W-1:0] rd_cfg,
    output wire                                rd_saved,
    output wire [                  CELL_W-1:0] rd_cursor,
    // saved cursor
    input  wire                                save,
    input  wire [              `XT_LINK_W-1:0] save_link,
    input  wire [                  CELL_W-1:0] save_cursor
);

  localparam LINKS = `XT_LINKS;
  localparam FCW_W = 32;
  localparam CHECKS = 20;

  // A handoff step may turn one period of the handoff pass (NK/4 samples) by
  // at most 1/8 cycle, so the largest step is this value shifted right by log2(NK)
  localparam [FCW_W-1:0] HANDOFF_STEP_TOP = {1'b1, {(FCW_W - 1) {1'b0}}};

  reg [`XT_JOB_W-1:0] job_store_reg[0:LINKS-1];
  reg [`XT_CODE_CFG_W-1:0] cfg_store_reg[0:LINKS-1];
  reg [CELL_W-1:0] cursor_store_reg[0:LINKS-1];
  reg [LINKS-1:0] saved_reg;
  reg [`XT_JSTATE_W-1:0] state_reg[0:LINKS-1];
  reg [`XT_LINK_W-1:0] last_armed_reg;

  // Submission pipeline registers
  reg stage1_reg;
  reg stage2_reg;
  reg [`XT_JOB_W-1:0] sub_job_reg;
  reg [`XT_CODE_CFG_W-1:0] sub_cfg_reg;
  reg [19:0] coverage_reg;
  reg [19:0] fold_coverage_reg;
  reg [CHECKS-1:0] bad_reg;

  // Submitted fields
  wire [`XT_LINK_W-1:0] sub_link = sub_job_reg[`XT_JOB_LINK];
  wire [`XT_LOG2N_W-1:0] sub_log2n = sub_job_reg[`XT_JOB_LOG2N];
  wire [`XT_F_W-1:0] sub_f = sub_job_reg[`XT_JOB_F];
  wire [`XT_LOG2K_W-1:0] sub_log2k = sub_job_reg[`XT_JOB_LOG2K];
  wire [`XT_NTH_W-1:0] sub_nth = sub_job_reg[`XT_JOB_NTH];
  wire [`XT_LOG2P_W-1:0] sub_log2p = sub_job_reg[`XT_JOB_LOG2P];
  wire [`XT_CODE_W-1:0] sub_step = sub_job_reg[`XT_JOB_STEP];
  wire [`XT_CODE_W-1:0] sub_span = sub_job_reg[`XT_JOB_WIN_SPAN];
  wire [7:0] sub_bins = sub_job_reg[`XT_JOB_BINS];
  wire [13:0] sub_excl = sub_job_reg[`XT_JOB_EXCL];
  wire [15:0] sub_thr = sub_job_reg[`XT_JOB_PEAK_THR];
  wire [`XT_DEG_W-1:0] sub_degree = sub_cfg_reg[`XT_CODE_DEGREE];
  wire [`XT_CODE_W-1:0] sub_length = sub_cfg_reg[`XT_CODE_LENGTH];
  wire [`XT_JSTATE_W-1:0] sub_state = state_reg[sub_link];

  wire [4:0] segments;
  wire [4:0] fold_segments;
  wire [19:0] coverage;
  wire [19:0] fold_coverage;

  xt_seq_coverage u_coverage (
      .f(sub_f),
      .nth(sub_nth),
      .log2n(sub_log2n),
      .log2p(sub_log2p),
      .segments(segments),
      .fold_segments(fold_segments),
      .coverage(coverage),
      .fold_coverage(fold_coverage)
  );

  wire unused_segments = ^{segments, fold_segments};

  // Check every field
  wire [4:0] nk_log2 = {1'b0, sub_log2n} + {3'd0, sub_log2k};
  wire [FCW_W-1:0] handoff_limit = HANDOFF_STEP_TOP >> nk_log2;
  wire [2:0] kp_log2 = {1'b0, sub_log2k} + {1'b0, sub_log2p};
  wire [4:0] nkp_log2 = nk_log2 + {3'd0, sub_log2p};
  wire folded = (sub_log2p != 2'd0);

  // Fold size checks, a cycle ahead because a job that fails one is not judged by reason 7
  wire [2:0] fold_checks_next;
  reg [2:0] fold_checks_reg;
  assign fold_checks_next[0] = (sub_log2p > `XT_LOG2P_MAX) || (kp_log2 > `XT_LOG2KP_MAX) ||
      (nkp_log2 > `XT_LOG2NKP_MAX);
  assign fold_checks_next[1] = folded && ((sub_nth == 3'd3) || (sub_nth == 3'd4));
  assign fold_checks_next[2] = folded && ({1'b0, sub_f} <= (7'd2 << sub_log2p));

  // Excision frames of a folded phase must fit the banks outside the capture: (2P + 1) * N
  // words of spectra at most 24,576
  reg excise_too_large;
  always @(*) begin
    case (sub_log2p)
      2'd0: excise_too_large = 1'b0;
      2'd1: excise_too_large = (sub_log2n >= 4'd13);
      2'd2: excise_too_large = (sub_log2n >= 4'd12);
      default: excise_too_large = (sub_log2n >= 4'd11);
    endcase
  end
  wire [CHECKS-1:0] bad_next;
  assign bad_next[0] = (sub_log2n < `XT_LOG2N_MIN) || (sub_log2n > `XT_LOG2N_MAX);
  assign bad_next[1] = (sub_f < `XT_F_MIN) || (sub_f > `XT_F_MAX);
  assign bad_next[2] = (sub_log2k > `XT_LOG2K_MAX) || (nk_log2 > `XT_LOG2NK_MAX);
  assign bad_next[3] = (sub_nth < 3'd1) || (sub_nth > 3'd4);
  assign bad_next[4] = (coverage_reg == 20'd0);
  assign bad_next[5] = (sub_step == {`XT_CODE_W{1'b0}});
  assign bad_next[6] = !(|fold_checks_reg) && (sub_step > {5'd0, fold_coverage_reg});
  assign bad_next[7] = (sub_nth == 3'd1) && (sub_thr == 16'd0);
  assign bad_next[8] = (sub_state == `XT_JSTATE_QUEUED) || (sub_state == `XT_JSTATE_ACTIVE);
  assign bad_next[9] = (sub_bins == 8'd0);
  assign bad_next[10] = (sub_span == {`XT_CODE_W{1'b0}}) || (sub_span > sub_length);
  assign bad_next[11] = (sub_degree < `XT_DEG_MIN) || (sub_degree > `XT_DEG_MAX) ||
      (sub_length == {`XT_CODE_W{1'b0}});
  assign bad_next[12] = ({2'd0, sub_excl} >= (16'd1 << sub_log2n));
  assign bad_next[13] = trk_tracked[sub_link];
  assign bad_next[14] = sub_job_reg[`XT_JOB_HANDOFF] &&
      (sub_job_reg[`XT_JOB_STEP_FCW] > handoff_limit);
  assign bad_next[15] = sub_job_reg[`XT_JOB_EXCISE] &&
      (sub_job_reg[`XT_JOB_EXC_THR] < `XT_EXC_THR_MIN);
  assign bad_next[16] = fold_checks_reg[0];
  assign bad_next[17] = fold_checks_reg[1];
  assign bad_next[18] = fold_checks_reg[2];
  assign bad_next[19] = sub_job_reg[`XT_JOB_EXCISE] && excise_too_large;


  // Report the lowest failing reason
  reg [`XT_REASON_W-1:0] reason;
  integer r;
  always @(*) begin
    reason = `XT_REASON_NONE;
    for (r = CHECKS - 1; r >= 0; r = r - 1) begin
      if (bad_reg[r]) reason = r[`XT_REASON_W-1:0] + 1'b1;
    end
  end

  // Submission pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_reg <= 1'b0;
      stage2_reg <= 1'b0;
      job_answer <= 1'b0;
    end else begin
      stage1_reg <= job_submit;
      stage2_reg <= stage1_reg;
      job_answer <= stage2_reg;
    end
  end

  assign job_accept = (reason == `XT_REASON_NONE);
  assign job_reason = reason;

  always @(posedge clk) begin
    if (job_submit) begin
      sub_job_reg <= job;
      sub_cfg_reg <= code_cfg_all[job[`XT_JOB_LINK]*`XT_CODE_CFG_W+:`XT_CODE_CFG_W];
    end
    if (stage1_reg) begin
      coverage_reg <= coverage;
      fold_coverage_reg <= fold_coverage;
      fold_checks_reg <= fold_checks_next;
    end
    if (stage2_reg) bad_reg <= bad_next;
  end

  wire accept_now = job_answer && job_accept;

  // Store an accepted job
  always @(posedge clk) begin
    if (accept_now) begin
      job_store_reg[sub_link] <= sub_job_reg;
      cfg_store_reg[sub_link] <= sub_cfg_reg;
    end
    if (save) cursor_store_reg[save_link] <= save_cursor;
  end

  // Track link states
  integer l;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (l = 0; l < LINKS; l = l + 1) state_reg[l] <= `XT_JSTATE_IDLE;
      saved_reg <= {LINKS{1'b0}};
    end else begin
      if (accept_now) begin
        state_reg[sub_link] <= `XT_JSTATE_QUEUED;
        saved_reg[sub_link] <= 1'b0;
      end
      if (set_state) state_reg[set_link] <= set_value;
      if (save) saved_reg[save_link] <= 1'b1;
    end
  end

  // Pick the next queued link after the last armed one
  reg pick_found;
  reg [`XT_LINK_W-1:0] pick_index;
  reg [`XT_LINK_W-1:0] probe;
  integer p;
  always @(*) begin
    pick_found = 1'b0;
    pick_index = last_armed_reg;
    for (p = LINKS; p >= 1; p = p - 1) begin
      probe = last_armed_reg + p[`XT_LINK_W-1:0];
      if (state_reg[probe] == `XT_JSTATE_QUEUED) begin
        pick_found = 1'b1;
        pick_index = probe;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_link <= {`XT_LINK_W{1'b0}};
      last_armed_reg <= {`XT_LINK_W{1'b1}};
    end else begin
      pick_valid <= pick_found && !arm && !accept_now && !set_state;
      pick_link  <= pick_index;
      if (arm) last_armed_reg <= rd_link;
    end
  end

  // Read one entry
  assign rd_job    = job_store_reg[rd_link];
  assign rd_cfg    = cfg_store_reg[rd_link];
  assign rd_saved  = saved_reg[rd_link];
  assign rd_cursor = cursor_store_reg[rd_link];

  genvar g;
  generate
    for (g = 0; g < LINKS; g = g + 1) begin : g_state
      assign link_state[g*`XT_JSTATE_W+:`XT_JSTATE_W] = state_reg[g];
    end
  endgenerate

endmodule
