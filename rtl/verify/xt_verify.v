// Verifier
`include "xt_defs.vh"

module xt_verify (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire [     `XT_JOB_W-1:0] job,
    input  wire [`XT_CODE_CFG_W-1:0] code_cfg,
    input  wire                      s_pk_valid,
    input  wire [    `XT_DESC_W-1:0] s_pk_desc,
    input  wire [              13:0] s_pk_pos0,
    input  wire [              32:0] s_pk_val0,
    input  wire                      s_pk_pass0,
    input  wire [              13:0] s_pk_pos1,
    input  wire [              32:0] s_pk_val1,
    input  wire                      s_pk_pass1,
    input  wire [              47:0] s_pk_sum,
    input  wire [  `XT_FR_EXP_W-1:0] s_pk_exp,
    output wire                      m_cell_valid,
    output wire [              15:0] m_cell_step,
    output wire [               7:0] m_cell_bin,
    output wire                      m_cell_candidate,
    input  wire                      verify_grant,
    output wire                      m_vcmd_valid,
    input  wire                      m_vcmd_ready,
    output wire [              31:0] m_vcmd_fcw,
    output wire [   `XT_LOG2N_W-1:0] m_vcmd_log2n,
    output wire [   `XT_LOG2K_W-1:0] m_vcmd_log2k,
    output wire [   `XT_LOG2P_W-1:0] m_vcmd_log2p,
    input  wire                      s_vs_valid,
    input  wire                      s_vs_first,
    input  wire                      s_vs_last,
    input  wire [              31:0] s_vs_data0,
    input  wire [              31:0] s_vs_data1,
    input  wire [              15:0] s_vs_index,
    output wire                      m_jreq_valid,
    input  wire                      m_jreq_ready,
    output wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg,
    output wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input  wire                      s_jresp_valid,
    input  wire [    `XT_CODE_W-1:0] s_jresp_state,
    input  wire [    `XT_CODE_W-1:0] s_jresp_phase,
    output wire                      m_vdone_valid,
    output wire                      m_vdone_confirmed,
    output wire [    `XT_CODE_W-1:0] m_vdone_chips,
    output wire [               7:0] m_vdone_frac,
    output wire [               7:0] m_vdone_segment,
    output wire [               2:0] m_vdone_ns,
    output wire [               7:0] m_vdone_bin,
    output wire [              31:0] m_vdone_fcw,
    output wire [              31:0] m_vdone_metric
);

  localparam CORRS = 8;

  // Take a local copy of the code configuration
  // The sequencer's configuration register is read all over the die, so each
  // reader keeps its own copy, one cycle behind. The sequencer holds the
  // configuration from the job's start to its end, long before any request.
  reg [`XT_CODE_CFG_W-1:0] code_cfg_reg;

  always @(posedge clk) code_cfg_reg <= code_cfg;

  wire [3:0] log2n = job[`XT_JOB_LOG2N];
  wire [1:0] log2k = job[`XT_JOB_LOG2K];
  wire [47:0] unused_sum = s_pk_sum;
  wire unused_first = s_vs_first;

  // Decision to control
  wire cand_valid;
  wire [2:0] cand_ns;
  wire [`XT_CODE_W-1:0] cand_base;
  wire [31:0] cand_fcw;
  wire [7:0] cand_bin;
  wire [3:0] group_valid;
  wire [4*3-1:0] group_ns;
  wire [4*13-1:0] group_d;
  wire [4*8-1:0] group_jlo;
  wire [4*8-1:0] group_jhi;
  wire verify_done;

  // Control to correlators
  wire [CORRS-1:0] corr_load;
  wire [`XT_CODE_W-1:0] corr_state;
  wire [`XT_CODE_W-1:0] corr_phase;
  wire [1:0] corr_sub;
  wire corr_clear;
  wire [CORRS*32-1:0] corr_metric;

  // Register the stream and mark sub-block ends
  reg beat_valid_reg;
  reg beat_start_reg;
  reg beat_end_reg;
  reg beat_last_reg;
  reg [31:0] beat_data0_reg;
  reg [31:0] beat_data1_reg;
  wire [4:0] log2nk = {1'b0, log2n} + {3'd0, log2k};
  wire [15:0] nk_mask = (16'd1 << log2nk) - 16'd1;
  wire [15:0] index_low = s_vs_index & nk_mask;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
    end else begin
      beat_valid_reg <= s_vs_valid;
      beat_last_reg  <= s_vs_valid && s_vs_last;
    end
    beat_start_reg <= (index_low == 16'd0);
    beat_end_reg   <= (index_low == nk_mask - 16'd1);
    beat_data0_reg <= s_vs_data0;
    beat_data1_reg <= s_vs_data1;
  end

  xt_verify_decide u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job(job),
      .s_pk_valid(s_pk_valid),
      .s_pk_desc(s_pk_desc),
      .s_pk_pos0(s_pk_pos0),
      .s_pk_val0(s_pk_val0),
      .s_pk_pass0(s_pk_pass0),
      .s_pk_pos1(s_pk_pos1),
      .s_pk_val1(s_pk_val1),
      .s_pk_pass1(s_pk_pass1),
      .s_pk_exp(s_pk_exp),
      .verify_done(verify_done),
      .m_cell_valid(m_cell_valid),
      .m_cell_step(m_cell_step),
      .m_cell_bin(m_cell_bin),
      .m_cell_candidate(m_cell_candidate),
      .cand_valid(cand_valid),
      .cand_ns(cand_ns),
      .cand_base(cand_base),
      .cand_fcw(cand_fcw),
      .cand_bin(cand_bin),
      .group_valid(group_valid),
      .group_ns(group_ns),
      .group_d(group_d),
      .group_jlo(group_jlo),
      .group_jhi(group_jhi)
  );

  xt_verify_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job(job),
      .code_cfg(code_cfg_reg),
      .cand_valid(cand_valid),
      .cand_ns(cand_ns),
      .cand_base(cand_base),
      .cand_fcw(cand_fcw),
      .cand_bin(cand_bin),
      .group_valid(group_valid),
      .group_ns(group_ns),
      .group_d(group_d),
      .group_jlo(group_jlo),
      .group_jhi(group_jhi),
      .verify_grant(verify_grant),
      .m_vcmd_valid(m_vcmd_valid),
      .m_vcmd_ready(m_vcmd_ready),
      .m_vcmd_fcw(m_vcmd_fcw),
      .stream_last(beat_last_reg),
      .m_jreq_valid(m_jreq_valid),
      .m_jreq_ready(m_jreq_ready),
      .m_jreq_phase(m_jreq_phase),
      .s_jresp_valid(s_jresp_valid),
      .s_jresp_state(s_jresp_state),
      .s_jresp_phase(s_jresp_phase),
      .corr_load(corr_load),
      .corr_state(corr_state),
      .corr_phase(corr_phase),
      .corr_sub(corr_sub),
      .corr_clear(corr_clear),
      .corr_metric(corr_metric),
      .verify_done(verify_done),
      .m_vdone_valid(m_vdone_valid),
      .m_vdone_confirmed(m_vdone_confirmed),
      .m_vdone_chips(m_vdone_chips),
      .m_vdone_frac(m_vdone_frac),
      .m_vdone_segment(m_vdone_segment),
      .m_vdone_ns(m_vdone_ns),
      .m_vdone_bin(m_vdone_bin),
      .m_vdone_fcw(m_vdone_fcw),
      .m_vdone_metric(m_vdone_metric)
  );

  genvar c;
  generate
    for (c = 0; c < CORRS; c = c + 1) begin : g_corr
      xt_verify_corr u_corr (
          .clk(clk),
          .rst_n(rst_n),
          .cfg(code_cfg_reg),
          .log2k(log2k),
          .load(corr_load[c]),
          .load_state(corr_state),
          .load_phase(corr_phase),
          .load_sub(corr_sub),
          .clear(corr_clear),
          .beat_valid(beat_valid_reg),
          .beat_start(beat_start_reg),
          .beat_end(beat_end_reg),
          .beat_data0(beat_data0_reg),
          .beat_data1(beat_data1_reg),
          .metric(corr_metric[32*c+:32])
      );
    end
  endgenerate

  assign m_vcmd_log2n = log2n;
  assign m_vcmd_log2k = log2k;
  assign m_vcmd_log2p = job[`XT_JOB_LOG2P];
  assign m_jreq_cfg   = code_cfg_reg;

endmodule
