// Control and status registers
`include "xt_defs.vh"

module xt_csr (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  s_axil_awvalid,
    output wire                                  s_axil_awready,
    input  wire [                          11:0] s_axil_awaddr,
    input  wire [                           2:0] s_axil_awprot,
    input  wire                                  s_axil_wvalid,
    output wire                                  s_axil_wready,
    input  wire [                          31:0] s_axil_wdata,
    input  wire [                           3:0] s_axil_wstrb,
    output wire                                  s_axil_bvalid,
    input  wire                                  s_axil_bready,
    output wire [                           1:0] s_axil_bresp,
    input  wire                                  s_axil_arvalid,
    output wire                                  s_axil_arready,
    input  wire [                          11:0] s_axil_araddr,
    input  wire [                           2:0] s_axil_arprot,
    output wire                                  s_axil_rvalid,
    input  wire                                  s_axil_rready,
    output wire [                          31:0] s_axil_rdata,
    output wire [                           1:0] s_axil_rresp,
    output wire                                  m_axis_meas_tvalid,
    input  wire                                  m_axis_meas_tready,
    output wire [                 `XT_REC_W-1:0] m_axis_meas_tdata,
    output wire                                  m_axis_meas_tlast,
    output wire                                  irq,
    output wire [  `XT_LINKS*`XT_CODE_CFG_W-1:0] code_cfg_all,
    output wire [                           2:0] requant_shift,
    output wire                                  job_submit,
    output wire [                 `XT_JOB_W-1:0] job,
    output wire                                  job_abort,
    output wire [                `XT_LINK_W-1:0] job_abort_link,
    output wire                                  bank_err_clear,
    input  wire                                  job_answer,
    input  wire                                  job_accept,
    input  wire [              `XT_REASON_W-1:0] job_reason,
    input  wire [    `XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    input  wire                                  engine_busy,
    input  wire                                  res_valid,
    input  wire [                 `XT_RES_W-1:0] res,
    input  wire [                `XT_TIME_W-1:0] sample_time,
    input  wire                                  sat_event,
    input  wire                                  cap_drop,
    input  wire [                           5:0] mem_err_pulse,
    input  wire [    `XT_LINKS*`XT_TSTATE_W-1:0] trk_state,
    input  wire [`XT_LINKS*`XT_TRK_STATUS_W-1:0] trk_status,
    input  wire                                  trk_drop,
    input  wire                                  trk_overlap,
    input  wire                                  trk_lost,
    input  wire                                  s_trk_rec_valid,
    output wire                                  s_trk_rec_ready,
    input  wire [   `XT_REC_BEATS*`XT_REC_W-1:0] s_trk_rec_data,
    output wire [   `XT_LINKS*`XT_TRK_CFG_W-1:0] trk_cfg,
    output wire                                  trk_stop_valid,
    output wire [                `XT_LINK_W-1:0] trk_stop_link,
    output wire [                 `XT_LINKS-1:0] trk_tracked
);

  localparam WORD_W = 10;
  localparam DATA_W = 32;
  localparam LINKS = `XT_LINKS;
  localparam CODE_W = `XT_CODE_W;
  localparam DEG_W = `XT_DEG_W;
  localparam IRQ_W = `XT_IRQ_W;
  localparam REQUANT_W = 3;
  localparam PORTS = 6;
  localparam SHADOWS = 13;
  localparam RESULT_W = 10;
  localparam RES_REASON_W = 5;
  localparam EXCISE_W = 1 + `XT_EXC_SHIFT_W + `XT_EXC_COUNT_W;
  localparam SHADOW_SLOTS = 16;
  localparam REC_RECORDS = 8;

  // Register word addresses (byte offset / 4)
  localparam [WORD_W-1:0] ADDR_ID = 10'h000;
  localparam [WORD_W-1:0] ADDR_STATUS = 10'h001;
  localparam [WORD_W-1:0] ADDR_IRQ_STATUS = 10'h002;
  localparam [WORD_W-1:0] ADDR_IRQ_ENABLE = 10'h003;
  localparam [WORD_W-1:0] ADDR_REQUANT = 10'h004;
  localparam [WORD_W-1:0] ADDR_SAT_COUNT = 10'h005;
  localparam [WORD_W-1:0] ADDR_TIME_LO = 10'h006;
  localparam [WORD_W-1:0] ADDR_TIME_HI = 10'h007;
  localparam [WORD_W-1:0] ADDR_BANK_ERROR = 10'h008;
  localparam [WORD_W-1:0] ADDR_RECORD_DROPS = 10'h009;
  localparam [WORD_W-1:0] ADDR_CAPTURE_DROPS = 10'h00A;
  localparam [WORD_W-1:0] ADDR_JOB_CTRL = 10'h080;
  localparam [WORD_W-1:0] ADDR_JOB_CMD = 10'h08D;
  localparam [WORD_W-1:0] ADDR_JOB_RESULT = 10'h08E;
  localparam [WORD_W-1:0] ADDR_JOB_EXCISE = 10'h08F;
  localparam [4:0] CODE_PAGE = 5'h02;
  localparam [3:0] RES_PAGE = 4'h4;
  localparam [6:0] EXCISE_PAGE = 7'h28;

  // Shadow register indices
  localparam JOB_CTRL = 0;
  localparam JOB_STEP = 1;
  localparam JOB_WIN_START = 2;
  localparam JOB_WIN_SPAN = 3;
  localparam JOB_REF_TIME_LO = 4;
  localparam JOB_REF_TIME_HI = 5;
  localparam JOB_CENTER_FCW = 6;
  localparam JOB_STEP_FCW = 7;
  localparam JOB_BINS = 8;
  localparam JOB_EXCL = 9;
  localparam JOB_PEAK_THR = 10;
  localparam JOB_CONF_THR = 11;
  localparam JOB_BUDGET = 12;
  localparam JOB_EXCISE = 15;

  // Register values
  localparam [DATA_W-1:0] ID_VALUE = 32'h5854_0105;
  localparam [CODE_W-1:0] TAPS_RESET = 25'h001_0004;
  localparam [DEG_W-1:0] DEGREE_RESET = 5'd17;
  localparam [CODE_W-1:0] INIT_RESET = 25'h001_FFFF;
  localparam [CODE_W-1:0] LENGTH_RESET = 25'd131071;

  // Record fields
  localparam [7:0] REC_TYPE_ACQ = `XT_REC_ACQ;
  localparam REC_W = `XT_REC_W;
  localparam REC_BEATS = `XT_REC_BEATS;

  // Register access port
  wire                          reg_wr_en;
  wire    [         WORD_W-1:0] reg_wr_addr;
  wire    [         DATA_W-1:0] reg_wr_data;
  wire                          reg_wr_full;
  wire                          reg_wr_err;
  wire                          reg_rd_en;
  wire    [         WORD_W-1:0] reg_rd_addr;
  reg     [         DATA_W-1:0] reg_rd_data;
  wire                          reg_rd_err;
  wire                          wr;
  wire    [   `XT_REASON_W-1:0] job_result_reason;

  // Registers
  reg     [          IRQ_W-1:0] irq_status_reg;
  reg     [          IRQ_W-1:0] irq_status_next;
  reg     [          IRQ_W-1:0] irq_enable_reg;
  reg     [          IRQ_W-1:0] irq_enable_next;
  reg     [      REQUANT_W-1:0] requant_reg;
  reg     [      REQUANT_W-1:0] requant_next;
  reg     [         DATA_W-1:0] sat_count_reg;
  reg     [         DATA_W-1:0] sat_count_next;
  reg     [         DATA_W-1:0] rec_drops_reg;
  reg     [         DATA_W-1:0] rec_drops_next;
  reg     [         DATA_W-1:0] cap_drops_reg;
  reg     [         DATA_W-1:0] cap_drops_next;
  reg     [               15:0] time_hi_reg;
  reg     [               15:0] time_hi_next;
  reg     [          PORTS-1:1] bank_err_reg;
  reg     [          PORTS-1:1] bank_err_next;
  reg                           bank_clear_reg;
  reg                           bank_clear_next;

  reg     [         CODE_W-1:0] code_taps_reg     [       0:LINKS-1];
  reg     [          DEG_W-1:0] code_degree_reg   [       0:LINKS-1];
  reg     [         CODE_W-1:0] code_init_reg     [       0:LINKS-1];
  reg     [         CODE_W-1:0] code_length_reg   [       0:LINKS-1];
  reg     [         DATA_W-1:0] shadow_reg        [0:SHADOW_SLOTS-1];

  reg                           wait_reg;
  reg                           wait_next;
  reg                           submit_reg;
  reg                           submit_next;
  reg                           abort_reg;
  reg                           abort_next;
  reg     [     `XT_LINK_W-1:0] abort_link_reg;
  reg     [     `XT_LINK_W-1:0] abort_link_next;
  reg     [       RESULT_W-1:0] job_result_reg;
  reg     [       RESULT_W-1:0] job_result_next;

  reg     [   `XT_JSTATE_W-1:0] res_state_reg     [       0:LINKS-1];
  reg     [                2:0] res_ns_reg        [       0:LINKS-1];
  reg     [                7:0] res_segment_reg   [       0:LINKS-1];
  reg     [         CODE_W-1:0] res_chips_reg     [       0:LINKS-1];
  reg     [                7:0] res_frac_reg      [       0:LINKS-1];
  reg     [         DATA_W-1:0] res_fcw_reg       [       0:LINKS-1];
  reg     [                7:0] res_bin_reg       [       0:LINKS-1];
  reg     [     `XT_TIME_W-1:0] res_time_reg      [       0:LINKS-1];
  reg     [         DATA_W-1:0] res_cycles_reg    [       0:LINKS-1];
  reg     [   RES_REASON_W-1:0] res_reason_reg    [       0:LINKS-1];
  reg     [       EXCISE_W-1:0] res_excise_reg    [       0:LINKS-1];

  // Decoded writes
  wire                          wr_irq_status;
  wire                          wr_sat_count;
  wire                          wr_bank_error;
  wire                          wr_rec_drops;
  wire                          wr_cap_drops;
  wire                          wr_job_cmd;
  wire                          wr_code;
  wire                          wr_shadow;
  wire    [     `XT_LINK_W-1:0] wr_link;
  wire    [                3:0] wr_shadow_idx;

  // Events
  wire    [          IRQ_W-1:0] irq_set;
  wire                          answer;
  wire    [     `XT_LINK_W-1:0] res_link;
  wire    [   `XT_JSTATE_W-1:0] res_state;
  wire                          rec_ready;
  wire                          rec_drop;
  wire    [REC_BEATS*REC_W-1:0] rec_data;
  wire    [REC_BEATS*REC_W-1:0] acq_rec_data;
  wire                          rec_valid;
  wire                          trk_rd_hit;
  wire                          trk_wr_hit;
  wire    [         DATA_W-1:0] trk_rd_data;
  wire    [          LINKS-1:0] link_busy;

  // Read decode
  wire    [     `XT_LINK_W-1:0] rd_code_link;
  wire    [     `XT_LINK_W-1:0] rd_res_link;
  wire    [     `XT_LINK_W-1:0] rd_excise_link;
  wire    [   `XT_JSTATE_W-1:0] rd_live_state;
  reg     [   `XT_JSTATE_W-1:0] rd_res_state;

  integer                       n;
  genvar link;

  // Protection bits are not used
  wire [5:0] unused_prot = {s_axil_awprot, s_axil_arprot};
  wire unused_port_none = mem_err_pulse[0];
  wire unused_res_rsvd = ^res[`XT_RES_RSVD];

  xt_csr_axil #(
      .ADDR_W(12),
      .DATA_W(DATA_W)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .hold          (wait_reg),
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_full   (reg_wr_full),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_en     (reg_rd_en),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err)
  );

  // Decode the map
  assign reg_wr_err = !mapped(reg_wr_addr) && !trk_wr_hit;
  assign reg_rd_err = !mapped(reg_rd_addr) && !trk_rd_hit;

  // Tracking registers
  xt_csr_trk u_trk (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr           (wr),
      .wr_addr      (reg_wr_addr),
      .wr_data      (reg_wr_data),
      .rd_addr      (reg_rd_addr),
      .rd_data      (trk_rd_data),
      .rd_hit       (trk_rd_hit),
      .wr_hit       (trk_wr_hit),
      .link_state   (trk_state),
      .link_status  (trk_status),
      .drop_pulse   (trk_drop),
      .overlap_pulse(trk_overlap),
      .trk_cfg      (trk_cfg),
      .stop_valid   (trk_stop_valid),
      .stop_link    (trk_stop_link),
      .tracked      (trk_tracked)
  );

  // Writes with a partial strobe change nothing
  assign wr = reg_wr_en && reg_wr_full;
  assign wr_irq_status = wr && (reg_wr_addr == ADDR_IRQ_STATUS);
  assign wr_sat_count = wr && (reg_wr_addr == ADDR_SAT_COUNT);
  assign wr_bank_error = wr && (reg_wr_addr == ADDR_BANK_ERROR);
  assign wr_rec_drops = wr && (reg_wr_addr == ADDR_RECORD_DROPS);
  assign wr_cap_drops = wr && (reg_wr_addr == ADDR_CAPTURE_DROPS);
  assign wr_job_cmd = wr && (reg_wr_addr == ADDR_JOB_CMD);
  assign wr_code = wr && (reg_wr_addr[WORD_W-1:5] == CODE_PAGE);
  assign wr_shadow = wr && (reg_wr_addr[WORD_W-1:4] == ADDR_JOB_CTRL[WORD_W-1:4]) &&
      ((reg_wr_addr[3:0] < SHADOWS) || (reg_wr_addr[3:0] == JOB_EXCISE));
  assign wr_link = reg_wr_addr[4:2];
  assign wr_shadow_idx = reg_wr_addr[3:0];

  // Collect interrupt sources
  assign res_link = res[`XT_RES_LINK];
  assign res_state = res[`XT_RES_STATE];
  assign answer = job_answer && wait_reg;
  // Acquisition records go first, a measurement record waits for a free cycle
  assign rec_valid = res_valid || s_trk_rec_valid;
  assign rec_data = res_valid ? acq_rec_data : s_trk_rec_data;
  assign s_trk_rec_ready = !res_valid;
  assign rec_drop = rec_valid && !rec_ready;
  assign irq_set[`XT_IRQ_ACQ_DONE] = res_valid && (res_state == `XT_JSTATE_DETECTED);
  assign irq_set[`XT_IRQ_NOT_FOUND] = res_valid && (res_state == `XT_JSTATE_NOT_FOUND);
  assign irq_set[`XT_IRQ_ABORTED] = res_valid && (res_state == `XT_JSTATE_ABORTED);
  assign irq_set[`XT_IRQ_REJECTED] = (answer && !job_accept) ||
      (res_valid && (res_state == `XT_JSTATE_REJECTED));
  assign irq_set[`XT_IRQ_LOCK_LOST] = trk_lost;
  assign irq_set[`XT_IRQ_RECORD_DROP] = rec_drop;
  assign irq_set[`XT_IRQ_BANK_ERROR] = |mem_err_pulse[PORTS-1:1];
  assign irq_set[`XT_IRQ_CAPTURE_DROP] = cap_drop;
  assign irq_set[`XT_IRQ_TRK_DROP] = trk_drop;

  // Global registers
  always @(*) begin
    irq_status_next = irq_status_reg;
    irq_enable_next = irq_enable_reg;
    requant_next = requant_reg;
    time_hi_next = time_hi_reg;
    bank_err_next = bank_err_reg | mem_err_pulse[PORTS-1:1];
    bank_clear_next = 1'b0;

    // Clear pending bits, then set new ones so a colliding source wins
    if (wr_irq_status) irq_status_next = irq_status_reg & ~reg_wr_data[IRQ_W-1:0];
    irq_status_next = irq_status_next | irq_set;

    if (wr && (reg_wr_addr == ADDR_IRQ_ENABLE)) irq_enable_next = reg_wr_data[IRQ_W-1:0];
    if (wr && (reg_wr_addr == ADDR_REQUANT)) requant_next = reg_wr_data[REQUANT_W-1:0];

    // Latch the upper time bits on a read of TIME_LO
    if (reg_rd_en && (reg_rd_addr == ADDR_TIME_LO)) time_hi_next = sample_time[`XT_TIME_W-1:32];

    if (wr_bank_error) begin
      bank_err_next   = (bank_err_reg & ~reg_wr_data[PORTS-1:1]) | mem_err_pulse[PORTS-1:1];
      bank_clear_next = |reg_wr_data[PORTS-1:1];
    end

    sat_count_next = count_step(sat_count_reg, sat_event, wr_sat_count);
    rec_drops_next = count_step(rec_drops_reg, rec_drop, wr_rec_drops);
    cap_drops_next = count_step(cap_drops_reg, cap_drop, wr_cap_drops);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      requant_reg <= {REQUANT_W{1'b0}};
      sat_count_reg <= {DATA_W{1'b0}};
      rec_drops_reg <= {DATA_W{1'b0}};
      cap_drops_reg <= {DATA_W{1'b0}};
      time_hi_reg <= 16'd0;
      bank_err_reg <= {(PORTS - 1) {1'b0}};
      bank_clear_reg <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      requant_reg <= requant_next;
      sat_count_reg <= sat_count_next;
      rec_drops_reg <= rec_drops_next;
      cap_drops_reg <= cap_drops_next;
      time_hi_reg <= time_hi_next;
      bank_err_reg <= bank_err_next;
      bank_clear_reg <= bank_clear_next;
    end
  end

  // Code configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < LINKS; n = n + 1) begin
        code_taps_reg[n]   <= TAPS_RESET;
        code_degree_reg[n] <= DEGREE_RESET;
        code_init_reg[n]   <= INIT_RESET;
        code_length_reg[n] <= LENGTH_RESET;
      end
    end else if (wr_code) begin
      case (reg_wr_addr[1:0])
        2'd0: code_taps_reg[wr_link] <= reg_wr_data[CODE_W-1:0];
        2'd1: code_degree_reg[wr_link] <= reg_wr_data[DEG_W-1:0];
        2'd2: code_init_reg[wr_link] <= reg_wr_data[CODE_W-1:0];
        default: code_length_reg[wr_link] <= reg_wr_data[CODE_W-1:0];
      endcase
    end
  end

  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_code_cfg
      assign code_cfg_all[link*`XT_CODE_CFG_W+:`XT_CODE_CFG_W] = {
        code_length_reg[link], code_init_reg[link], code_degree_reg[link], code_taps_reg[link]
      };
    end
  endgenerate

  // Job shadow registers
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < SHADOW_SLOTS; n = n + 1) shadow_reg[n] <= {DATA_W{1'b0}};
    end else if (wr_shadow) begin
      shadow_reg[wr_shadow_idx] <= reg_wr_data & shadow_mask(wr_shadow_idx);
    end
  end

  // Job commands and the answer
  assign job_result_reason = job_accept ? `XT_REASON_NONE : job_reason;

  always @(*) begin
    wait_next = wait_reg;
    submit_next = 1'b0;
    abort_next = 1'b0;
    abort_link_next = abort_link_reg;
    job_result_next = job_result_reg;

    if (wr_job_cmd && reg_wr_data[0]) begin
      wait_next = 1'b1;
      submit_next = 1'b1;
      job_result_next = {RESULT_W{1'b0}};
    end
    if (wr_job_cmd && reg_wr_data[1]) begin
      abort_next = 1'b1;
      abort_link_next = reg_wr_data[6:4];
    end

    if (answer) begin
      wait_next = 1'b0;
      job_result_next = {
        job_result_reason[4], 1'b1, job_result_reason[3:0], 2'b00, !job_accept, job_accept
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= 1'b0;
      submit_reg <= 1'b0;
      abort_reg <= 1'b0;
      abort_link_reg <= {`XT_LINK_W{1'b0}};
      job_result_reg <= {RESULT_W{1'b0}};
    end else begin
      wait_reg <= wait_next;
      submit_reg <= submit_next;
      abort_reg <= abort_next;
      abort_link_reg <= abort_link_next;
      job_result_reg <= job_result_next;
    end
  end

  // Assemble the job bus
  assign job[`XT_JOB_LINK] = shadow_reg[JOB_CTRL][2:0];
  assign job[`XT_JOB_LOG2N] = shadow_reg[JOB_CTRL][7:4];
  assign job[`XT_JOB_F] = shadow_reg[JOB_CTRL][13:8];
  assign job[`XT_JOB_LOG2K] = shadow_reg[JOB_CTRL][17:16];
  assign job[`XT_JOB_NTH] = shadow_reg[JOB_CTRL][22:20];
  assign job[`XT_JOB_HANDOFF] = shadow_reg[JOB_CTRL][24];
  assign job[`XT_JOB_STEP] = shadow_reg[JOB_STEP][CODE_W-1:0];
  assign job[`XT_JOB_WIN_START] = shadow_reg[JOB_WIN_START][CODE_W-1:0];
  assign job[`XT_JOB_WIN_SPAN] = shadow_reg[JOB_WIN_SPAN][CODE_W-1:0];
  assign job[`XT_JOB_REF_TIME] = {shadow_reg[JOB_REF_TIME_HI][15:0], shadow_reg[JOB_REF_TIME_LO]};
  assign job[`XT_JOB_CENTER_FCW] = shadow_reg[JOB_CENTER_FCW];
  assign job[`XT_JOB_STEP_FCW] = shadow_reg[JOB_STEP_FCW];
  assign job[`XT_JOB_BINS] = shadow_reg[JOB_BINS][7:0];
  assign job[`XT_JOB_EXCL] = shadow_reg[JOB_EXCL][13:0];
  assign job[`XT_JOB_PEAK_THR] = shadow_reg[JOB_PEAK_THR][15:0];
  assign job[`XT_JOB_CONF_THR] = shadow_reg[JOB_CONF_THR];
  assign job[`XT_JOB_BUDGET] = shadow_reg[JOB_BUDGET];
  assign job[`XT_JOB_EXCISE] = shadow_reg[JOB_EXCISE][0];
  assign job[`XT_JOB_EXC_THR] = shadow_reg[JOB_EXCISE][15:8];
  assign job[`XT_JOB_LOG2P] = shadow_reg[JOB_CTRL][26:25];
  assign job[`XT_JOB_CDC] = shadow_reg[JOB_CTRL][27];

  // Leave the aiding ratio to the sequencer, which takes it at activation
  assign job[`XT_JOB_AID] = {`XT_AID_W{1'b0}};

  // Results of finished jobs
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < LINKS; n = n + 1) begin
        res_state_reg[n] <= `XT_JSTATE_IDLE;
        res_ns_reg[n] <= 3'd0;
        res_segment_reg[n] <= 8'd0;
        res_chips_reg[n] <= {CODE_W{1'b0}};
        res_frac_reg[n] <= 8'd0;
        res_fcw_reg[n] <= {DATA_W{1'b0}};
        res_bin_reg[n] <= 8'd0;
        res_time_reg[n] <= {`XT_TIME_W{1'b0}};
        res_cycles_reg[n] <= {DATA_W{1'b0}};
        res_reason_reg[n] <= {RES_REASON_W{1'b0}};
        res_excise_reg[n] <= {EXCISE_W{1'b0}};
      end
    end else if (res_valid) begin
      res_reason_reg[res_link] <= {res[`XT_RES_REASON_HI], res[`XT_RES_REASON]};
      res_excise_reg[res_link] <= {
        res[`XT_RES_EXC_ZEROED], res[`XT_RES_EXC_SHIFT], res[`XT_RES_EXC_ON]
      };
      res_state_reg[res_link] <= res_state;
      res_ns_reg[res_link] <= res[`XT_RES_NS];
      res_segment_reg[res_link] <= res[`XT_RES_SEGMENT];
      res_chips_reg[res_link] <= res[`XT_RES_CHIPS];
      res_frac_reg[res_link] <= res[`XT_RES_FRAC];
      res_fcw_reg[res_link] <= res[`XT_RES_FCW];
      res_bin_reg[res_link] <= res[`XT_RES_BIN];
      res_time_reg[res_link] <= res[`XT_RES_TIME];
      res_cycles_reg[res_link] <= res[`XT_RES_CYCLES];
    end
  end

  // Format the acquisition record, beat 0 in the low word
  assign acq_rec_data = {
    res[`XT_RES_CYCLES],
    res[`XT_RES_METRIC],
    res[`XT_RES_EXC_ON],
    res[`XT_RES_EXC_ZEROED],
    3'd0,
    res[`XT_RES_EXC_SHIFT],
    7'd0,
    res[`XT_RES_CHIPS],
    res[`XT_RES_FRAC],
    res[`XT_RES_FCW],
    res[`XT_RES_BIN],
    5'd0,
    res[`XT_RES_NS],
    res[`XT_RES_SEGMENT],
    8'd0,
    REC_TYPE_ACQ,
    res_link,
    2'd0,
    res_state,
    res[`XT_RES_TIME]
  };

  xt_csr_rec_fifo #(
      .RECORDS(REC_RECORDS),
      .BEATS  (REC_BEATS),
      .BEAT_W (REC_W)
  ) u_rec_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rec_valid  (rec_valid),
      .s_rec_ready  (rec_ready),
      .s_rec_data   (rec_data),
      .m_axis_tvalid(m_axis_meas_tvalid),
      .m_axis_tready(m_axis_meas_tready),
      .m_axis_tdata (m_axis_meas_tdata),
      .m_axis_tlast (m_axis_meas_tlast)
  );

  // Links with a queued or active job
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_busy
      assign link_busy[link] = queued_or_active(link_state[link*`XT_JSTATE_W+:`XT_JSTATE_W]);
    end
  endgenerate

  // Read multiplexer
  assign rd_code_link = reg_rd_addr[4:2];
  assign rd_res_link = reg_rd_addr[5:3];
  assign rd_excise_link = reg_rd_addr[2:0];
  assign rd_live_state = link_state[rd_res_link*`XT_JSTATE_W+:`XT_JSTATE_W];

  always @(*) begin
    rd_res_state = queued_or_active(rd_live_state) ? rd_live_state : res_state_reg[rd_res_link];
  end

  always @(*) begin
    reg_rd_data = {DATA_W{1'b0}};
    if (reg_rd_addr[WORD_W-1:5] == CODE_PAGE) begin
      case (reg_rd_addr[1:0])
        2'd0: reg_rd_data[CODE_W-1:0] = code_taps_reg[rd_code_link];
        2'd1: reg_rd_data[DEG_W-1:0] = code_degree_reg[rd_code_link];
        2'd2: reg_rd_data[CODE_W-1:0] = code_init_reg[rd_code_link];
        default: reg_rd_data[CODE_W-1:0] = code_length_reg[rd_code_link];
      endcase
    end else if (reg_rd_addr[WORD_W-1:6] == RES_PAGE) begin
      case (reg_rd_addr[2:0])
        3'd0: begin
          reg_rd_data[2:0]   = rd_res_state;
          reg_rd_data[10:8]  = res_ns_reg[rd_res_link];
          reg_rd_data[23:16] = res_segment_reg[rd_res_link];
          reg_rd_data[31:28] = res_reason_reg[rd_res_link][3:0];
          reg_rd_data[27] = res_reason_reg[rd_res_link][4];
        end
        3'd1: reg_rd_data[CODE_W-1:0] = res_chips_reg[rd_res_link];
        3'd2: reg_rd_data[7:0] = res_frac_reg[rd_res_link];
        3'd3: reg_rd_data = res_fcw_reg[rd_res_link];
        3'd4: reg_rd_data[7:0] = res_bin_reg[rd_res_link];
        3'd5: reg_rd_data = res_time_reg[rd_res_link][31:0];
        3'd6: reg_rd_data[15:0] = res_time_reg[rd_res_link][`XT_TIME_W-1:32];
        default: reg_rd_data = res_cycles_reg[rd_res_link];
      endcase
    end else if (reg_rd_addr[WORD_W-1:3] == EXCISE_PAGE) begin
      reg_rd_data[0] = res_excise_reg[rd_excise_link][0];
      reg_rd_data[12:8] = res_excise_reg[rd_excise_link][`XT_EXC_SHIFT_W:1];
      reg_rd_data[30:16] = res_excise_reg[rd_excise_link][EXCISE_W-1:`XT_EXC_SHIFT_W+1];
    end else if (trk_rd_hit) begin
      reg_rd_data = trk_rd_data;
    end else if ((reg_rd_addr[WORD_W-1:4] == ADDR_JOB_CTRL[WORD_W-1:4]) &&
                 ((reg_rd_addr[3:0] < SHADOWS) || (reg_rd_addr[3:0] == JOB_EXCISE))) begin
      reg_rd_data = shadow_reg[reg_rd_addr[3:0]];
    end else begin
      case (reg_rd_addr)
        ADDR_ID: reg_rd_data = ID_VALUE;
        ADDR_STATUS: reg_rd_data[LINKS:0] = {engine_busy, link_busy};
        ADDR_IRQ_STATUS: reg_rd_data[IRQ_W-1:0] = irq_status_reg;
        ADDR_IRQ_ENABLE: reg_rd_data[IRQ_W-1:0] = irq_enable_reg;
        ADDR_REQUANT: reg_rd_data[REQUANT_W-1:0] = requant_reg;
        ADDR_SAT_COUNT: reg_rd_data = sat_count_reg;
        ADDR_TIME_LO: reg_rd_data = sample_time[31:0];
        ADDR_TIME_HI: reg_rd_data[15:0] = time_hi_reg;
        ADDR_BANK_ERROR: reg_rd_data[PORTS-1:1] = bank_err_reg;
        ADDR_RECORD_DROPS: reg_rd_data = rec_drops_reg;
        ADDR_CAPTURE_DROPS: reg_rd_data = cap_drops_reg;
        ADDR_JOB_RESULT: reg_rd_data[RESULT_W-1:0] = job_result_reg;
        default: reg_rd_data = {DATA_W{1'b0}};
      endcase
    end
  end

  // Outputs to the sequencer, quiet in reset
  assign requant_shift = requant_reg;
  assign job_submit = submit_reg && rst_n;
  assign job_abort = abort_reg && rst_n;
  assign job_abort_link = abort_link_reg;
  assign bank_err_clear = bank_clear_reg && rst_n;
  assign irq = rst_n && |(irq_status_reg & irq_enable_reg);

  // Address map
  function mapped;
    input [WORD_W-1:0] addr;
    begin
      mapped = (addr <= ADDR_CAPTURE_DROPS) ||
          (addr[WORD_W-1:5] == CODE_PAGE) ||
          ((addr >= ADDR_JOB_CTRL) && (addr <= ADDR_JOB_EXCISE)) ||
          (addr[WORD_W-1:6] == RES_PAGE) ||
          (addr[WORD_W-1:3] == EXCISE_PAGE);
    end
  endfunction

  // Writable bits of each shadow register
  function [DATA_W-1:0] shadow_mask;
    input [3:0] idx;
    begin
      case (idx)
        JOB_CTRL: shadow_mask = 32'h0F73_3FF7;
        JOB_STEP, JOB_WIN_START, JOB_WIN_SPAN: shadow_mask = 32'h01FF_FFFF;
        JOB_REF_TIME_HI, JOB_PEAK_THR: shadow_mask = 32'h0000_FFFF;
        JOB_BINS: shadow_mask = 32'h0000_00FF;
        JOB_EXCL: shadow_mask = 32'h0000_3FFF;
        JOB_EXCISE: shadow_mask = 32'h0000_FF01;
        default: shadow_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  // Saturating event counter with clear on write
  `include "xt_sat_count.vh"

  function queued_or_active;
    input [`XT_JSTATE_W-1:0] state;
    begin
      queued_or_active = (state == `XT_JSTATE_QUEUED) || (state == `XT_JSTATE_ACTIVE);
    end
  endfunction

endmodule
