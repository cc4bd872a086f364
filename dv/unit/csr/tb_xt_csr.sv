// Register block testbench
`include "xt_defs.vh"

module tb_xt_csr;

  localparam int LINKS = 8;
  localparam int WORDS = 1024;
  localparam int WATCHDOG = 400000;

  // Access kinds of the map model
  localparam int K_NONE = 0;
  localparam int K_RW = 1;
  localparam int K_CONST = 2;
  localparam int K_DYN = 3;
  localparam int K_WO = 4;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // Word addresses used by the tests
  localparam int W_ID = 'h000;
  localparam int W_STATUS = 'h001;
  localparam int W_IRQ_STATUS = 'h002;
  localparam int W_IRQ_ENABLE = 'h003;
  localparam int W_REQUANT = 'h004;
  localparam int W_SAT_COUNT = 'h005;
  localparam int W_TIME_LO = 'h006;
  localparam int W_TIME_HI = 'h007;
  localparam int W_BANK_ERROR = 'h008;
  localparam int W_RECORD_DROPS = 'h009;
  localparam int W_CAPTURE_DROPS = 'h00A;
  localparam int W_CODE = 'h040;
  localparam int W_JOB_CTRL = 'h080;
  localparam int W_JOB_CMD = 'h08D;
  localparam int W_JOB_RESULT = 'h08E;
  localparam int W_JOB_EXCISE = 'h08F;
  localparam int W_RES = 'h100;
  localparam int W_RES_EXCISE = 'h140;
  localparam int W_TRK_DROPS = 'h00B;
  localparam int W_TRK_OVERLAPS = 'h00C;
  localparam int W_TRK_CMD = 'h00D;
  localparam int W_TRK_TRACKED = 'h00E;
  localparam int W_TRK = 'h180;
  // Eight register slots per link, the status in slot 6 among the settings
  localparam int TRK_SETTINGS = 8;
  localparam int TRK_STATUS = 6;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;

  logic                   s_axil_awvalid = 1'b0;
  wire                    s_axil_awready;
  logic   [         11:0] s_axil_awaddr = '0;
  logic   [          2:0] s_axil_awprot = '0;
  logic                   s_axil_wvalid = 1'b0;
  wire                    s_axil_wready;
  logic   [         31:0] s_axil_wdata = '0;
  logic   [          3:0] s_axil_wstrb = '0;
  wire                    s_axil_bvalid;
  logic                   s_axil_bready = 1'b0;
  wire    [          1:0] s_axil_bresp;
  logic                   s_axil_arvalid = 1'b0;
  wire                    s_axil_arready;
  logic   [         11:0] s_axil_araddr = '0;
  logic   [          2:0] s_axil_arprot = '0;
  wire                    s_axil_rvalid;
  logic                   s_axil_rready = 1'b0;
  wire    [         31:0] s_axil_rdata;
  wire    [          1:0] s_axil_rresp;
  wire                    m_axis_meas_tvalid;
  logic                   m_axis_meas_tready = 1'b0;
  wire    [         63:0] m_axis_meas_tdata;
  wire                    m_axis_meas_tlast;
  wire                    irq;
  wire    [        639:0] code_cfg_all;
  wire    [          2:0] requant_shift;
  wire                    job_submit;
  wire    [`XT_JOB_W-1:0] job;
  wire                    job_abort;
  wire    [          2:0] job_abort_link;
  wire                    bank_err_clear;
  logic                   job_answer = 1'b0;
  logic                   job_accept = 1'b0;
  logic   [`XT_REASON_W-1:0] job_reason = '0;
  logic   [         23:0] link_state = '0;
  logic                   engine_busy = 1'b0;
  logic                   res_valid = 1'b0;
  logic   [`XT_RES_W-1:0] res = '0;
  logic   [         47:0] sample_time = '0;
  logic                   sat_event = 1'b0;
  logic                   cap_drop = 1'b0;
  logic   [          5:0] mem_err_pulse = '0;

  // Map model
  int                     kind                      [WORDS];
  bit     [         31:0] mask                      [WORDS];
  bit     [         31:0] rstv                      [WORDS];
  bit     [         31:0] mval                      [WORDS];

  // Driver queues and settings
  bit     [         11:0] aw_q                      [    $];
  bit     [         31:0] wd_q                      [    $];
  bit     [          3:0] ws_q                      [    $];
  bit     [         11:0] ar_q                      [    $];
  int                     aw_gap = 0;
  int                     w_gap = 0;
  int                     ar_gap = 0;
  int                     aw_gap_max = 2;
  int                     w_gap_max = 2;
  int                     ar_gap_max = 2;
  int                     bready_pct = 70;
  int                     rready_pct = 70;
  int                     tready_pct = 70;
  bit                     flush = 1'b0;
  bit                     aw_hs = 1'b0;
  bit                     w_hs = 1'b0;
  bit                     ar_hs = 1'b0;

  // Monitor state
  bit     [         11:0] m_aw                      [    $];
  bit     [         31:0] m_wd                      [    $];
  bit     [          3:0] m_ws                      [    $];
  bit     [          1:0] exp_b                     [    $];
  bit     [          1:0] exp_rr                    [    $];
  bit     [         31:0] exp_rd                    [    $];
  bit                     exp_rchk                  [    $];
  bit     [         11:0] exp_raddr                 [    $];
  bit     [          1:0] b_log                     [    $];
  bit     [         31:0] r_log_d                   [    $];
  bit     [          1:0] r_log_r                   [    $];
  int                     wr_issued = 0;
  int                     rd_issued = 0;
  longint                 cycle = 0;
  longint                 wr_done_count = 0;
  longint                 last_wr_cycle = -10;
  int                     last_wr_word = 0;
  bit     [         31:0] last_wr_data = '0;
  bit     [          3:0] last_wr_strb = '0;
  bit                     dyn_static = 1'b1;
  int                     same_cycle_hits = 0;

  // Expected dynamic state
  bit     [          8:0] exp_irq = '0;
  bit     [          5:1] exp_bank = '0;
  bit     [         31:0] exp_sat = '0;
  bit     [         31:0] exp_capd = '0;
  bit     [         31:0] exp_recd = '0;
  bit     [         31:0] exp_trk_drops = '0;
  bit     [         31:0] exp_trk_overlaps = '0;
  int                     stops_seen = 0;
  bit     [          9:0] exp_job_result = '0;
  bit     [`XT_RES_W-1:0] last_res                  [LINKS];
  bit                     has_res                   [LINKS];
  bit                     tb_wait = 1'b0;
  int                     submits_seen = 0;
  int                     aborts_seen = 0;
  longint                 submit_cycle = -10;
  longint                 abort_cycle = -10;
  int                     bank_clears_seen = 0;

  // Records
  bit     [`XT_RES_W-1:0] rec_q                     [    $];
  bit     [         63:0] beats                     [    $];
  int                     held = 0;
  int                     records_got = 0;
  int                     records_sent = 0;

  // Sequencer stub
  int                     ans_delay_max = 4;
  int                     ans_force = -1;
  bit                     ans_pending = 1'b0;
  int                     ans_cd = 0;
  bit                     ans_accept = 1'b0;
  bit     [`XT_REASON_W-1:0] ans_reason = '0;

  // Collision hook
  int                     collide_word = -1;
  bit     [          4:0] collide_events = '0;
  bit                     collide_fire = 1'b0;
  int                     collide_done = 0;
  bit                     collide_driving = 1'b0;
  bit                     time_run = 1'b0;
  int                     tready_force = -1;
  int                     total_drops = 0;
  int                     full_last_collisions = 0;

  // Results
  int                     errors = 0;
  int                     checks = 0;
  int                     seed = 1;
  string                  test_name;

  always #5 clk = ~clk;

  // Tracker side, driven by the tracking test only
  logic [`XT_LINKS*`XT_TSTATE_W-1:0] trk_state = '0;
  logic [`XT_LINKS*`XT_TRK_STATUS_W-1:0] trk_status = '0;
  logic trk_drop = 1'b0;
  logic trk_overlap = 1'b0;
  logic trk_lost = 1'b0;
  wire [`XT_REC_BEATS*`XT_REC_W-1:0] trk_rec_data = '0;
  wire trk_rec_ready;
  wire [`XT_LINKS*`XT_TRK_CFG_W-1:0] trk_cfg;
  wire trk_stop_valid;
  wire [`XT_LINK_W-1:0] trk_stop_link;
  wire [`XT_LINKS-1:0] trk_tracked;

  xt_csr dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .m_axis_meas_tvalid(m_axis_meas_tvalid),
      .m_axis_meas_tready(m_axis_meas_tready),
      .m_axis_meas_tdata (m_axis_meas_tdata),
      .m_axis_meas_tlast (m_axis_meas_tlast),
      .irq               (irq),
      .code_cfg_all      (code_cfg_all),
      .requant_shift     (requant_shift),
      .job_submit        (job_submit),
      .job               (job),
      .job_abort         (job_abort),
      .job_abort_link    (job_abort_link),
      .bank_err_clear    (bank_err_clear),
      .job_answer        (job_answer),
      .job_accept        (job_accept),
      .job_reason        (job_reason),
      .link_state        (link_state),
      .engine_busy       (engine_busy),
      .res_valid         (res_valid),
      .res               (res),
      .sample_time       (sample_time),
      .sat_event         (sat_event),
      .cap_drop          (cap_drop),
      .mem_err_pulse     (mem_err_pulse),
      .trk_state         (trk_state),
      .trk_status        (trk_status),
      .trk_drop          (trk_drop),
      .trk_overlap       (trk_overlap),
      .trk_lost          (trk_lost),
      .s_trk_rec_valid   (1'b0),
      .s_trk_rec_ready   (trk_rec_ready),
      .s_trk_rec_data    (trk_rec_data),
      .trk_cfg           (trk_cfg),
      .trk_stop_valid    (trk_stop_valid),
      .trk_stop_link     (trk_stop_link),
      .trk_tracked       (trk_tracked)
  );

  // Check helpers
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check_eq(longint got, longint expected, string what);
    check(got == expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
  endfunction

  // Build the map model from the register tables
  function automatic void map_init();
    for (int w = 0; w < WORDS; w++) begin
      kind[w] = K_NONE;
      mask[w] = '0;
      rstv[w] = '0;
    end
    kind[W_ID] = K_CONST;
    rstv[W_ID] = 32'h5854_0105;
    for (int w = W_STATUS; w <= W_CAPTURE_DROPS; w++) kind[w] = K_DYN;
    kind[W_IRQ_ENABLE] = K_RW;
    mask[W_IRQ_ENABLE] = 32'h1FF;
    for (int w = W_TRK_DROPS; w <= W_TRK_TRACKED; w++) kind[w] = K_DYN;
    kind[W_TRK_CMD] = K_WO;
    for (int l = 0; l < LINKS; l++) begin
      for (int r = 0; r < TRK_SETTINGS; r++) if (r != TRK_STATUS) kind[W_TRK+8*l+r] = K_RW;
      kind[W_TRK+8*l+TRK_STATUS] = K_DYN;
      mask[W_TRK+8*l+0] = 32'h000F_0F0F;
      mask[W_TRK+8*l+1] = 32'hFFFF_0F0F;
      mask[W_TRK+8*l+2] = 32'hFFFF_FFFF;
      mask[W_TRK+8*l+3] = 32'h0000_FFFF;
      mask[W_TRK+8*l+4] = 32'hFFFF_FFFF;
      mask[W_TRK+8*l+5] = 32'h0000_FFFF;
      mask[W_TRK+8*l+7] = 32'hFFFF_FFFF;
      rstv[W_TRK+8*l+0] = 32'h0002_0A0A;
      rstv[W_TRK+8*l+1] = 32'h1234_0202;
      rstv[W_TRK+8*l+3] = 32'h0000_1000;
      rstv[W_TRK+8*l+4] = 32'hFFA8_FFA0;
      rstv[W_TRK+8*l+5] = 32'h0000_3308;
      rstv[W_TRK+8*l+7] = 32'hF600_7482;
    end
    kind[W_REQUANT] = K_RW;
    mask[W_REQUANT] = 32'h7;
    for (int l = 0; l < LINKS; l++) begin
      for (int r = 0; r < 4; r++) kind[W_CODE+4*l+r] = K_RW;
      mask[W_CODE+4*l+0] = (1 << 25) - 1;
      mask[W_CODE+4*l+1] = (1 << 5) - 1;
      mask[W_CODE+4*l+2] = (1 << 25) - 1;
      mask[W_CODE+4*l+3] = (1 << 25) - 1;
      rstv[W_CODE+4*l+0] = (1 << 16) | (1 << 2);
      rstv[W_CODE+4*l+1] = 17;
      rstv[W_CODE+4*l+2] = (1 << 17) - 1;
      rstv[W_CODE+4*l+3] = 131071;
    end
    for (int w = W_JOB_CTRL; w < W_JOB_CMD; w++) begin
      kind[w] = K_RW;
      mask[w] = 32'hFFFF_FFFF;
    end
    mask[W_JOB_CTRL] = (7 << 0) | (15 << 4) | (63 << 8) | (3 << 16) | (7 << 20) | (1 << 24) | (3 << 25) | (1 << 27);
    for (int w = W_JOB_CTRL + 1; w <= W_JOB_CTRL + 3; w++) mask[w] = (1 << 25) - 1;
    mask[W_JOB_CTRL+5] = 16'hFFFF;
    mask[W_JOB_CTRL+8] = 8'hFF;
    mask[W_JOB_CTRL+9] = (1 << 14) - 1;
    mask[W_JOB_CTRL+10] = 16'hFFFF;
    kind[W_JOB_CMD] = K_WO;
    kind[W_JOB_RESULT] = K_DYN;
    kind[W_JOB_EXCISE] = K_RW;
    mask[W_JOB_EXCISE] = 32'h0000_FF01;
    for (int w = W_RES; w < W_RES + 8 * LINKS; w++) kind[w] = K_DYN;
    for (int w = W_RES_EXCISE; w < W_RES_EXCISE + LINKS; w++) kind[w] = K_DYN;
  endfunction

  // Committed tracking settings
  bit [31:0] committed[LINKS][TRK_SETTINGS];

  function automatic void model_reset();
    for (int w = 0; w < WORDS; w++) mval[w] = rstv[w];
    for (int l = 0; l < LINKS; l++)
    for (int r = 0; r < TRK_SETTINGS; r++) committed[l][r] = rstv[W_TRK+8*l+r];
    exp_irq = '0;
    exp_bank = '0;
    exp_sat = '0;
    exp_capd = '0;
    exp_recd = '0;
    exp_trk_drops = '0;
    exp_trk_overlaps = '0;
    exp_job_result = '0;
    for (int l = 0; l < LINKS; l++) begin
      last_res[l] = '0;
      has_res[l]  = 1'b0;
    end
    tb_wait = 1'b0;
  endfunction

  // Expected job bus from the shadow registers
  function automatic bit [`XT_JOB_W-1:0] expected_job();
    bit [`XT_JOB_W-1:0] j = '0;
    bit [31:0] ctrl = mval[W_JOB_CTRL];
    j[`XT_JOB_LINK] = ctrl[2:0];
    j[`XT_JOB_LOG2N] = ctrl[7:4];
    j[`XT_JOB_F] = ctrl[13:8];
    j[`XT_JOB_LOG2K] = ctrl[17:16];
    j[`XT_JOB_NTH] = ctrl[22:20];
    j[`XT_JOB_HANDOFF] = ctrl[24];
    j[`XT_JOB_LOG2P] = ctrl[26:25];
    j[`XT_JOB_CDC] = ctrl[27];
    j[`XT_JOB_STEP] = mval[W_JOB_CTRL+1][24:0];
    j[`XT_JOB_WIN_START] = mval[W_JOB_CTRL+2][24:0];
    j[`XT_JOB_WIN_SPAN] = mval[W_JOB_CTRL+3][24:0];
    j[`XT_JOB_REF_TIME] = {mval[W_JOB_CTRL+5][15:0], mval[W_JOB_CTRL+4]};
    j[`XT_JOB_CENTER_FCW] = mval[W_JOB_CTRL+6];
    j[`XT_JOB_STEP_FCW] = mval[W_JOB_CTRL+7];
    j[`XT_JOB_BINS] = mval[W_JOB_CTRL+8][7:0];
    j[`XT_JOB_EXCL] = mval[W_JOB_CTRL+9][13:0];
    j[`XT_JOB_PEAK_THR] = mval[W_JOB_CTRL+10][15:0];
    j[`XT_JOB_CONF_THR] = mval[W_JOB_CTRL+11];
    j[`XT_JOB_BUDGET] = mval[W_JOB_CTRL+12];
    j[`XT_JOB_EXCISE] = mval[W_JOB_EXCISE][0];
    j[`XT_JOB_EXC_THR] = mval[W_JOB_EXCISE][15:8];
    return j;
  endfunction

  // Compare the configuration outputs with the model
  function automatic void check_outputs();
    for (int l = 0; l < LINKS; l++) begin
      bit [79:0] cfg = code_cfg_all[80*l+:80];
      check_eq(cfg[`XT_CODE_TAPS], mval[W_CODE+4*l+0], $sformatf("code_cfg taps link %0d", l));
      check_eq(cfg[`XT_CODE_DEGREE], mval[W_CODE+4*l+1], $sformatf("code_cfg degree link %0d", l));
      check_eq(cfg[`XT_CODE_INIT], mval[W_CODE+4*l+2], $sformatf("code_cfg init link %0d", l));
      check_eq(cfg[`XT_CODE_LENGTH], mval[W_CODE+4*l+3], $sformatf("code_cfg length link %0d", l));
    end
    check_eq(requant_shift, mval[W_REQUANT], "requant_shift");
    for (int l = 0; l < LINKS; l++) begin
      bit [`XT_TRK_CFG_W-1:0] c = trk_cfg[`XT_TRK_CFG_W*l+:`XT_TRK_CFG_W];
      bit [3:0] t = committed[l][0][3:0];
      bit [3:0] tp = committed[l][0][11:8];
      check_eq(c[`XT_TCFG_LOG2T], (t < 10) ? 10 : t, $sformatf("trk_cfg period link %0d", l));
      check_eq(c[`XT_TCFG_LOG2TP], (tp < 8) ? 8 : tp, $sformatf("trk_cfg pull-in link %0d", l));
      check_eq(c[`XT_TCFG_MIN_SHIFT], committed[l][0][19:16], $sformatf(
               "trk_cfg min_shift link %0d", l));
      check_eq(c[`XT_TCFG_KD], committed[l][1][3:0], $sformatf("trk_cfg kd link %0d", l));
      check_eq(c[`XT_TCFG_KP], committed[l][1][11:8], $sformatf("trk_cfg kp link %0d", l));
      check_eq(c[`XT_TCFG_KI], committed[l][1][19:16], $sformatf("trk_cfg ki link %0d", l));
      check_eq(c[`XT_TCFG_KF], committed[l][1][27:24], $sformatf("trk_cfg kf link %0d", l));
      check_eq(c[`XT_TCFG_KS], committed[l][1][23:20], $sformatf("trk_cfg ks link %0d", l));
      check_eq(c[`XT_TCFG_KF_LIVE], committed[l][1][31:28], $sformatf("trk_cfg kf_live link %0d", l));
      check_eq(c[`XT_TCFG_FREQ_THR], committed[l][7][23:0], $sformatf("trk_cfg freq_thr link %0d", l));
      check_eq(c[`XT_TCFG_AID], committed[l][2], $sformatf("trk_cfg aid link %0d", l));
      check_eq(c[`XT_TCFG_PLL_THR], committed[l][3][15:0], $sformatf("trk_cfg pll link %0d", l));
      check_eq(c[`XT_TCFG_CN0_THR], committed[l][4][15:0], $sformatf("trk_cfg cn0 link %0d", l));
      check_eq(c[`XT_TCFG_CN0_PULL], committed[l][4][31:16], $sformatf("trk_cfg cn0 pull-in link %0d", l));
      check_eq(c[`XT_TCFG_LOCK_COUNT], (committed[l][5][7:0] == 0) ? 1 : committed[l][5][7:0],
               $sformatf("trk_cfg lock count link %0d", l));
      check_eq(c[`XT_TCFG_GAIN_RUN], (committed[l][5][11:8] == 0) ? 1 : committed[l][5][11:8],
               $sformatf("trk_cfg gain run link %0d", l));
      check_eq(c[`XT_TCFG_LOSE_RUN], (committed[l][5][15:12] == 0) ? 1 : committed[l][5][15:12],
               $sformatf("trk_cfg lose run link %0d", l));
      check_eq(c[`XT_TCFG_N_MIN], committed[l][7][27:24], $sformatf("trk_cfg n_min link %0d", l));
      check_eq(c[`XT_TCFG_N_FLOOR], (committed[l][7][31:28] == 0) ? 1 : committed[l][7][31:28],
               $sformatf("trk_cfg n_floor link %0d", l));
    end
    check(job == expected_job(), "job bus follows the shadow registers");
  endfunction

  // Check one record against the result it was made from
  function automatic void check_record(bit [`XT_RES_W-1:0] r);
    bit [63:0] b0 = beats[0];
    bit [63:0] b1 = beats[1];
    bit [63:0] b2 = beats[2];
    bit [63:0] b3 = beats[3];
    check_eq(b0[63:56], 8'h41, "record type");
    check_eq(b0[55:53], r[`XT_RES_LINK], "record link");
    check_eq(b0[52:51], 0, "record beat 0 reserved");
    check_eq(b0[50:48], r[`XT_RES_STATE], "record state");
    check_eq(b0[47:0], r[`XT_RES_TIME], "record timestamp");
    check_eq(b1[63:32], r[`XT_RES_FCW], "record fcw");
    check_eq(b1[31:24], r[`XT_RES_BIN], "record bin");
    check_eq(b1[23:19], 0, "record beat 1 reserved high");
    check_eq(b1[18:16], r[`XT_RES_NS], "record Ns");
    check_eq(b1[15:8], r[`XT_RES_SEGMENT], "record segment");
    check_eq(b1[7:0], 0, "record beat 1 reserved low");
    check_eq(b2[63], r[`XT_RES_EXC_ON], "record cleaned");
    check_eq(b2[62:48], r[`XT_RES_EXC_ZEROED], "record zeroed count");
    check_eq(b2[47:45], 0, "record beat 2 reserved high");
    check_eq(b2[44:40], r[`XT_RES_EXC_SHIFT], "record shift");
    check_eq(b2[39:33], 0, "record beat 2 reserved low");
    check_eq(b2[32:8], r[`XT_RES_CHIPS], "record chips");
    check_eq(b2[7:0], r[`XT_RES_FRAC], "record fraction");
    check_eq(b3[63:32], r[`XT_RES_CYCLES], "record cycles");
    check_eq(b3[31:0], r[`XT_RES_METRIC], "record metric");
  endfunction

  // Record a completed write in the model
  function automatic void complete_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int w = addr[11:2];
    exp_b.push_back(kind[w] == K_NONE ? SLVERR : OKAY);
    if (strb == 4'hF) begin
      if (kind[w] == K_RW) mval[w] = data & mask[w];
      if (w == W_IRQ_STATUS) exp_irq &= ~data[8:0];
      if (w == W_BANK_ERROR) exp_bank &= ~data[5:1];
      if (w == W_SAT_COUNT) exp_sat = 0;
      if (w == W_CAPTURE_DROPS) exp_capd = 0;
      if (w == W_RECORD_DROPS) exp_recd = 0;
      if (w == W_TRK_DROPS) exp_trk_drops = 0;
      if (w == W_TRK_OVERLAPS) exp_trk_overlaps = 0;
      if (w == W_JOB_CMD && data[0]) exp_job_result = 0;
      if (w == W_TRK_CMD && data[0])
        for (int r = 0; r < TRK_SETTINGS; r++) committed[data[6:4]][r] = mval[W_TRK+8*data[6:4]+r];
    end
    wr_done_count++;
    last_wr_cycle = cycle;
    last_wr_word  = w;
    last_wr_data  = data;
    last_wr_strb  = strb;
    if (w == collide_word) collide_fire = 1'b1;
  endfunction

  // Predict a read at its address handshake
  function automatic void predict_read(bit [11:0] addr);
    int w = addr[11:2];
    bit static_kind = (kind[w] != K_DYN) || dyn_static;
    exp_raddr.push_back(addr);
    exp_rr.push_back(kind[w] == K_NONE ? SLVERR : OKAY);
    exp_rchk.push_back(static_kind);
    exp_rd.push_back((kind[w] == K_RW || kind[w] == K_CONST || kind[w] == K_DYN) ? mval[w] : 0);
  endfunction

  function automatic bit saturating(bit [31:0] count);
    return count != 32'hFFFF_FFFF;
  endfunction

  // Monitor and models
  bit [2:0] mon_link;
  bit [2:0] mon_state;
  bit [11:0] mon_addr;
  bit [31:0] mon_data;
  bit mon_check;

  always @(posedge clk) begin
    cycle++;
    aw_hs = s_axil_awvalid && s_axil_awready;
    w_hs  = s_axil_wvalid && s_axil_wready;
    ar_hs = s_axil_arvalid && s_axil_arready;
    if (!rst_n) begin
      check(!s_axil_awready && !s_axil_wready && !s_axil_arready, "ready low in reset");
      check(!s_axil_bvalid && !s_axil_rvalid && !m_axis_meas_tvalid, "valid low in reset");
      check(!irq && !job_submit && !job_abort, "irq and pulses low in reset");
      m_aw.delete();
      m_wd.delete();
      m_ws.delete();
      exp_b.delete();
      exp_rr.delete();
      exp_rd.delete();
      exp_rchk.delete();
      exp_raddr.delete();
      rec_q.delete();
      beats.delete();
      held = 0;
      model_reset();
    end else begin
      // Sequencer side events
      if (job_submit) begin
        submits_seen++;
        submit_cycle = cycle;
        check(!tb_wait, "no submission while waiting");
        check_eq(cycle - last_wr_cycle, 2, "job_submit two cycles after the JOB_CMD handshake");
        check(last_wr_word == W_JOB_CMD && last_wr_data[0] && last_wr_strb == 4'hF,
              "job_submit follows a JOB_CMD submit write");
        check(job == expected_job(), "job bus equals the shadow registers at job_submit");
        tb_wait = 1'b1;
      end
      if (job_abort) begin
        aborts_seen++;
        abort_cycle = cycle;
        check_eq(cycle - last_wr_cycle, 2, "job_abort two cycles after the JOB_CMD handshake");
        check(last_wr_word == W_JOB_CMD && last_wr_data[1],
              "job_abort follows a JOB_CMD abort write");
        check_eq(job_abort_link, last_wr_data[6:4], "job_abort_link");
      end
      if (bank_err_clear) begin
        bank_clears_seen++;
        check(last_wr_word == W_BANK_ERROR && |last_wr_data[5:1],
              "bank_err_clear follows a clearing write");
      end
      if (tb_wait) begin
        check(!s_axil_awready && !s_axil_wready && !s_axil_arready,
              "port held during a submission");
      end
      if (job_answer && tb_wait) begin
        tb_wait = 1'b0;
        exp_job_result = {
          job_accept ? 1'b0 : job_reason[4],
          1'b1,
          job_accept ? 4'd0 : job_reason[3:0],
          2'b00,
          !job_accept,
          job_accept
        };
        if (!job_accept) exp_irq[3] = 1'b1;
      end

      // Results and records
      if (res_valid) begin
        mon_link = res[`XT_RES_LINK];
        mon_state = res[`XT_RES_STATE];
        last_res[mon_link] = res;
        has_res[mon_link] = 1'b1;
        if (mon_state == 3) exp_irq[0] = 1'b1;
        if (mon_state == 4) exp_irq[1] = 1'b1;
        if (mon_state == 5) exp_irq[2] = 1'b1;
        if (held < 8) begin
          rec_q.push_back(res);
          held++;
        end else begin
          exp_irq[5] = 1'b1;
          total_drops++;
          if (saturating(exp_recd)) exp_recd++;
          if (m_axis_meas_tvalid && m_axis_meas_tready && m_axis_meas_tlast) full_last_collisions++;
        end
      end
      if (m_axis_meas_tvalid && m_axis_meas_tready) begin
        beats.push_back(m_axis_meas_tdata);
        check_eq(m_axis_meas_tlast, beats.size() == 4, "tlast on the fourth beat only");
        if (m_axis_meas_tlast || beats.size() == 4) begin
          if (rec_q.size() == 0) check(0, "record without a result");
          else check_record(rec_q.pop_front());
          held--;
          records_got++;
          beats.delete();
        end
      end
      if (!m_axis_meas_tvalid) begin
        check(m_axis_meas_tdata == 0 && !m_axis_meas_tlast, "record outputs zero while idle");
        check(beats.size() == 0, "no gap inside a record");
      end

      // Other events
      if (cap_drop) begin
        exp_irq[7] = 1'b1;
        if (saturating(exp_capd)) exp_capd++;
      end
      if (sat_event && saturating(exp_sat)) exp_sat++;
      if (|mem_err_pulse[5:1]) exp_irq[6] = 1'b1;
      exp_bank |= mem_err_pulse[5:1];
      if (trk_drop) begin
        exp_irq[8] = 1'b1;
        if (saturating(exp_trk_drops)) exp_trk_drops++;
      end
      if (trk_overlap && saturating(exp_trk_overlaps)) exp_trk_overlaps++;
      if (trk_lost) exp_irq[4] = 1'b1;
      if (trk_stop_valid) begin
        stops_seen++;
        check_eq(cycle - last_wr_cycle, 2, "trk_stop_valid two cycles after the TRK_CMD handshake");
        check(last_wr_word == W_TRK_CMD && last_wr_data[1] && last_wr_strb == 4'hF,
              "trk_stop_valid follows a TRK_CMD stop write");
        check_eq(trk_stop_link, last_wr_data[6:4], "trk_stop_link");
      end

      // Register port
      if (aw_hs) m_aw.push_back(s_axil_awaddr);
      if (w_hs) begin
        m_wd.push_back(s_axil_wdata);
        m_ws.push_back(s_axil_wstrb);
      end
      if (m_aw.size() > 0 && m_wd.size() > 0) begin
        mon_addr = m_aw.pop_front();
        if (ar_hs && s_axil_araddr[11:2] == mon_addr[11:2]) same_cycle_hits++;
        complete_write(mon_addr, m_wd.pop_front(), m_ws.pop_front());
      end
      if (ar_hs) predict_read(s_axil_araddr);
      if (s_axil_bvalid && s_axil_bready) begin
        if (exp_b.size() == 0) check(0, "write response without a request");
        else check_eq(s_axil_bresp, exp_b.pop_front(), "bresp");
        b_log.push_back(s_axil_bresp);
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (exp_rr.size() == 0) check(0, "read response without a request");
        else begin
          mon_addr  = exp_raddr.pop_front();
          mon_data  = exp_rd.pop_front();
          mon_check = exp_rchk.pop_front();
          check_eq(s_axil_rresp, exp_rr.pop_front(), $sformatf("rresp of 0x%03h", mon_addr));
          if (mon_check) check_eq(s_axil_rdata, mon_data, $sformatf("rdata of 0x%03h", mon_addr));
        end
        r_log_d.push_back(s_axil_rdata);
        r_log_r.push_back(s_axil_rresp);
      end
    end
  end

  // Channel drivers, bus ready randomizers and the sequencer stub
  always @(negedge clk) begin
    if (flush) begin
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      s_axil_arvalid = 1'b0;
      aw_q.delete();
      wd_q.delete();
      ws_q.delete();
      ar_q.delete();
    end else begin
      if (s_axil_awvalid && aw_hs) s_axil_awvalid = 1'b0;
      if (!s_axil_awvalid) begin
        if (aw_gap > 0) aw_gap--;
        else if (aw_q.size() > 0) begin
          s_axil_awaddr = aw_q.pop_front();
          s_axil_awprot = 3'($urandom);
          s_axil_awvalid = 1'b1;
          aw_gap = $urandom_range(0, aw_gap_max);
        end
      end
      if (s_axil_wvalid && w_hs) s_axil_wvalid = 1'b0;
      if (!s_axil_wvalid) begin
        if (w_gap > 0) w_gap--;
        else if (wd_q.size() > 0) begin
          s_axil_wdata = wd_q.pop_front();
          s_axil_wstrb = ws_q.pop_front();
          s_axil_wvalid = 1'b1;
          w_gap = $urandom_range(0, w_gap_max);
        end
      end
      if (s_axil_arvalid && ar_hs) s_axil_arvalid = 1'b0;
      if (!s_axil_arvalid) begin
        if (ar_gap > 0) ar_gap--;
        else if (ar_q.size() > 0) begin
          s_axil_araddr = ar_q.pop_front();
          s_axil_arprot = 3'($urandom);
          s_axil_arvalid = 1'b1;
          ar_gap = $urandom_range(0, ar_gap_max);
        end
      end
    end
    s_axil_bready = $urandom_range(0, 99) < bready_pct;
    s_axil_rready = $urandom_range(0, 99) < rready_pct;
    m_axis_meas_tready = (tready_force >= 0) ?
        tready_force[0] : ($urandom_range(0, 99) < tready_pct);
    if (time_run) sample_time = sample_time + 1'b1;

    // Answer a submission after a random delay
    job_answer = 1'b0;
    if (!rst_n) ans_pending = 1'b0;
    else begin
      if (ans_pending) begin
        ans_cd--;
        if (ans_cd == 0) begin
          job_answer  = 1'b1;
          job_accept  = ans_accept;
          job_reason  = ans_reason;
          ans_pending = 1'b0;
        end
      end
      if (job_submit) begin
        ans_cd = $urandom_range(0, ans_delay_max);
        ans_accept = (ans_force >= 0) ? ans_force[0] : 1'($urandom);
        ans_reason = ans_accept ? 5'($urandom) : 5'($urandom_range(1, 16));
        ans_pending = 1'b1;
        if (ans_cd == 0) begin
          job_answer  = 1'b1;
          job_accept  = ans_accept;
          job_reason  = ans_reason;
          ans_pending = 1'b0;
        end
      end
    end

    // Fire events in the cycle in which a write takes effect
    if (collide_driving) begin
      collide_driving = 1'b0;
      cap_drop = 1'b0;
      sat_event = 1'b0;
      mem_err_pulse = '0;
      trk_drop = 1'b0;
      trk_overlap = 1'b0;
    end
    if (collide_fire) begin
      collide_fire = 1'b0;
      collide_word = -1;
      collide_done++;
      collide_driving = 1'b1;
      cap_drop = collide_events[0];
      sat_event = collide_events[1];
      mem_err_pulse = collide_events[2] ? 6'b000100 : 6'b0;
      trk_drop = collide_events[3];
      trk_overlap = collide_events[4];
    end
  end

  // Register port tasks
  task automatic axi_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
    int idx = wr_issued;
    aw_q.push_back(addr);
    wd_q.push_back(data);
    ws_q.push_back(strb);
    wr_issued++;
    while (b_log.size() <= idx) @(posedge clk);
    resp = b_log[idx];
  endtask

  task automatic axi_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int idx = rd_issued;
    ar_q.push_back(addr);
    rd_issued++;
    while (r_log_d.size() <= idx) @(posedge clk);
    data = r_log_d[idx];
    resp = r_log_r[idx];
  endtask

  task automatic write_reg(int word, bit [31:0] data);
    bit [1:0] resp;
    axi_write(12'(word * 4), data, 4'hF, resp);
    check_eq(resp, OKAY, $sformatf("bresp of 0x%03h", word * 4));
  endtask

  task automatic read_reg(int word, output bit [31:0] data);
    bit [1:0] resp;
    axi_read(12'(word * 4), data, resp);
    check_eq(resp, OKAY, $sformatf("rresp of 0x%03h", word * 4));
  endtask

  task automatic read_expect(int word, bit [31:0] expected, string what);
    bit [31:0] data;
    read_reg(word, data);
    check_eq(data, expected, what);
  endtask

  // Queue traffic without waiting
  function automatic void post_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    aw_q.push_back(addr);
    wd_q.push_back(data);
    ws_q.push_back(strb);
    wr_issued++;
  endfunction

  function automatic void post_read(bit [11:0] addr);
    ar_q.push_back(addr);
    rd_issued++;
  endfunction

  task automatic drain(int limit);
    int n = 0;
    while ((b_log.size() < wr_issued || r_log_d.size() < rd_issued) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, "register traffic drained");
  endtask

  task automatic wait_records(int limit);
    int n = 0;
    while ((held > 0 || m_axis_meas_tvalid) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, "record FIFO drained");
  endtask

  // Event drivers
  function automatic bit [`XT_RES_W-1:0] random_result(int link, int state);
    bit [`XT_RES_W-1:0] r;
    for (int i = 0; i < `XT_RES_W; i += 32) r[i+:32] = $urandom;
    r[`XT_RES_LINK]  = 3'(link);
    r[`XT_RES_STATE] = 3'(state);
    return r;
  endfunction

  task automatic pulse_result(bit [`XT_RES_W-1:0] r);
    @(negedge clk);
    res = r;
    res_valid = 1'b1;
    records_sent++;
    @(negedge clk);
    res_valid = 1'b0;
    res = random_result(0, 0);
  endtask

  task automatic pulse_event(bit cap, bit sat, bit [5:0] mem);
    @(negedge clk);
    cap_drop = cap;
    sat_event = sat;
    mem_err_pulse = mem;
    @(negedge clk);
    cap_drop = 1'b0;
    sat_event = 1'b0;
    mem_err_pulse = '0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    flush = 1'b1;
    repeat (cycles) @(negedge clk);
    wr_issued = b_log.size();
    rd_issued = r_log_d.size();
    flush = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Every register at its reset value, every unmapped address answered SLVERR
  task automatic sweep_reads();
    for (int w = 0; w < WORDS; w++) post_read(12'(w * 4 + $urandom_range(0, 3)));
    drain(20 * WORDS);
  endtask

  task automatic test_regmap();
    bit [1:0] resp;
    bit [31:0] data;
    int order[$];
    $display("reading every address after reset");
    sweep_reads();
    check_outputs();

    $display("writing every address with random data");
    for (int w = 0; w < WORDS; w++) order.push_back(w);
    order.shuffle();
    for (int i = 0; i < WORDS; i++) begin
      int w = order[i];
      data = $urandom;
      if (w == W_JOB_CMD) data[1:0] = 2'b00;
      post_write(12'(w * 4), data, 4'hF);
    end
    drain(20 * WORDS);
    settle(2);
    check_eq(submits_seen + aborts_seen, 0, "no command from data writes");
    sweep_reads();
    check_outputs();

    $display("writing with partial strobes");
    for (int w = 0; w < WORDS; w++) begin
      bit [3:0] strb = 4'($urandom_range(0, 14));
      post_write(12'(w * 4), $urandom, strb);
    end
    drain(20 * WORDS);
    sweep_reads();
    check_outputs();

    $display("writing all ones and all zeros");
    for (int w = 0; w < WORDS; w++) if (kind[w] == K_RW) post_write(12'(w * 4), '1, 4'hF);
    drain(20 * WORDS);
    sweep_reads();
    check_outputs();
    for (int w = 0; w < WORDS; w++) if (kind[w] == K_RW) post_write(12'(w * 4), '0, 4'hF);
    drain(20 * WORDS);
    sweep_reads();
    check_outputs();

    // Unmapped write changes nothing
    axi_write(12'h03C, '1, 4'hF, resp);
    check_eq(resp, SLVERR, "SLVERR on an unmapped write");
    axi_read(12'hFFC, data, resp);
    check_eq(resp, SLVERR, "SLVERR on an unmapped read");
  endtask

  // Back-to-back accesses with no backpressure
  task automatic measure_rates();
    longint start;
    longint write_cycles;
    longint read_cycles;
    aw_gap_max = 0;
    w_gap_max  = 0;
    ar_gap_max = 0;
    bready_pct = 100;
    rready_pct = 100;
    settle(4);
    start = cycle;
    for (int i = 0; i < 60; i++) post_write(12'(W_IRQ_ENABLE * 4), $urandom, 4'hF);
    drain(1000);
    write_cycles = cycle - start;
    start = cycle;
    for (int i = 0; i < 60; i++) post_read(12'(W_IRQ_ENABLE * 4));
    drain(1000);
    read_cycles = cycle - start;
    $display("60 writes in %0d cycles, 60 reads in %0d cycles", write_cycles, read_cycles);
    check(write_cycles <= 3 * 60 + 6, "one write every three cycles");
    check(read_cycles <= 3 * 60 + 6, "one read every three cycles");
  endtask

  // Random concurrent traffic on both channels
  task automatic test_axi_random();
    int pool[$];
    int hot_words[$];
    dyn_static = 1'b1;
    measure_rates();
    for (int w = 0; w < WORDS; w++) if (kind[w] != K_WO) pool.push_back(w);
    hot_words = '{W_IRQ_ENABLE, W_REQUANT, W_JOB_CTRL + 6, W_CODE + 5};
    for (int phase = 0; phase < 6; phase++) begin
      int ops = 1500;
      case (phase)
        0: begin
          aw_gap_max = 0;
          w_gap_max  = 0;
          ar_gap_max = 0;
          bready_pct = 100;
          rready_pct = 100;
        end
        1: begin
          aw_gap_max = 3;
          w_gap_max  = 3;
          ar_gap_max = 3;
          bready_pct = 50;
          rready_pct = 50;
        end
        2: begin
          aw_gap_max = 8;
          w_gap_max  = 0;
          ar_gap_max = 1;
          bready_pct = 80;
          rready_pct = 30;
        end
        3: begin
          aw_gap_max = 0;
          w_gap_max  = 8;
          ar_gap_max = 1;
          bready_pct = 30;
          rready_pct = 80;
        end
        default: begin
          aw_gap_max = $urandom_range(0, 4);
          w_gap_max  = $urandom_range(0, 4);
          ar_gap_max = $urandom_range(0, 4);
          bready_pct = $urandom_range(10, 100);
          rready_pct = $urandom_range(10, 100);
        end
      endcase
      $display("traffic phase %0d: gaps %0d/%0d/%0d, bready %0d%%, rready %0d%%", phase,
               aw_gap_max, w_gap_max, ar_gap_max, bready_pct, rready_pct);
      for (int i = 0; i < ops; i++) begin
        int w = (phase % 2 == 0) ? hot_words[$urandom_range(
            0, 3
        )] : pool[$urandom_range(
            0, pool.size()-1
        )];
        bit [3:0] strb = ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF;
        if ($urandom_range(0, 1)) post_write(12'(w * 4 + $urandom_range(0, 3)), $urandom, strb);
        else post_read(12'(w * 4 + $urandom_range(0, 3)));
      end
      drain(40 * ops);
      check_outputs();
    end
    $display("reads accepted with a write to the same address: %0d", same_cycle_hits);
    check(same_cycle_hits > 0, "same-cycle read and write happened");
  endtask

  // Job submission through the shadow registers
  task automatic test_job();
    bit [31:0] data;
    int submits = 0;
    int aborts = 0;
    dyn_static = 1'b0;
    for (int i = 0; i < 60; i++) begin
      int kind_of_job = $urandom_range(0, 9);
      longint done;
      for (int r = 0; r < 13; r++)
      if ($urandom_range(0, 2) > 0) write_reg(W_JOB_CTRL + r, $urandom);
      ans_force = (i % 7 == 3) ? 0 : -1;
      done = wr_done_count;
      if (kind_of_job < 6) begin
        post_write(12'(W_JOB_CMD * 4), {$urandom} & ~32'h2 | 32'h1, 4'hF);
        submits++;
      end else if (kind_of_job < 8) begin
        post_write(12'(W_JOB_CMD * 4), ({$urandom} & ~32'h3) | 32'h2, 4'hF);
        aborts++;
      end else if (kind_of_job < 9) begin
        post_write(12'(W_JOB_CMD * 4), {$urandom} | 32'h3, 4'hF);
        submits++;
        aborts++;
      end else begin
        post_write(12'(W_JOB_CMD * 4), {$urandom} | 32'h3, 4'($urandom_range(0, 14)));
      end

      // Read the answer right after the command is accepted
      while (wr_done_count == done) @(posedge clk);
      read_reg(W_JOB_RESULT, data);
      check_eq(data, exp_job_result, "JOB_RESULT after the command");
      drain(1000);
      check_eq(submits_seen, submits, "submissions seen");
      check_eq(aborts_seen, aborts, "aborts seen");
      if (kind_of_job == 8) check_eq(submit_cycle, abort_cycle, "abort and submit together");
    end
    read_expect(W_JOB_CMD, 0, "JOB_CMD reads zero");
    read_expect(W_IRQ_STATUS, exp_irq, "rejection interrupt");
    check(exp_irq[3], "a rejection was seen");
    write_reg(W_IRQ_STATUS, 32'h8);
    read_expect(W_IRQ_STATUS, 0, "rejection interrupt cleared");
    check_outputs();
  endtask

  task automatic check_result_regs();
    for (int l = 0; l < LINKS; l++) begin
      bit [`XT_RES_W-1:0] r = last_res[l];
      bit [2:0] live = link_state[3*l+:3];
      bit [2:0] st = (live == 1 || live == 2) ? live : r[`XT_RES_STATE];
      read_expect(W_RES + 8 * l + 0, {
                  r[`XT_RES_REASON], r[`XT_RES_REASON_HI], 3'd0, r[`XT_RES_SEGMENT], 5'd0, r[`XT_RES_NS], 5'd0, st},
                  $sformatf("RES_STATE link %0d", l));
      read_expect(W_RES + 8 * l + 1, r[`XT_RES_CHIPS], $sformatf("RES_CHIPS link %0d", l));
      read_expect(W_RES + 8 * l + 2, r[`XT_RES_FRAC], $sformatf("RES_FRAC link %0d", l));
      read_expect(W_RES + 8 * l + 3, r[`XT_RES_FCW], $sformatf("RES_FCW link %0d", l));
      read_expect(W_RES + 8 * l + 4, r[`XT_RES_BIN], $sformatf("RES_BIN link %0d", l));
      read_expect(W_RES + 8 * l + 5, r[`XT_RES_TIME] & 48'hFFFF_FFFF, $sformatf(
                  "RES_TIME_LO link %0d", l));
      read_expect(W_RES + 8 * l + 6, r[`XT_RES_TIME] >> 32, $sformatf("RES_TIME_HI link %0d", l));
      read_expect(W_RES + 8 * l + 7, r[`XT_RES_CYCLES], $sformatf("RES_CYCLES link %0d", l));
      read_expect(W_RES_EXCISE + l, {
                  1'b0, r[`XT_RES_EXC_ZEROED], 3'd0, r[`XT_RES_EXC_SHIFT], 7'd0, r[`XT_RES_EXC_ON]},
                  $sformatf("RES_EXCISE link %0d", l));
    end
  endtask

  // Results, records and status
  task automatic test_results();
    dyn_static = 1'b0;
    for (int i = 0; i < 200; i++) begin
      if (i % 50 == 0) tready_pct = $urandom_range(20, 100);
      pulse_result(random_result($urandom_range(0, 7), $urandom_range(3, 6)));
      if ($urandom_range(0, 1)) settle($urandom_range(0, 12));
    end
    tready_pct = 100;
    wait_records(1000);
    settle(2);
    $display("records sent %0d, received %0d, dropped %0d", records_sent, records_got, exp_recd);
    check_eq(records_got + total_drops, records_sent, "every result recorded or counted");
    check_result_regs();
    read_expect(W_IRQ_STATUS, exp_irq, "IRQ_STATUS after results");
    read_expect(W_RECORD_DROPS, exp_recd, "RECORD_DROPS after results");

    $display("checking STATUS and live job states");
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      link_state  = {$urandom};
      engine_busy = 1'($urandom);
      begin
        bit [8:0] st;
        for (int l = 0; l < LINKS; l++)
        st[l] = (link_state[3*l+:3] == 1) || (link_state[3*l+:3] == 2);
        st[8] = engine_busy;
        read_expect(W_STATUS, st, "STATUS");
      end
      if (i % 5 == 0) check_result_regs();
    end
    @(negedge clk);
    link_state  = '0;
    engine_busy = 1'b0;
  endtask

  // Record FIFO full with the stream stalled
  task automatic test_record_full();
    dyn_static = 1'b0;
    tready_pct = 0;
    $display("sending 20 results with the stream stalled");
    for (int i = 0; i < 20; i++) pulse_result(random_result(i % 8, 3 + i % 4));
    settle(4);
    check_eq(records_got, 0, "nothing sent while stalled");
    check_eq(held, 8, "eight records held");
    check_eq(exp_recd, 12, "twelve records dropped");
    read_expect(W_RECORD_DROPS, 12, "RECORD_DROPS");
    read_expect(W_IRQ_STATUS, exp_irq, "record drop interrupt");
    check(exp_irq[5], "interrupt 5 expected");

    // A record offered as the last beat of a full FIFO leaves is dropped
    $display("offering a record in the cycle the head record leaves");
    @(posedge clk);
    #1;
    tready_force = 1;
    do begin
      @(posedge clk);
      #1;
    end while (beats.size() != 3);
    res = random_result(2, 3);
    res_valid = 1'b1;
    records_sent++;
    @(posedge clk);
    #1;
    tready_force = 0;
    res = random_result(3, 4);
    records_sent++;
    @(posedge clk);
    #1;
    res_valid = 1'b0;
    settle(2);
    check_eq(full_last_collisions, 1, "record offered with the last beat of a full FIFO");
    check_eq(records_got, 1, "one record left");
    check_eq(exp_recd, 13, "the colliding record was dropped");
    check_eq(held, 8, "the next record took the free place");
    read_expect(W_RECORD_DROPS, 13, "RECORD_DROPS after the collision");
    tready_force = -1;

    $display("draining with random backpressure");
    tready_pct = 40;
    wait_records(2000);
    check_eq(records_got, 9, "nine whole records");
    write_reg(W_RECORD_DROPS, $urandom);
    read_expect(W_RECORD_DROPS, 0, "RECORD_DROPS cleared");

    $display("bursts against random backpressure");
    for (int i = 0; i < 300; i++) begin
      if (i % 30 == 0) tready_pct = $urandom_range(0, 100);
      pulse_result(random_result($urandom_range(0, 7), $urandom_range(0, 7)));
      if ($urandom_range(0, 3) == 0) settle($urandom_range(0, 10));
    end
    tready_pct = 100;
    wait_records(2000);
    settle(2);
    check_eq(records_got + total_drops, records_sent, "every result recorded or counted");
    read_expect(W_RECORD_DROPS, exp_recd, "RECORD_DROPS after bursts");
    $display("records sent %0d, received %0d", records_sent, records_got);
  endtask

  // Arrange for events in the cycle in which a write to word takes effect
  task automatic colliding_write(int word, bit [31:0] data, bit [4:0] events);
    int done = collide_done;
    collide_word   = word;
    collide_events = events;
    write_reg(word, data);
    settle(2);
    check_eq(collide_done, done + 1, "collision events fired");
  endtask

  // Interrupts, W1C and RC registers
  task automatic test_irq();
    bit [ 7:0] enable;
    bit [31:0] data;
    dyn_static = 1'b0;
    tready_pct = 100;
    enable = 8'($urandom);
    write_reg(W_IRQ_ENABLE, enable);
    $display("raising each source, interrupt enable 0x%02h", enable);
    for (int round = 0; round < 3; round++) begin
      for (int src = 0; src < 9; src++) begin
        case (src)
          0: pulse_result(random_result($urandom_range(0, 7), 3));
          1: pulse_result(random_result($urandom_range(0, 7), 4));
          2: pulse_result(random_result($urandom_range(0, 7), 5));
          3: pulse_result(random_result($urandom_range(0, 7), 6));
          4: pulse_event(1'b1, 1'b0, 6'd0);
          5: pulse_event(1'b0, 1'b1, 6'd0);
          6: pulse_event(1'b0, 1'b0, 6'(1 << $urandom_range(0, 5)));
          7: begin
            ans_force = 0;
            write_reg(W_JOB_CMD, 1);
            settle(6);
            ans_force = -1;
          end
          default: begin
            tready_pct = 0;
            for (int i = 0; i < 9; i++) pulse_result(random_result(0, 6));
            tready_pct = 100;
          end
        endcase
        settle(2);
        check_eq(irq, |(exp_irq & enable), $sformatf("irq after source step %0d", src));
        read_expect(W_IRQ_STATUS, exp_irq, $sformatf("IRQ_STATUS after source step %0d", src));
        wait_records(1000);
      end
      read_expect(W_BANK_ERROR, {exp_bank, 1'b0}, "BANK_ERROR");
      read_expect(W_SAT_COUNT, exp_sat, "SAT_COUNT");
      read_expect(W_CAPTURE_DROPS, exp_capd, "CAPTURE_DROPS");
      read_expect(W_RECORD_DROPS, exp_recd, "RECORD_DROPS");
      data = $urandom;
      write_reg(W_IRQ_STATUS, data);
      settle(1);
      check_eq(irq, |(exp_irq & enable), "irq after a partial clear");
      read_expect(W_IRQ_STATUS, exp_irq, "IRQ_STATUS after a partial clear");
      write_reg(W_IRQ_STATUS, '1);
      read_expect(W_IRQ_STATUS, 0, "IRQ_STATUS cleared");
      check(!irq, "irq low when nothing is pending");
      write_reg(W_BANK_ERROR, '1);
      read_expect(W_BANK_ERROR, 0, "BANK_ERROR cleared");
      enable = 8'($urandom) | 8'h80;
      write_reg(W_IRQ_ENABLE, enable);
    end
    check(bank_clears_seen > 0, "bank_err_clear pulsed");

    $display("set and clear in the same cycle");
    for (int i = 0; i < 10; i++) begin
      pulse_event(1'b1, 1'b1, 6'b000100);
      colliding_write(W_IRQ_STATUS, 32'hC0, 3'b100);
      read_expect(W_IRQ_STATUS, exp_irq, "IRQ_STATUS after a collision");
      check(exp_irq[6] && !exp_irq[7], "bit 6 stays set, bit 7 clears");
      colliding_write(W_IRQ_STATUS, 32'hC0, 3'b001);
      read_expect(W_IRQ_STATUS, exp_irq, "IRQ_STATUS after a second collision");
      check(!exp_irq[6] && exp_irq[7], "bit 7 stays set, bit 6 clears");
      colliding_write(W_BANK_ERROR, 32'h3E, 3'b100);
      read_expect(W_BANK_ERROR, 32'h04, "BANK_ERROR bit stays set");
      colliding_write(W_SAT_COUNT, 0, 3'b010);
      read_expect(W_SAT_COUNT, 1, "SAT_COUNT is 1 after a colliding clear");
      colliding_write(W_CAPTURE_DROPS, 0, 3'b001);
      read_expect(W_CAPTURE_DROPS, 1, "CAPTURE_DROPS is 1 after a colliding clear");
      write_reg(W_IRQ_STATUS, '1);
      write_reg(W_BANK_ERROR, '1);
      for (int k = 0; k < 3; k++) pulse_event(1'b1, 1'b1, 6'($urandom));
      read_expect(W_SAT_COUNT, exp_sat, "SAT_COUNT counts");
      read_expect(W_CAPTURE_DROPS, exp_capd, "CAPTURE_DROPS counts");
    end

    $display("latching TIME_HI");
    @(negedge clk);
    sample_time = 48'h0001_FFFF_FF80;
    time_run = 1'b1;
    for (int i = 0; i < 40; i++) begin
      bit [31:0] lo;
      bit [31:0] hi;
      longint t_first;
      longint t_last;
      bit found = 1'b0;
      t_first = sample_time;
      read_reg(W_TIME_LO, lo);
      t_last = sample_time;
      settle($urandom_range(0, 3));
      read_reg(W_TIME_HI, hi);
      for (longint t = t_first; t <= t_last; t++) begin
        if (t[31:0] == lo) begin
          found = 1'b1;
          check_eq(hi, t[47:32], "TIME_HI latched with TIME_LO");
        end
      end
      check(found, "TIME_LO within the read window");
    end
  endtask

  // Reset alone in mid-traffic, and an access right after it
  task automatic test_reset();
    bit [1:0] resp;
    for (int iter = 0; iter < 8; iter++) begin
      int word = W_CODE + $urandom_range(0, 31);
      bit [31:0] value = $urandom;
      dyn_static = 1'b0;
      tready_pct = $urandom_range(0, 100);
      $display("reset %0d in mid-traffic", iter);
      for (int i = 0; i < 60; i++) begin
        int w = $urandom_range(
            0, 1
        ) ? W_CODE + $urandom_range(
            0, 31
        ) : $urandom_range(
            0, WORDS - 1
        );
        if (w == W_JOB_CMD) w = W_JOB_CTRL;
        if ($urandom_range(0, 1)) post_write(12'(w * 4), $urandom, 4'hF);
        else post_read(12'(w * 4));
      end
      ans_delay_max = 4;
      post_write(12'(W_JOB_CMD * 4), 1, 4'hF);
      fork
        begin
          for (int i = 0; i < 12; i++) begin
            pulse_result(random_result($urandom_range(0, 7), $urandom_range(3, 6)));
            pulse_event(1'($urandom), 1'($urandom), 6'($urandom));
          end
        end
        begin
          settle($urandom_range(5, 60));
        end
      join_any
      disable fork;
      res_valid = 1'b0;
      cap_drop = 1'b0;
      sat_event = 1'b0;
      mem_err_pulse = '0;
      apply_reset($urandom_range(1, 4));

      // Access in the first cycle after reset
      s_axil_awaddr  = 12'(word * 4);
      s_axil_awvalid = 1'b1;
      s_axil_wdata   = value;
      s_axil_wstrb   = 4'hF;
      s_axil_wvalid  = 1'b1;
      s_axil_araddr  = 12'(word * 4);
      s_axil_arvalid = 1'b1;
      wr_issued++;
      rd_issued++;
      @(posedge clk);
      #1;
      check(aw_hs && w_hs && ar_hs, "every channel accepts in the first cycle after reset");
      dyn_static = 1'b1;
      tready_pct = 100;
      drain(100);
      check_eq(r_log_d[rd_issued-1], value & mask[word], "read in the first cycle sees the write");
      settle(4);
      check(!m_axis_meas_tvalid, "record FIFO empty after reset");
      check(!irq, "irq low after reset");
      mval[word] = rstv[word];
      write_reg(word, rstv[word]);
      sweep_reads();
      check_outputs();
    end
  endtask

  // Tracking registers: settings bus, status, counters and commands
  function automatic bit [31:0] expected_trk_status(int link);
    bit [`XT_TRK_STATUS_W-1:0] st = trk_status[link*`XT_TRK_STATUS_W+:`XT_TRK_STATUS_W];
    bit [31:0] word = '0;
    word[2:0] = trk_state[link*`XT_TSTATE_W+:`XT_TSTATE_W];
    word[4] = st[`XT_TST_KLOCK];
    word[5] = st[`XT_TST_CLOCK];
    word[6] = st[`XT_TST_COARSE];
    word[15:8] = st[`XT_TST_SKIPPED];
    word[31:16] = st[`XT_TST_CN0];
    return word;
  endfunction

  task automatic pulse_trk(bit drop, bit overlap, bit lost);
    @(negedge clk);
    trk_drop = drop;
    trk_overlap = overlap;
    trk_lost = lost;
    @(negedge clk);
    trk_drop = 1'b0;
    trk_overlap = 1'b0;
    trk_lost = 1'b0;
  endtask

  task automatic test_trk();
    int stops = 0;
    dyn_static = 1'b0;

    $display("staging and committing every period, pull-in period and min_shift value");
    for (int i = 0; i < 64; i++) begin
      int l = $urandom_range(0, LINKS - 1);
      bit [31:0] periods = $urandom;
      bit [31:0] cmd = {25'd0, 3'(l), 4'b0000};
      periods[3:0]   = 4'(i);
      periods[11:8]  = 4'(i * 7);
      periods[19:16] = 4'(i * 5);
      write_reg(W_TRK + 8 * l, periods);
      for (int r = 1; r < TRK_SETTINGS; r++) begin
        if (r != TRK_STATUS && $urandom_range(0, 1)) write_reg(W_TRK + 8 * l + r, $urandom);
      end
      check_outputs();
      cmd[0] = (i % 4 != 3);
      cmd[1] = (i % 8 == 5);
      if (cmd[1]) stops++;
      write_reg(W_TRK_CMD, cmd | ($urandom & 32'hFFFF_FF8C));
      settle(2);
      check_outputs();
    end
    $display("committing every value of the lock runs, n_min and n_floor");
    for (int i = 0; i < 16; i++) begin
      int l = i % LINKS;
      bit [31:0] counts = $urandom;
      bit [31:0] freq = $urandom;
      counts[7:0] = 8'(i * 17);
      counts[11:8] = 4'(i);
      counts[15:12] = 4'(15 - i);
      freq[27:24] = 4'(i * 3);
      freq[31:28] = 4'(i * 7);
      write_reg(W_TRK + 8 * l + 5, counts);
      write_reg(W_TRK + 8 * l + 7, freq);
      write_reg(W_TRK_CMD, {25'd0, 3'(l), 4'b0001});
      settle(2);
      check_outputs();
    end
    check_eq(stops_seen, stops, "stop commands seen");
    for (int l = 0; l < LINKS; l++) begin
      for (int r = 0; r < TRK_SETTINGS; r++) begin
        if (r == TRK_STATUS) continue;
        read_expect(W_TRK + 8 * l + r, mval[W_TRK+8*l+r], $sformatf("setting %0d link %0d", r, l));
      end
    end

    $display("reading the status of every link");
    for (int i = 0; i < 30; i++) begin
      bit [LINKS-1:0] tracked = '0;
      @(negedge clk);
      for (int l = 0; l < LINKS; l++) begin
        trk_state[l*`XT_TSTATE_W+:`XT_TSTATE_W] = 3'($urandom_range(0, 7));
        tracked[l] = trk_state[l*`XT_TSTATE_W+:`XT_TSTATE_W] inside {1, 2, 3};
      end
      for (int b = 0; b < `XT_LINKS * `XT_TRK_STATUS_W; b += 32) trk_status[b+:32] = $urandom;
      for (int l = 0; l < LINKS; l++) begin
        read_expect(W_TRK + 8 * l + TRK_STATUS, expected_trk_status(l), $sformatf(
                    "TRK_STATUS link %0d", l));
      end
      read_expect(W_TRK_TRACKED, tracked, "TRK_TRACKED");
      check_eq(trk_tracked, tracked, "trk_tracked");
    end

    $display("counting tracker drops, overlaps and lost locks");
    write_reg(W_IRQ_ENABLE, 32'h110);
    for (int i = 0; i < 200; i++) begin
      pulse_trk($urandom_range(0, 2) == 0, $urandom_range(0, 2) == 0, $urandom_range(0, 9) == 0);
      if ($urandom_range(0, 3) == 0) settle($urandom_range(0, 4));
    end
    settle(2);
    check_eq(irq, |(exp_irq & 9'h110), "irq from tracker sources");
    read_expect(W_TRK_DROPS, exp_trk_drops, "TRK_DROPS");
    read_expect(W_TRK_OVERLAPS, exp_trk_overlaps, "TRK_OVERLAPS");
    read_expect(W_IRQ_STATUS, exp_irq, "IRQ_STATUS with tracker sources");
    check(exp_irq[4] && exp_irq[8], "interrupts 4 and 8 expected");
    $display("TRK_DROPS %0d, TRK_OVERLAPS %0d", exp_trk_drops, exp_trk_overlaps);

    $display("clearing the counters as an event arrives");
    for (int i = 0; i < 10; i++) begin
      colliding_write(W_TRK_DROPS, $urandom, 5'b01000);
      read_expect(W_TRK_DROPS, 1, "TRK_DROPS is 1 after a colliding clear");
      colliding_write(W_TRK_OVERLAPS, $urandom, 5'b10000);
      read_expect(W_TRK_OVERLAPS, 1, "TRK_OVERLAPS is 1 after a colliding clear");
      colliding_write(W_IRQ_STATUS, 32'h110, 5'b01000);
      read_expect(W_IRQ_STATUS, exp_irq, "IRQ_STATUS after a colliding clear");
      check(exp_irq[8] && !exp_irq[4], "bit 8 stays set, bit 4 clears");
      write_reg(W_TRK_DROPS, 0);
      write_reg(W_TRK_OVERLAPS, 0);
      read_expect(W_TRK_DROPS, 0, "TRK_DROPS cleared");
      read_expect(W_TRK_OVERLAPS, 0, "TRK_OVERLAPS cleared");
      write_reg(W_IRQ_STATUS, '1);
    end

    // Preload the counters close to the top, so that the shared count function
    // is seen to hold at 2^32-1 in both register modules
    $display("counting into saturation");
    @(negedge clk);
    force dut.u_trk.drops_reg = 32'hFFFF_FFFD;
    force dut.u_trk.overlaps_reg = 32'hFFFF_FFFE;
    force dut.sat_count_reg = 32'hFFFF_FFFD;
    @(negedge clk);
    release dut.u_trk.drops_reg;
    release dut.u_trk.overlaps_reg;
    release dut.sat_count_reg;
    exp_trk_drops = 32'hFFFF_FFFD;
    exp_trk_overlaps = 32'hFFFF_FFFE;
    exp_sat = 32'hFFFF_FFFD;
    for (int i = 0; i < 4; i++) begin
      pulse_trk(1'b1, 1'b1, 1'b0);
      pulse_event(1'b0, 1'b1, 6'd0);
      read_expect(W_TRK_DROPS, exp_trk_drops, $sformatf("TRK_DROPS after %0d", i + 1));
      read_expect(W_TRK_OVERLAPS, exp_trk_overlaps, $sformatf("TRK_OVERLAPS after %0d", i + 1));
      read_expect(W_SAT_COUNT, exp_sat, $sformatf("SAT_COUNT after %0d", i + 1));
    end
    check_eq(exp_trk_drops, 32'hFFFF_FFFF, "TRK_DROPS model saturated");
    check_eq(exp_sat, 32'hFFFF_FFFF, "SAT_COUNT model saturated");
    write_reg(W_TRK_DROPS, 0);
    write_reg(W_TRK_OVERLAPS, 0);
    write_reg(W_SAT_COUNT, 0);
    read_expect(W_TRK_DROPS, 0, "TRK_DROPS cleared from saturation");
    read_expect(W_SAT_COUNT, 0, "SAT_COUNT cleared from saturation");
    check_outputs();
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regmap";
    void'($urandom(seed));
    $display("register block test %s, seed %0d", test_name, seed);
    map_init();
    model_reset();
    rst_n = 1'b0;
    flush = 1'b1;
    repeat (4) @(negedge clk);
    flush = 1'b0;
    rst_n = 1'b1;
    case (test_name)
      "regmap": test_regmap();
      "axi_random": test_axi_random();
      "job": test_job();
      "results": test_results();
      "record_full": test_record_full();
      "irq": test_irq();
      "reset": test_reset();
      "trk": test_trk();
      default: check(0, {"unknown test ", test_name});
    endcase
    settle(10);
    check(exp_b.size() == 0 && exp_rr.size() == 0, "no response outstanding");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else if (checks == 0) $display("TEST FAILED: nothing checked");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
