// Tracker
`include "xt_defs.vh"

module xt_trk #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = (LINKS > 4) ? `XT_LINK_W : (LINKS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,

    input wire                          s_smp_valid,
    input wire [`XT_SAMPLE_TDATA_W-1:0] s_smp_data,
    input wire [            LINK_W-1:0] s_smp_link,
    input wire                          s_smp_active,
    input wire                          s_smp_first,
    input wire                          s_smp_last,
    input wire [        `XT_TIME_W-1:0] s_smp_time,
    input wire [        `XT_TIME_W-1:0] sample_count,
    input wire                          time_strobe,

    input  wire                s_ho_valid,
    input  wire [`XT_HO_W-1:0] s_ho_cmd,
    output wire                ho_done,

    output wire                  mem_req,
    output wire [`XT_MEM_AW-1:0] mem_addr,
    input  wire [`XT_WORD_W-1:0] mem_rdata,

    output wire                      m_jreq_valid,
    input  wire                      m_jreq_ready,
    output wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg,
    output wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input  wire                      jresp_valid,
    input  wire [    `XT_CODE_W-1:0] jresp_state,

    input  wire [   LINKS*`XT_TRK_CFG_W-1:0] trk_cfg,
    input  wire                              stop_valid,
    input  wire [                LINK_W-1:0] stop_link,
    output wire [    LINKS*`XT_TSTATE_W-1:0] link_state,
    output wire [LINKS*`XT_TRK_STATUS_W-1:0] link_status,

    output wire         m_rec_valid,
    input  wire         m_rec_ready,
    output wire [255:0] m_rec_data,

    output wire drop_pulse,
    output wire overlap_pulse,
    output wire lost_pulse
);

  localparam TIME_W = `XT_TIME_W;
  localparam CODE_W = `XT_CODE_W;
  localparam CFG_W = `XT_CODE_CFG_W;
  localparam CTX_W = `XT_CTX_W;
  localparam RATE_W = `XT_TRK_RATE_W;
  localparam DUMP_W = `XT_DUMP_W;
  localparam UPD_W = `XT_UPD_W;
  localparam GEN_W = `XT_TRK_GEN_W;
  localparam TAG_W = 4;
  localparam LANE_LIVE = 0;
  localparam LANE_HANDOFF = 1;

  // Propagator tags: bit 3 marks the controls, the strobe keeps tags 0 to 7
  localparam [TAG_W-1:0] TAG_LIVE = 4'b1000;
  localparam [TAG_W-1:0] TAG_HANDOFF = 4'b1001;
  localparam [TAG_W-1:0] TAG_STROBE = 4'b0010;
  localparam [TAG_W-1:0] TAG_STROBE_MASK = 4'b0111;

  // Jump owners
  localparam OWNER_LIVE = 1'b0;
  localparam OWNER_HANDOFF = 1'b1;

  // ---------------------------------------------------------------------------
  // Sample FIFO

  wire                          fifo_valid;
  wire                          fifo_ready;
  wire [`XT_SAMPLE_TDATA_W-1:0] fifo_data;
  wire [            LINK_W-1:0] fifo_link;
  wire                          fifo_first;
  wire                          fifo_last;
  wire                          fifo_marker;
  wire [            TIME_W-1:0] fifo_time;

  xt_trk_fifo #(
      .LINK_W(LINK_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_smp_valid(s_smp_valid),
      .s_smp_data(s_smp_data),
      .s_smp_link(s_smp_link),
      .s_smp_active(s_smp_active),
      .s_smp_first(s_smp_first),
      .s_smp_last(s_smp_last),
      .s_smp_time(s_smp_time),
      .m_valid(fifo_valid),
      .m_ready(fifo_ready),
      .m_data(fifo_data),
      .m_link(fifo_link),
      .m_first(fifo_first),
      .m_last(fifo_last),
      .m_marker(fifo_marker),
      .m_time(fifo_time),
      .drop_pulse(drop_pulse)
  );

  // ---------------------------------------------------------------------------
  // Context store and loop processor

  wire [LINKS-1:0] pending;
  wire [LINK_W-1:0] loop_rd_link;
  wire [CTX_W-1:0] loop_rd_data;
  wire loop_wr_valid;
  wire [LINK_W-1:0] loop_wr_link;
  wire [CTX_W-1:0] loop_wr_data;
  wire loop_wr_taken;
  wire [LINKS*GEN_W-1:0] link_gen;
  wire ho_wr_valid;
  wire ho_wr_first;
  wire [LINK_W-1:0] ho_wr_link;
  wire [CTX_W-1:0] ho_wr_data;
  wire [LINK_W-1:0] shared_rd_link;
  wire [CTX_W-1:0] shared_rd_data;

  xt_trk_ctx #(
      .LINKS (LINKS),
      .LINK_W(LINK_W)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .ho_valid(ho_wr_valid),
      .ho_first(ho_wr_first),
      .ho_link(ho_wr_link),
      .ho_ctx(ho_wr_data),
      .stop_valid(stop_valid),
      .stop_link(stop_link),
      .wr_valid(loop_wr_valid),
      .wr_link(loop_wr_link),
      .wr_data(loop_wr_data),
      .wr_taken(loop_wr_taken),
      .rd_link_a(loop_rd_link),
      .rd_data_a(loop_rd_data),
      .rd_link_b(shared_rd_link),
      .rd_data_b(shared_rd_data),
      .link_state(link_state),
      .link_status(link_status),
      .link_gen(link_gen)
  );

  wire [1:0] dump_valid;
  wire [1:0] dump_ready;
  wire [2*DUMP_W-1:0] dump;
  wire ho_written;
  wire upd_valid;
  wire upd_lane;
  wire [UPD_W-1:0] upd;

  xt_trk_loop #(
      .LINKS (LINKS),
      .LINK_W(LINK_W)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .s_dump_valid(dump_valid),
      .s_dump_ready(dump_ready),
      .s_dump(dump),
      .ho_written(ho_written),
      .pending(pending),
      .ctx_rd_link(loop_rd_link),
      .ctx_rd_data(loop_rd_data),
      .ctx_wr_valid(loop_wr_valid),
      .ctx_wr_link(loop_wr_link),
      .ctx_wr_data(loop_wr_data),
      .ctx_wr_taken(loop_wr_taken),
      .trk_cfg(trk_cfg),
      .m_upd_valid(upd_valid),
      .m_upd_lane(upd_lane),
      .m_upd(upd),
      .lost_pulse(lost_pulse)
  );

  // ---------------------------------------------------------------------------
  // Live and handoff controls

  wire live_ctx_rd_valid;
  wire [LINK_W-1:0] live_ctx_rd_link;

  wire live_prop_valid;
  wire live_prop_ready;
  wire [CTX_W-1:0] live_prop_ctx;
  wire [TIME_W-1:0] live_prop_target;
  wire live_prop_resp;
  wire ho_prop_valid;
  wire ho_prop_ready;
  wire [CTX_W-1:0] ho_prop_ctx;
  wire [TIME_W-1:0] ho_prop_target;
  wire ho_prop_resp;

  wire live_jreq_valid;
  wire live_jreq_ready;
  wire [CFG_W-1:0] live_jreq_cfg;
  wire [CODE_W-1:0] live_jreq_phase;
  wire live_jresp;
  wire ho_jreq_valid;
  wire ho_jreq_ready;
  wire [CFG_W-1:0] ho_jreq_cfg;
  wire [CODE_W-1:0] ho_jreq_phase;
  wire ho_jresp;

  wire prop_m_valid;
  wire [CODE_W-1:0] prop_m_chip;
  wire [31:0] prop_m_frac;
  wire [31:0] prop_m_cphase;
  wire [TAG_W-1:0] prop_m_tag;

  // Lane load buses, live lane first
  wire [1:0] lane_load;
  wire [2*LINK_W-1:0] lane_load_link;
  wire [2*CODE_W-1:0] lane_load_chip;
  wire [2*32-1:0] lane_load_frac;
  wire [2*RATE_W-1:0] lane_load_rate;
  wire [2*32-1:0] lane_load_cphase;
  wire [2*32-1:0] lane_load_fcw;
  wire [2*TIME_W-1:0] lane_load_time;
  wire [2*4-1:0] lane_load_log2t;
  wire [2*CFG_W-1:0] lane_load_cfg;
  wire [2*`XT_LOG2K_W-1:0] lane_load_log2k;
  wire [2*CODE_W-1:0] lane_load_state;
  wire [2*GEN_W-1:0] lane_load_gen;
  wire [1:0] lane_idle;
  wire [1:0] lane_dump_free;
  wire [1:0] lane_close;
  wire [1:0] lane_valid;
  wire [1:0] lane_ready;
  wire [2*8-1:0] lane_i;
  wire [2*8-1:0] lane_q;
  wire [1:0] lane_last;

  // Pass the live control only the periods of each link
  wire [LINKS*`XT_TRK_PERIODS_W-1:0] trk_periods;
  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_periods
      assign trk_periods[link*`XT_TRK_PERIODS_W+:`XT_TRK_PERIODS_W] =
          trk_cfg[link*`XT_TRK_CFG_W+:`XT_TRK_PERIODS_W];
    end
  endgenerate

  xt_trk_live #(
      .LINKS (LINKS),
      .LINK_W(LINK_W)
  ) u_live (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fifo_valid),
      .s_ready(fifo_ready),
      .s_link(fifo_link),
      .s_first(fifo_first),
      .s_last(fifo_last),
      .s_marker(fifo_marker),
      .s_time(fifo_time),
      .trk_periods(trk_periods),
      .link_state(link_state),
      .pending(pending),
      .ctx_rd_valid(live_ctx_rd_valid),
      .ctx_rd_link(live_ctx_rd_link),
      .ctx_rd_data(shared_rd_data),
      .m_prop_valid(live_prop_valid),
      .m_prop_ready(live_prop_ready),
      .m_prop_ctx(live_prop_ctx),
      .m_prop_target(live_prop_target),
      .prop_resp_valid(live_prop_resp),
      .prop_resp_chip(prop_m_chip),
      .prop_resp_frac(prop_m_frac),
      .prop_resp_cphase(prop_m_cphase),
      .m_jreq_valid(live_jreq_valid),
      .m_jreq_ready(live_jreq_ready),
      .m_jreq_cfg(live_jreq_cfg),
      .m_jreq_phase(live_jreq_phase),
      .jresp_valid(live_jresp),
      .jresp_state(jresp_state),
      .lane_load(lane_load[LANE_LIVE]),
      .lane_load_link(lane_load_link[LANE_LIVE*LINK_W+:LINK_W]),
      .lane_load_chip(lane_load_chip[LANE_LIVE*CODE_W+:CODE_W]),
      .lane_load_frac(lane_load_frac[LANE_LIVE*32+:32]),
      .lane_load_rate(lane_load_rate[LANE_LIVE*RATE_W+:RATE_W]),
      .lane_load_cphase(lane_load_cphase[LANE_LIVE*32+:32]),
      .lane_load_fcw(lane_load_fcw[LANE_LIVE*32+:32]),
      .lane_load_time(lane_load_time[LANE_LIVE*TIME_W+:TIME_W]),
      .lane_load_log2t(lane_load_log2t[LANE_LIVE*4+:4]),
      .lane_load_cfg(lane_load_cfg[LANE_LIVE*CFG_W+:CFG_W]),
      .lane_load_log2k(lane_load_log2k[LANE_LIVE*`XT_LOG2K_W+:`XT_LOG2K_W]),
      .lane_load_state(lane_load_state[LANE_LIVE*CODE_W+:CODE_W]),
      .lane_load_gen(lane_load_gen[LANE_LIVE*GEN_W+:GEN_W]),
      .lane_idle(lane_idle[LANE_LIVE]),
      .lane_dump_free(lane_dump_free[LANE_LIVE]),
      .lane_close(lane_close[LANE_LIVE]),
      .m_smp_valid(lane_valid[LANE_LIVE]),
      .m_smp_ready(lane_ready[LANE_LIVE])
  );

  // Take the live lane's samples from the FIFO head, which the live control only qualifies
  assign lane_i[LANE_LIVE*8+:8] = fifo_data[7:0];
  assign lane_q[LANE_LIVE*8+:8] = fifo_data[15:8];
  assign lane_last[LANE_LIVE]   = fifo_last;

  xt_trk_handoff #(
      .LINKS (LINKS),
      .LINK_W(LINK_W)
  ) u_handoff (
      .clk(clk),
      .rst_n(rst_n),
      .s_ho_valid(s_ho_valid),
      .s_ho_cmd(s_ho_cmd),
      .ho_done(ho_done),
      .trk_cfg(trk_cfg),
      .link_gen(link_gen),
      .pending(pending),
      .ctx_wr_valid(ho_wr_valid),
      .ctx_wr_first(ho_wr_first),
      .ctx_wr_link(ho_wr_link),
      .ctx_wr_data(ho_wr_data),
      .m_prop_valid(ho_prop_valid),
      .m_prop_ready(ho_prop_ready),
      .m_prop_ctx(ho_prop_ctx),
      .m_prop_target(ho_prop_target),
      .prop_resp_valid(ho_prop_resp),
      .prop_resp_chip(prop_m_chip),
      .prop_resp_frac(prop_m_frac),
      .prop_resp_cphase(prop_m_cphase),
      .m_jreq_valid(ho_jreq_valid),
      .m_jreq_ready(ho_jreq_ready),
      .m_jreq_cfg(ho_jreq_cfg),
      .m_jreq_phase(ho_jreq_phase),
      .jresp_valid(ho_jresp),
      .jresp_state(jresp_state),
      .lane_load(lane_load[LANE_HANDOFF]),
      .lane_load_link(lane_load_link[LANE_HANDOFF*LINK_W+:LINK_W]),
      .lane_load_chip(lane_load_chip[LANE_HANDOFF*CODE_W+:CODE_W]),
      .lane_load_frac(lane_load_frac[LANE_HANDOFF*32+:32]),
      .lane_load_rate(lane_load_rate[LANE_HANDOFF*RATE_W+:RATE_W]),
      .lane_load_cphase(lane_load_cphase[LANE_HANDOFF*32+:32]),
      .lane_load_fcw(lane_load_fcw[LANE_HANDOFF*32+:32]),
      .lane_load_time(lane_load_time[LANE_HANDOFF*TIME_W+:TIME_W]),
      .lane_load_log2t(lane_load_log2t[LANE_HANDOFF*4+:4]),
      .lane_load_cfg(lane_load_cfg[LANE_HANDOFF*CFG_W+:CFG_W]),
      .lane_load_log2k(lane_load_log2k[LANE_HANDOFF*`XT_LOG2K_W+:`XT_LOG2K_W]),
      .lane_load_state(lane_load_state[LANE_HANDOFF*CODE_W+:CODE_W]),
      .lane_load_gen(lane_load_gen[LANE_HANDOFF*GEN_W+:GEN_W]),
      .lane_idle(lane_idle[LANE_HANDOFF]),
      .m_smp_valid(lane_valid[LANE_HANDOFF]),
      .m_smp_ready(lane_ready[LANE_HANDOFF]),
      .m_smp_i(lane_i[LANE_HANDOFF*8+:8]),
      .m_smp_q(lane_q[LANE_HANDOFF*8+:8]),
      .m_smp_last(lane_last[LANE_HANDOFF]),
      .mem_req(mem_req),
      .mem_addr(mem_addr),
      .mem_rdata(mem_rdata)
  );

  // The handoff lane ends its pass at the last sample alone, and only its
  // dumps are answered by a write pulse
  assign lane_close[LANE_HANDOFF] = 1'b0;
  wire [1:0] lane_written = {ho_written, 1'b0};
  wire unused_dump_free = lane_dump_free[LANE_HANDOFF];

  // ---------------------------------------------------------------------------
  // Correlator lanes

  // Forward a loop answer to the lane that runs the answer's link. The
  // controls hold the load link until the lane is idle again.
  wire [`XT_LINK_W-1:0] upd_link_field = upd[`XT_UPD_LINK];
  wire [LINK_W-1:0] upd_link = upd_link_field[LINK_W-1:0];
  wire [1:0] lane_upd_valid;
  assign lane_upd_valid[LANE_LIVE] = upd_valid && (upd_lane == LANE_LIVE) &&
      !lane_idle[LANE_LIVE] && (upd_link == lane_load_link[LANE_LIVE*LINK_W+:LINK_W]);
  assign lane_upd_valid[LANE_HANDOFF] = upd_valid && (upd_lane == LANE_HANDOFF) &&
      !lane_idle[LANE_HANDOFF] && (upd_link == lane_load_link[LANE_HANDOFF*LINK_W+:LINK_W]);

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      xt_trk_lane #(
          .LANE  (lane),
          .LINK_W(LINK_W)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .load(lane_load[lane]),
          .load_link(lane_load_link[lane*LINK_W+:LINK_W]),
          .load_chip(lane_load_chip[lane*CODE_W+:CODE_W]),
          .load_frac(lane_load_frac[lane*32+:32]),
          .load_rate(lane_load_rate[lane*RATE_W+:RATE_W]),
          .load_cphase(lane_load_cphase[lane*32+:32]),
          .load_fcw(lane_load_fcw[lane*32+:32]),
          .load_time(lane_load_time[lane*TIME_W+:TIME_W]),
          .load_log2t(lane_load_log2t[lane*4+:4]),
          .load_cfg(lane_load_cfg[lane*CFG_W+:CFG_W]),
          .load_log2k(lane_load_log2k[lane*`XT_LOG2K_W+:`XT_LOG2K_W]),
          .load_state(lane_load_state[lane*CODE_W+:CODE_W]),
          .load_gen(lane_load_gen[lane*GEN_W+:GEN_W]),
          .idle(lane_idle[lane]),
          .dump_free(lane_dump_free[lane]),
          .s_valid(lane_valid[lane]),
          .s_ready(lane_ready[lane]),
          .s_i(lane_i[lane*8+:8]),
          .s_q(lane_q[lane*8+:8]),
          .s_last(lane_last[lane]),
          .close(lane_close[lane]),
          .upd_valid(lane_upd_valid[lane]),
          .upd_rate(upd[`XT_UPD_RATE]),
          .upd_fcw(upd[`XT_UPD_FCW]),
          .upd_log2t(upd[`XT_UPD_LOG2T]),
          .upd_step(upd[`XT_UPD_STEP]),
          .m_dump_valid(dump_valid[lane]),
          .m_dump_ready(dump_ready[lane]),
          .m_dump(dump[lane*DUMP_W+:DUMP_W]),
          .dump_written(lane_written[lane])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Jump arbiter, live first, one request outstanding

  reg jreq_valid_reg;
  reg jump_busy_reg;
  reg jump_owner_reg;
  reg [CFG_W-1:0] jreq_cfg_reg;
  reg [CODE_W-1:0] jreq_phase_reg;

  assign live_jreq_ready = !jump_busy_reg && live_jreq_valid;
  assign ho_jreq_ready   = !jump_busy_reg && !live_jreq_valid && ho_jreq_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      jreq_valid_reg <= 1'b0;
      jump_busy_reg  <= 1'b0;
      jump_owner_reg <= OWNER_LIVE;
    end else begin
      if (live_jreq_ready || ho_jreq_ready) begin
        jreq_valid_reg <= 1'b1;
        jump_busy_reg  <= 1'b1;
        jump_owner_reg <= ho_jreq_ready ? OWNER_HANDOFF : OWNER_LIVE;
      end else begin
        if (m_jreq_ready) jreq_valid_reg <= 1'b0;
        if (jresp_valid) jump_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (live_jreq_ready) begin
      jreq_cfg_reg   <= live_jreq_cfg;
      jreq_phase_reg <= live_jreq_phase;
    end else if (ho_jreq_ready) begin
      jreq_cfg_reg   <= ho_jreq_cfg;
      jreq_phase_reg <= ho_jreq_phase;
    end
  end

  assign m_jreq_valid = jreq_valid_reg;
  assign m_jreq_cfg   = jreq_cfg_reg;
  assign m_jreq_phase = jreq_phase_reg;
  assign live_jresp   = jresp_valid && jump_busy_reg && (jump_owner_reg == OWNER_LIVE);
  assign ho_jresp     = jresp_valid && jump_busy_reg && (jump_owner_reg == OWNER_HANDOFF);

  // ---------------------------------------------------------------------------
  // Propagator arbiter: live, then handoff, then strobe

  wire strobe_prop_valid;
  wire strobe_prop_ready;
  wire [CODE_W-1:0] strobe_prop_chip;
  wire [31:0] strobe_prop_frac;
  wire [RATE_W-1:0] strobe_prop_rate;
  wire [31:0] strobe_prop_cphase;
  wire [31:0] strobe_prop_fcw;
  wire [TIME_W-1:0] strobe_prop_time;
  wire [CODE_W-1:0] strobe_prop_length;
  wire [TIME_W-1:0] strobe_prop_target;
  wire [TAG_W-1:0] strobe_prop_tag;

  reg prop_valid_reg;
  reg [CODE_W-1:0] prop_chip_reg;
  reg [31:0] prop_frac_reg;
  reg [RATE_W-1:0] prop_rate_reg;
  reg [31:0] prop_cphase_reg;
  reg [31:0] prop_fcw_reg;
  reg [TIME_W-1:0] prop_time_reg;
  reg [CODE_W-1:0] prop_length_reg;
  reg [TIME_W-1:0] prop_target_reg;
  reg [TAG_W-1:0] prop_tag_reg;
  wire prop_s_ready;

  wire prop_free = !prop_valid_reg || prop_s_ready;
  assign live_prop_ready = prop_free && live_prop_valid;
  assign ho_prop_ready = prop_free && !live_prop_valid && ho_prop_valid;
  assign strobe_prop_ready = prop_free && !live_prop_valid && !ho_prop_valid && strobe_prop_valid;

  // Pick the context of the granted control
  wire [CTX_W-1:0] control_ctx = live_prop_valid ? live_prop_ctx : ho_prop_ctx;
  wire [TIME_W-1:0] control_target = live_prop_valid ? live_prop_target : ho_prop_target;
  wire [CFG_W-1:0] control_cfg = control_ctx[`XT_CTX_CFG];
  wire unused_control = ^{control_ctx, control_cfg};

  always @(posedge clk) begin
    if (!rst_n) prop_valid_reg <= 1'b0;
    else if (prop_free) prop_valid_reg <= live_prop_valid || ho_prop_valid || strobe_prop_valid;
  end

  always @(posedge clk) begin
    if (live_prop_ready || ho_prop_ready) begin
      prop_chip_reg   <= control_ctx[`XT_CTX_CHIP];
      prop_frac_reg   <= control_ctx[`XT_CTX_FRAC];
      prop_rate_reg   <= control_ctx[`XT_CTX_RATE0];
      prop_cphase_reg <= control_ctx[`XT_CTX_CPHASE];
      prop_fcw_reg    <= control_ctx[`XT_CTX_PLL_INT];
      prop_time_reg   <= control_ctx[`XT_CTX_TIME];
      prop_length_reg <= control_cfg[`XT_CODE_LENGTH];
      prop_target_reg <= control_target;
      prop_tag_reg    <= live_prop_valid ? TAG_LIVE : TAG_HANDOFF;
    end else if (strobe_prop_ready) begin
      prop_chip_reg   <= strobe_prop_chip;
      prop_frac_reg   <= strobe_prop_frac;
      prop_rate_reg   <= strobe_prop_rate;
      prop_cphase_reg <= strobe_prop_cphase;
      prop_fcw_reg    <= strobe_prop_fcw;
      prop_time_reg   <= strobe_prop_time;
      prop_length_reg <= strobe_prop_length;
      prop_target_reg <= strobe_prop_target;
      prop_tag_reg    <= strobe_prop_tag & TAG_STROBE_MASK;
    end
  end

  xt_trk_prop u_prop (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(prop_valid_reg),
      .s_ready(prop_s_ready),
      .s_chip(prop_chip_reg),
      .s_frac(prop_frac_reg),
      .s_rate(prop_rate_reg),
      .s_cphase(prop_cphase_reg),
      .s_fcw(prop_fcw_reg),
      .s_time(prop_time_reg),
      .s_length(prop_length_reg),
      .s_target(prop_target_reg),
      .s_tag(prop_tag_reg),
      .m_valid(prop_m_valid),
      .m_chip(prop_m_chip),
      .m_frac(prop_m_frac),
      .m_cphase(prop_m_cphase),
      .m_tag(prop_m_tag)
  );

  // Return each answer to the owner of its tag
  assign live_prop_resp = prop_m_valid && (prop_m_tag == TAG_LIVE);
  assign ho_prop_resp   = prop_m_valid && (prop_m_tag == TAG_HANDOFF);
  wire strobe_prop_resp = prop_m_valid && !prop_m_tag[TAG_W-1];

  // ---------------------------------------------------------------------------
  // Strobe measurement, sharing context port b behind the live control

  wire strobe_ctx_req;
  wire strobe_ctx_gnt = strobe_ctx_req && !live_ctx_rd_valid;
  wire [LINK_W-1:0] strobe_ctx_link;

  assign shared_rd_link = live_ctx_rd_valid ? live_ctx_rd_link : strobe_ctx_link;

  xt_trk_strobe #(
      .TAG   (TAG_STROBE),
      .LINKS (LINKS),
      .LINK_W(LINK_W)
  ) u_strobe (
      .clk(clk),
      .rst_n(rst_n),
      .time_strobe(time_strobe),
      .sample_count(sample_count),
      .link_state(link_state),
      .ctx_req(strobe_ctx_req),
      .ctx_gnt(strobe_ctx_gnt),
      .ctx_rd_link(strobe_ctx_link),
      .ctx_rd_data(shared_rd_data),
      .prop_req_valid(strobe_prop_valid),
      .prop_req_ready(strobe_prop_ready),
      .prop_req_chip(strobe_prop_chip),
      .prop_req_frac(strobe_prop_frac),
      .prop_req_rate(strobe_prop_rate),
      .prop_req_cphase(strobe_prop_cphase),
      .prop_req_fcw(strobe_prop_fcw),
      .prop_req_time(strobe_prop_time),
      .prop_req_length(strobe_prop_length),
      .prop_req_target(strobe_prop_target),
      .prop_req_tag(strobe_prop_tag),
      .prop_resp_valid(strobe_prop_resp),
      .prop_resp_chip(prop_m_chip),
      .prop_resp_frac(prop_m_frac),
      .prop_resp_cphase(prop_m_cphase),
      .prop_resp_tag(prop_m_tag),
      .m_rec_valid(m_rec_valid),
      .m_rec_ready(m_rec_ready),
      .m_rec_data(m_rec_data),
      .overlap_pulse(overlap_pulse)
  );

endmodule
