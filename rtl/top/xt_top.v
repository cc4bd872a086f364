// xt acquisition subsystem top level
`include "xt_defs.vh"

module xt_top (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          s_axis_sample_tvalid,
    output wire                          s_axis_sample_tready,
    input  wire [`XT_SAMPLE_TDATA_W-1:0] s_axis_sample_tdata,
    input  wire [`XT_SAMPLE_TUSER_W-1:0] s_axis_sample_tuser,
    input  wire                          s_axis_sample_tlast,
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire [                  11:0] s_axil_awaddr,
    input  wire [                   2:0] s_axil_awprot,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    input  wire [                  31:0] s_axil_wdata,
    input  wire [                   3:0] s_axil_wstrb,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    output wire [                   1:0] s_axil_bresp,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    input  wire [                  11:0] s_axil_araddr,
    input  wire [                   2:0] s_axil_arprot,
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,
    output wire [                  31:0] s_axil_rdata,
    output wire [                   1:0] s_axil_rresp,
    output wire                          m_axis_meas_tvalid,
    input  wire                          m_axis_meas_tready,
    output wire [         `XT_REC_W-1:0] m_axis_meas_tdata,
    output wire                          m_axis_meas_tlast,
    input  wire                          time_strobe,
    output wire                          irq
);

  localparam CH = `XT_MEM_CHANNELS;
  localparam AW = `XT_MEM_AW;
  localparam DW = `XT_WORD_W;

  // Memory channels
  wire [                             CH-1:0] ch_req;
  wire [                             CH-1:0] ch_we;
  wire [                          CH*AW-1:0] ch_addr;
  wire [                          CH*DW-1:0] ch_wdata;
  wire [                          CH*DW-1:0] ch_rdata;
  wire [           `XT_BANKS*`XT_PORT_W-1:0] bank_owner;
  wire [                                5:0] mem_err_pulse;

  // Registers to sequencer
  wire [       `XT_LINKS*`XT_CODE_CFG_W-1:0] code_cfg_all;
  wire [                                2:0] requant_shift;
  wire                                       job_submit;
  wire [                      `XT_JOB_W-1:0] job;
  wire                                       job_abort;
  wire [                     `XT_LINK_W-1:0] job_abort_link;
  wire                                       bank_err_clear;
  wire                                       job_answer;
  wire                                       job_accept;
  wire [                   `XT_REASON_W-1:0] job_reason;
  wire [         `XT_LINKS*`XT_JSTATE_W-1:0] link_state;
  wire                                       engine_busy;
  wire                                       res_valid;
  wire [                      `XT_RES_W-1:0] res;

  // Capture
  wire                                       cap_arm;
  wire [                     `XT_LINK_W-1:0] cap_link;
  wire [                    `XT_LOG2N_W-1:0] cap_log2n;
  wire [                    `XT_LOG2K_W-1:0] cap_log2k;
  wire [                    `XT_LOG2P_W-1:0] cap_log2p;
  wire                                       cap_abort;
  wire                                       cap_start;
  wire [                     `XT_TIME_W-1:0] cap_time;
  wire                                       cap_half;
  wire                                       cap_done;
  wire                                       cap_drop;
  wire                                       slot_start;
  wire [                     `XT_LINK_W-1:0] slot_link;
  wire [                     `XT_TIME_W-1:0] sample_time;
  wire                                       sat_event;

  // Tracker sample stream
  wire                                       trk_valid;
  wire [             `XT_SAMPLE_TDATA_W-1:0] trk_sample;
  wire [                     `XT_LINK_W-1:0] trk_link;
  wire                                       trk_active;
  wire                                       trk_first;
  wire                                       trk_last;
  wire [                     `XT_TIME_W-1:0] trk_time;

  // Tracker control and status
  wire [        `XT_LINKS*`XT_TRK_CFG_W-1:0] trk_cfg;
  wire [         `XT_LINKS*`XT_TSTATE_W-1:0] trk_state;
  wire [     `XT_LINKS*`XT_TRK_STATUS_W-1:0] trk_status;
  wire [                      `XT_LINKS-1:0] trk_tracked;
  wire                                       trk_stop_valid;
  wire [                     `XT_LINK_W-1:0] trk_stop_link;
  wire                                       trk_drop;
  wire                                       trk_overlap;
  wire                                       trk_lost;
  wire                                       trk_rec_valid;
  wire                                       trk_rec_ready;
  wire [        `XT_REC_BEATS*`XT_REC_W-1:0] trk_rec_data;
  wire                                       ho_valid;
  wire [                       `XT_HO_W-1:0] ho_cmd;
  wire                                       ho_done;

  // Active job
  wire [                      `XT_JOB_W-1:0] job_active;
  wire [                 `XT_CODE_CFG_W-1:0] code_cfg_active;
  wire [                    `XT_LOG2P_W-1:0] cfg_log2p;

  // Frame sources: wipe 0, fold 1, product 2
  wire [                                2:0] prep_valid;
  wire [                                2:0] prep_ready;
  wire [                   3*`XT_DESC_W-1:0] prep_desc;
  wire [                                2:0] prep_done;
  wire [                                2:0] go;
  wire [                                2:0] flush;

  wire [                                2:0] fr_valid;
  wire [                                2:0] fr_first;
  wire [                                2:0] fr_last;
  wire [                3*`XT_FR_DATA_W-1:0] fr_data0;
  wire [                3*`XT_FR_DATA_W-1:0] fr_data1;
  wire [                   3*`XT_DESC_W-1:0] fr_desc;
  wire [                 3*`XT_FR_EXP_W-1:0] fr_exp;

  // Engine input and output
  wire                                       eng_in_valid;
  wire                                       eng_in_first;
  wire                                       eng_in_last;
  wire [                  `XT_FR_DATA_W-1:0] eng_in_data0;
  wire [                  `XT_FR_DATA_W-1:0] eng_in_data1;
  wire [                     `XT_DESC_W-1:0] eng_in_desc;
  wire [                   `XT_FR_EXP_W-1:0] eng_in_exp;

  wire                                       eng_valid;
  wire                                       eng_first;
  wire                                       eng_last;
  wire [                  `XT_FR_DATA_W-1:0] eng_data0;
  wire [                  `XT_FR_DATA_W-1:0] eng_data1;
  wire [                 `XT_FR_INDEX_W-1:0] eng_index;
  wire [                     `XT_DESC_W-1:0] eng_desc;
  wire [                   `XT_FR_EXP_W-1:0] eng_exp;
  wire [                  `XT_FR_COMP_W-1:0] eng_max;

  // Frame written
  wire                                       wr_done_valid;
  wire [                     `XT_DESC_W-1:0] wr_done_desc;

  // Jump engine clients: tracker 0, verifier 1, fold 2
  wire [               `XT_JUMP_CLIENTS-1:0] jreq_valid;
  wire [               `XT_JUMP_CLIENTS-1:0] jreq_ready;
  wire [`XT_JUMP_CLIENTS*`XT_CODE_CFG_W-1:0] jreq_cfg;
  wire [    `XT_JUMP_CLIENTS*`XT_CODE_W-1:0] jreq_phase;
  wire [               `XT_JUMP_CLIENTS-1:0] jresp_valid;
  wire [                     `XT_CODE_W-1:0] jresp_state;
  wire [                     `XT_CODE_W-1:0] jresp_phase;

  // Peak results
  wire                                       pk_valid;
  wire [                     `XT_DESC_W-1:0] pk_desc;
  wire [                               13:0] pk_pos0;
  wire [                               32:0] pk_val0;
  wire                                       pk_pass0;
  wire [                               13:0] pk_pos1;
  wire [                               32:0] pk_val1;
  wire                                       pk_pass1;
  wire [                               47:0] pk_sum;
  wire [                   `XT_FR_EXP_W-1:0] pk_exp;

  // Verifier
  wire                                       verify_abort;
  wire                                       verify_clear;
  wire [                     `XT_CODE_W-1:0] vdone_chips;
  wire [                                7:0] vdone_frac;
  wire [                                7:0] vdone_segment;
  wire [                                2:0] vdone_ns;
  wire [                                7:0] vdone_bin;
  wire [                               31:0] vdone_fcw;
  wire [                               31:0] vdone_metric;
  wire                                       cell_valid;
  wire [                               15:0] cell_step;
  wire [                                7:0] cell_bin;
  wire                                       cell_candidate;
  wire                                       verify_grant;
  wire                                       vdone_valid;
  wire                                       vdone_confirmed;

  // Wipe verify port
  wire                                       vcmd_valid;
  wire                                       vcmd_ready;
  wire [                               31:0] vcmd_fcw;
  wire [                    `XT_LOG2N_W-1:0] vcmd_log2n;
  wire [                    `XT_LOG2K_W-1:0] vcmd_log2k;
  wire [                    `XT_LOG2P_W-1:0] vcmd_log2p;
  wire                                       vs_valid;
  wire                                       vs_first;
  wire                                       vs_last;
  wire [                  `XT_FR_DATA_W-1:0] vs_data0;
  wire [                  `XT_FR_DATA_W-1:0] vs_data1;
  wire [                               15:0] vs_index;
  wire                                       wipe_flush;

  // Excision unit
  localparam EXC_CH = 5;
  wire                       exc_valid;
  wire                       exc_ready;
  wire [                1:0] exc_pass;
  wire [`XT_EXC_FRAME_W-1:0] exc_frame;
  wire [                1:0] exc_phase;
  wire [    `XT_LANE_AW-1:0] exc_base0;
  wire [     `XT_DESC_W-1:0] exc_desc;
  wire [                3:0] exc_done;
  wire                       exc_flush;
  wire [`XT_EXC_SHIFT_W-1:0] exc_shift;
  wire [`XT_EXC_COUNT_W-1:0] exc_zeroed;
  wire                       exc_fr_valid;
  wire                       exc_fr_first;
  wire                       exc_fr_last;
  wire [  `XT_FR_DATA_W-1:0] exc_fr_data0;
  wire [  `XT_FR_DATA_W-1:0] exc_fr_data1;
  wire [     `XT_DESC_W-1:0] exc_fr_desc;
  wire [   `XT_FR_EXP_W-1:0] exc_fr_exp;
  wire [         EXC_CH-1:0] exc_mem_req;
  wire [      EXC_CH*AW-1:0] exc_mem_addr;
  wire                       exc_cap_req;
  wire                       exc_cap_we;
  wire [             AW-1:0] exc_cap_addr;
  wire [             DW-1:0] exc_cap_wdata;

  // Wipe output before the excision split
  wire                       wipe_fr_valid;
  wire                       wipe_fr_first;
  wire                       wipe_fr_last;
  wire [  `XT_FR_DATA_W-1:0] wipe_fr_data0;
  wire [  `XT_FR_DATA_W-1:0] wipe_fr_data1;
  wire [     `XT_DESC_W-1:0] wipe_fr_desc;
  wire [   `XT_FR_EXP_W-1:0] wipe_fr_exp;

  // Ingress and product channels before the excision unit joins them
  wire                       ingress_req;
  wire                       ingress_we;
  wire [             AW-1:0] ingress_addr;
  wire [             DW-1:0] ingress_wdata;
  wire [                9:0] xmul_mem_req;
  wire [          10*AW-1:0] xmul_mem_addr;

  // The tracker reads only
  assign ch_we[`XT_CH_TRACKER] = 1'b0;
  assign ch_wdata[`XT_CH_TRACKER*DW+:DW] = {DW{1'b0}};

  // Read-only channels write nothing
  assign ch_we[`XT_CH_WIPE1:`XT_CH_WIPE0] = 2'b00;
  assign ch_wdata[`XT_CH_WIPE0*DW+:2*DW] = {2 * DW{1'b0}};
  assign ch_we[`XT_CH_PRODUCT0+:10] = 10'd0;
  assign ch_wdata[`XT_CH_PRODUCT0*DW+:10*DW] = {10 * DW{1'b0}};

  xt_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata(s_axis_sample_tdata),
      .s_axis_sample_tuser(s_axis_sample_tuser),
      .s_axis_sample_tlast(s_axis_sample_tlast),
      .requant_shift(requant_shift),
      .cap_arm(cap_arm),
      .cap_link(cap_link),
      .cap_log2n(cap_log2n),
      .cap_log2k(cap_log2k),
      .cap_log2p(cap_log2p),
      .cap_abort(cap_abort),
      .cap_start(cap_start),
      .cap_time(cap_time),
      .cap_half(cap_half),
      .cap_done(cap_done),
      .cap_drop(cap_drop),
      .slot_start(slot_start),
      .slot_link(slot_link),
      .sample_time(sample_time),
      .sat_event(sat_event),
      .m_trk_valid(trk_valid),
      .m_trk_sample(trk_sample),
      .m_trk_link(trk_link),
      .m_trk_active(trk_active),
      .m_trk_first(trk_first),
      .m_trk_last(trk_last),
      .m_trk_time(trk_time),
      .m_mem_req(ingress_req),
      .m_mem_we(ingress_we),
      .m_mem_addr(ingress_addr),
      .m_mem_wdata(ingress_wdata)
  );

  // The pack pass writes the cleaned capture while the ingress is idle, each zero when idle
  assign ch_req[`XT_CH_INGRESS] = ingress_req | exc_cap_req;
  assign ch_we[`XT_CH_INGRESS] = ingress_we | exc_cap_we;
  assign ch_addr[`XT_CH_INGRESS*AW+:AW] = ingress_addr | exc_cap_addr;
  assign ch_wdata[`XT_CH_INGRESS*DW+:DW] = ingress_wdata | exc_cap_wdata;

  xt_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .ch_req(ch_req),
      .ch_we(ch_we),
      .ch_addr(ch_addr),
      .ch_wdata(ch_wdata),
      .ch_rdata(ch_rdata),
      .bank_owner(bank_owner),
      .err_pulse(mem_err_pulse)
  );

  xt_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axis_meas_tvalid(m_axis_meas_tvalid),
      .m_axis_meas_tready(m_axis_meas_tready),
      .m_axis_meas_tdata(m_axis_meas_tdata),
      .m_axis_meas_tlast(m_axis_meas_tlast),
      .irq(irq),
      .code_cfg_all(code_cfg_all),
      .requant_shift(requant_shift),
      .job_submit(job_submit),
      .job(job),
      .job_abort(job_abort),
      .job_abort_link(job_abort_link),
      .bank_err_clear(bank_err_clear),
      .job_answer(job_answer),
      .job_accept(job_accept),
      .job_reason(job_reason),
      .link_state(link_state),
      .engine_busy(engine_busy),
      .res_valid(res_valid),
      .res(res),
      .sample_time(sample_time),
      .sat_event(sat_event),
      .cap_drop(cap_drop),
      .mem_err_pulse(mem_err_pulse),
      .trk_state(trk_state),
      .trk_status(trk_status),
      .trk_drop(trk_drop),
      .trk_overlap(trk_overlap),
      .trk_lost(trk_lost),
      .s_trk_rec_valid(trk_rec_valid),
      .s_trk_rec_ready(trk_rec_ready),
      .s_trk_rec_data(trk_rec_data),
      .trk_cfg(trk_cfg),
      .trk_stop_valid(trk_stop_valid),
      .trk_stop_link(trk_stop_link),
      .trk_tracked(trk_tracked)
  );

  xt_trk u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .s_smp_valid(trk_valid),
      .s_smp_data(trk_sample),
      .s_smp_link(trk_link),
      .s_smp_active(trk_active),
      .s_smp_first(trk_first),
      .s_smp_last(trk_last),
      .s_smp_time(trk_time),
      .sample_count(sample_time),
      .time_strobe(time_strobe),
      .s_ho_valid(ho_valid),
      .s_ho_cmd(ho_cmd),
      .ho_done(ho_done),
      .mem_req(ch_req[`XT_CH_TRACKER]),
      .mem_addr(ch_addr[`XT_CH_TRACKER*AW+:AW]),
      .mem_rdata(ch_rdata[`XT_CH_TRACKER*DW+:DW]),
      .m_jreq_valid(jreq_valid[`XT_JUMP_TRK]),
      .m_jreq_ready(jreq_ready[`XT_JUMP_TRK]),
      .m_jreq_cfg(jreq_cfg[`XT_JUMP_TRK*`XT_CODE_CFG_W+:`XT_CODE_CFG_W]),
      .m_jreq_phase(jreq_phase[`XT_JUMP_TRK*`XT_CODE_W+:`XT_CODE_W]),
      .jresp_valid(jresp_valid[`XT_JUMP_TRK]),
      .jresp_state(jresp_state),
      .trk_cfg(trk_cfg),
      .stop_valid(trk_stop_valid),
      .stop_link(trk_stop_link),
      .link_state(trk_state),
      .link_status(trk_status),
      .m_rec_valid(trk_rec_valid),
      .m_rec_ready(trk_rec_ready),
      .m_rec_data(trk_rec_data),
      .drop_pulse(trk_drop),
      .overlap_pulse(trk_overlap),
      .lost_pulse(trk_lost)
  );

  xt_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_submit(job_submit),
      .job(job),
      .job_abort(job_abort),
      .job_abort_link(job_abort_link),
      .code_cfg_all(code_cfg_all),
      .trk_tracked(trk_tracked),
      .ho_valid(ho_valid),
      .ho_cmd(ho_cmd),
      .ho_done(ho_done),
      .job_answer(job_answer),
      .job_accept(job_accept),
      .job_reason(job_reason),
      .link_state(link_state),
      .engine_busy(engine_busy),
      .res_valid(res_valid),
      .res(res),
      .cap_arm(cap_arm),
      .cap_link(cap_link),
      .cap_log2n(cap_log2n),
      .cap_log2k(cap_log2k),
      .cap_log2p(cap_log2p),
      .cap_abort(cap_abort),
      .cap_start(cap_start),
      .cap_time(cap_time),
      .cap_half(cap_half),
      .cap_done(cap_done),
      .cap_drop(cap_drop),
      .bank_owner(bank_owner),
      .mem_err_pulse(mem_err_pulse),
      .m_prep_valid(prep_valid),
      .s_prep_ready(prep_ready),
      .m_prep_desc(prep_desc),
      .s_prep_done(prep_done),
      .m_go(go),
      .m_flush(flush),
      .job_active(job_active),
      .code_cfg_active(code_cfg_active),
      .cfg_log2p(cfg_log2p),
      .s_fr_valid(eng_in_valid),
      .s_fr_last(eng_in_last),
      .s_eng_valid(eng_valid),
      .s_eng_last(eng_last),
      .s_done_valid(wr_done_valid),
      .s_done_desc(wr_done_desc),
      .m_exc_valid(exc_valid),
      .s_exc_ready(exc_ready),
      .m_exc_pass(exc_pass),
      .m_exc_frame(exc_frame),
      .m_exc_phase(exc_phase),
      .m_exc_base0(exc_base0),
      .m_exc_desc(exc_desc),
      .s_exc_done(exc_done),
      .m_exc_flush(exc_flush),
      .exc_shift(exc_shift),
      .exc_zeroed(exc_zeroed),
      .s_cell_valid(cell_valid),
      .s_cell_step(cell_step),
      .s_cell_bin(cell_bin),
      .s_cell_candidate(cell_candidate),
      .verify_grant(verify_grant),
      .verify_abort(verify_abort),
      .verify_clear(verify_clear),
      .s_vdone_valid(vdone_valid),
      .s_vdone_confirmed(vdone_confirmed),
      .s_vdone_chips(vdone_chips),
      .s_vdone_frac(vdone_frac),
      .s_vdone_segment(vdone_segment),
      .s_vdone_ns(vdone_ns),
      .s_vdone_bin(vdone_bin),
      .s_vdone_fcw(vdone_fcw),
      .s_vdone_metric(vdone_metric)
  );

  // Stop the verify stream with the verifier, before the sequencer releases the capture
  assign wipe_flush = flush[0] || verify_abort;

  xt_wipe u_wipe (
      .clk(clk),
      .rst_n(rst_n),
      .s_prep_valid(prep_valid[0]),
      .s_prep_ready(prep_ready[0]),
      .s_prep_desc(prep_desc[0+:`XT_DESC_W]),
      .cfg_log2p(cfg_log2p),
      .prep_done(prep_done[0]),
      .go(go[0]),
      .flush(wipe_flush),
      .m_fr_valid(wipe_fr_valid),
      .m_fr_first(wipe_fr_first),
      .m_fr_last(wipe_fr_last),
      .m_fr_data0(wipe_fr_data0),
      .m_fr_data1(wipe_fr_data1),
      .m_fr_desc(wipe_fr_desc),
      .m_fr_exp(wipe_fr_exp),
      .m_mem_req(ch_req[`XT_CH_WIPE0+:2]),
      .m_mem_addr(ch_addr[`XT_CH_WIPE0*AW+:2*AW]),
      .s_mem_rdata(ch_rdata[`XT_CH_WIPE0*DW+:2*DW]),
      .s_vcmd_valid(vcmd_valid),
      .s_vcmd_ready(vcmd_ready),
      .s_vcmd_fcw(vcmd_fcw),
      .s_vcmd_log2n(vcmd_log2n),
      .s_vcmd_log2k(vcmd_log2k),
      .s_vcmd_log2p(vcmd_log2p),
      .m_vs_valid(vs_valid),
      .m_vs_first(vs_first),
      .m_vs_last(vs_last),
      .m_vs_data0(vs_data0),
      .m_vs_data1(vs_data1),
      .m_vs_index(vs_index)
  );

  xt_fold u_fold (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_active),
      .code_cfg(code_cfg_active),
      .s_prep_valid(prep_valid[1]),
      .s_prep_ready(prep_ready[1]),
      .s_prep_desc(prep_desc[`XT_DESC_W+:`XT_DESC_W]),
      .prep_done(prep_done[1]),
      .go(go[1]),
      .flush(flush[1]),
      .m_fr_valid(fr_valid[1]),
      .m_fr_first(fr_first[1]),
      .m_fr_last(fr_last[1]),
      .m_fr_data0(fr_data0[`XT_FR_DATA_W+:`XT_FR_DATA_W]),
      .m_fr_data1(fr_data1[`XT_FR_DATA_W+:`XT_FR_DATA_W]),
      .m_fr_desc(fr_desc[`XT_DESC_W+:`XT_DESC_W]),
      .m_fr_exp(fr_exp[`XT_FR_EXP_W+:`XT_FR_EXP_W]),
      .m_jreq_valid(jreq_valid[`XT_JUMP_FOLD]),
      .m_jreq_ready(jreq_ready[`XT_JUMP_FOLD]),
      .m_jreq_cfg(jreq_cfg[`XT_JUMP_FOLD*`XT_CODE_CFG_W+:`XT_CODE_CFG_W]),
      .m_jreq_phase(jreq_phase[`XT_JUMP_FOLD*`XT_CODE_W+:`XT_CODE_W]),
      .s_jresp_valid(jresp_valid[`XT_JUMP_FOLD]),
      .s_jresp_state(jresp_state),
      .s_jresp_phase(jresp_phase)
  );

  xt_xmul u_xmul (
      .clk(clk),
      .rst_n(rst_n),
      .s_prep_valid(prep_valid[2]),
      .s_prep_ready(prep_ready[2]),
      .s_prep_desc(prep_desc[2*`XT_DESC_W+:`XT_DESC_W]),
      .cfg_log2p(cfg_log2p),
      .prep_done(prep_done[2]),
      .go(go[2]),
      .flush(flush[2]),
      .s_eng_valid(eng_valid),
      .s_eng_first(eng_first),
      .s_eng_last(eng_last),
      .s_eng_desc(eng_desc),
      .s_eng_exp(eng_exp),
      .s_eng_max(eng_max),
      .m_mem_req(xmul_mem_req),
      .m_mem_addr(xmul_mem_addr),
      .s_mem_rdata(ch_rdata[`XT_CH_PRODUCT0*DW+:10*DW]),
      .m_fr_valid(fr_valid[2]),
      .m_fr_first(fr_first[2]),
      .m_fr_last(fr_last[2]),
      .m_fr_data0(fr_data0[2*`XT_FR_DATA_W+:`XT_FR_DATA_W]),
      .m_fr_data1(fr_data1[2*`XT_FR_DATA_W+:`XT_FR_DATA_W]),
      .m_fr_desc(fr_desc[2*`XT_DESC_W+:`XT_DESC_W]),
      .m_fr_exp(fr_exp[2*`XT_FR_EXP_W+:`XT_FR_EXP_W])
  );

  // The excision unit shares the product channels, each zero when idle
  assign ch_req[`XT_CH_PRODUCT0+:10] = xmul_mem_req | {{(10 - EXC_CH) {1'b0}}, exc_mem_req};
  assign ch_addr[`XT_CH_PRODUCT0*AW+:10*AW] = xmul_mem_addr |
      {{((10 - EXC_CH) * AW) {1'b0}}, exc_mem_addr};

  // Excision frames from the wipe pass through the window of the excision unit
  wire wipe_excise = (wipe_fr_desc[`XT_DESC_KIND] == `XT_KIND_E);
  assign fr_valid[0] = (wipe_fr_valid && !wipe_excise) | exc_fr_valid;
  assign fr_first[0] = (wipe_fr_first && !wipe_excise) | exc_fr_first;
  assign fr_last[0] = (wipe_fr_last && !wipe_excise) | exc_fr_last;
  assign fr_data0[0+:`XT_FR_DATA_W] = (wipe_excise ? {`XT_FR_DATA_W{1'b0}} : wipe_fr_data0) |
      exc_fr_data0;
  assign fr_data1[0+:`XT_FR_DATA_W] = (wipe_excise ? {`XT_FR_DATA_W{1'b0}} : wipe_fr_data1) |
      exc_fr_data1;
  assign fr_desc[0+:`XT_DESC_W] = (wipe_excise ? {`XT_DESC_W{1'b0}} : wipe_fr_desc) | exc_fr_desc;
  assign fr_exp[0+:`XT_FR_EXP_W] = (wipe_excise ? {`XT_FR_EXP_W{1'b0}} : wipe_fr_exp) | exc_fr_exp;

  xt_excise u_excise (
      .clk(clk),
      .rst_n(rst_n),
      .s_cmd_valid(exc_valid),
      .s_cmd_ready(exc_ready),
      .s_cmd_pass(exc_pass),
      .s_cmd_log2n(job_active[`XT_JOB_LOG2N]),
      .s_cmd_log2k(job_active[`XT_JOB_LOG2K]),
      .s_cmd_log2p(job_active[`XT_JOB_LOG2P]),
      .s_cmd_thr(job_active[`XT_JOB_EXC_THR]),
      .s_cmd_frame(exc_frame),
      .s_cmd_phase(exc_phase),
      .s_cmd_base0(exc_base0),
      .s_cmd_desc(exc_desc),
      .flush(exc_flush),
      .m_done(exc_done),
      .s_wipe_valid(wipe_fr_valid && wipe_excise),
      .s_wipe_first(wipe_fr_first && wipe_excise),
      .s_wipe_last(wipe_fr_last && wipe_excise),
      .s_wipe_data0(wipe_excise ? wipe_fr_data0 : {`XT_FR_DATA_W{1'b0}}),
      .s_wipe_data1(wipe_excise ? wipe_fr_data1 : {`XT_FR_DATA_W{1'b0}}),
      .s_wipe_desc(wipe_excise ? wipe_fr_desc : {`XT_DESC_W{1'b0}}),
      .s_wipe_exp(wipe_excise ? wipe_fr_exp : {`XT_FR_EXP_W{1'b0}}),
      .m_fr_valid(exc_fr_valid),
      .m_fr_first(exc_fr_first),
      .m_fr_last(exc_fr_last),
      .m_fr_data0(exc_fr_data0),
      .m_fr_data1(exc_fr_data1),
      .m_fr_desc(exc_fr_desc),
      .m_fr_exp(exc_fr_exp),
      .s_eng_valid(eng_valid),
      .s_eng_first(eng_first),
      .s_eng_last(eng_last),
      .s_eng_data0(eng_data0),
      .s_eng_data1(eng_data1),
      .s_eng_index(eng_index),
      .s_eng_desc(eng_desc),
      .s_eng_exp(eng_exp),
      .m_mem_req(exc_mem_req),
      .m_mem_addr(exc_mem_addr),
      .s_mem_rdata(ch_rdata[`XT_CH_PRODUCT0*DW+:EXC_CH*DW]),
      .m_cap_req(exc_cap_req),
      .m_cap_we(exc_cap_we),
      .m_cap_addr(exc_cap_addr),
      .m_cap_wdata(exc_cap_wdata),
      .res_shift(exc_shift),
      .res_zeroed(exc_zeroed)
  );

  xt_frame_mux u_frame_mux (
      .clk(clk),
      .rst_n(rst_n),
      .s_fr_valid(fr_valid),
      .s_fr_first(fr_first),
      .s_fr_last(fr_last),
      .s_fr_data0(fr_data0),
      .s_fr_data1(fr_data1),
      .s_fr_desc(fr_desc),
      .s_fr_exp(fr_exp),
      .m_fr_valid(eng_in_valid),
      .m_fr_first(eng_in_first),
      .m_fr_last(eng_in_last),
      .m_fr_data0(eng_in_data0),
      .m_fr_data1(eng_in_data1),
      .m_fr_desc(eng_in_desc),
      .m_fr_exp(eng_in_exp)
  );

  xt_fft u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .s_fr_valid(eng_in_valid),
      .s_fr_first(eng_in_first),
      .s_fr_last(eng_in_last),
      .s_fr_data0(eng_in_data0),
      .s_fr_data1(eng_in_data1),
      .s_fr_desc(eng_in_desc),
      .s_fr_exp(eng_in_exp),
      .m_eng_valid(eng_valid),
      .m_eng_first(eng_first),
      .m_eng_last(eng_last),
      .m_eng_data0(eng_data0),
      .m_eng_data1(eng_data1),
      .m_eng_index(eng_index),
      .m_eng_desc(eng_desc),
      .m_eng_exp(eng_exp),
      .m_eng_max(eng_max)
  );

  // Frames already in the engine are written out whole, because the
  // sequencer waits for their write before it grants the verifier
  xt_specwr u_specwr (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .s_eng_valid(eng_valid),
      .s_eng_first(eng_first),
      .s_eng_last(eng_last),
      .s_eng_data0(eng_data0),
      .s_eng_data1(eng_data1),
      .s_eng_index(eng_index),
      .s_eng_desc(eng_desc),
      .m_mem_req(ch_req[`XT_CH_ENGINE0+:2]),
      .m_mem_we(ch_we[`XT_CH_ENGINE0+:2]),
      .m_mem_addr(ch_addr[`XT_CH_ENGINE0*AW+:2*AW]),
      .m_mem_wdata(ch_wdata[`XT_CH_ENGINE0*DW+:2*DW]),
      .m_done_valid(wr_done_valid),
      .m_done_desc(wr_done_desc)
  );

  // Peak results of frames in flight are ignored downstream
  xt_peak u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .job(job_active),
      .s_eng_valid(eng_valid),
      .s_eng_first(eng_first),
      .s_eng_last(eng_last),
      .s_eng_data0(eng_data0),
      .s_eng_data1(eng_data1),
      .s_eng_index(eng_index),
      .s_eng_desc(eng_desc),
      .s_eng_exp(eng_exp),
      .m_pk_valid(pk_valid),
      .m_pk_desc(pk_desc),
      .m_pk_pos0(pk_pos0),
      .m_pk_val0(pk_val0),
      .m_pk_pass0(pk_pass0),
      .m_pk_pos1(pk_pos1),
      .m_pk_val1(pk_val1),
      .m_pk_pass1(pk_pass1),
      .m_pk_sum(pk_sum),
      .m_pk_exp(pk_exp)
  );

  // Flush on a verification abort and at every capture end
  xt_verify u_verify (
      .clk(clk),
      .rst_n(rst_n),
      .flush(verify_abort || verify_clear),
      .job(job_active),
      .code_cfg(code_cfg_active),
      .s_pk_valid(pk_valid),
      .s_pk_desc(pk_desc),
      .s_pk_pos0(pk_pos0),
      .s_pk_val0(pk_val0),
      .s_pk_pass0(pk_pass0),
      .s_pk_pos1(pk_pos1),
      .s_pk_val1(pk_val1),
      .s_pk_pass1(pk_pass1),
      .s_pk_sum(pk_sum),
      .s_pk_exp(pk_exp),
      .m_cell_valid(cell_valid),
      .m_cell_step(cell_step),
      .m_cell_bin(cell_bin),
      .m_cell_candidate(cell_candidate),
      .verify_grant(verify_grant),
      .m_vcmd_valid(vcmd_valid),
      .m_vcmd_ready(vcmd_ready),
      .m_vcmd_fcw(vcmd_fcw),
      .m_vcmd_log2n(vcmd_log2n),
      .m_vcmd_log2k(vcmd_log2k),
      .m_vcmd_log2p(vcmd_log2p),
      .s_vs_valid(vs_valid),
      .s_vs_first(vs_first),
      .s_vs_last(vs_last),
      .s_vs_data0(vs_data0),
      .s_vs_data1(vs_data1),
      .s_vs_index(vs_index),
      .m_jreq_valid(jreq_valid[`XT_JUMP_VERIFY]),
      .m_jreq_ready(jreq_ready[`XT_JUMP_VERIFY]),
      .m_jreq_cfg(jreq_cfg[`XT_JUMP_VERIFY*`XT_CODE_CFG_W+:`XT_CODE_CFG_W]),
      .m_jreq_phase(jreq_phase[`XT_JUMP_VERIFY*`XT_CODE_W+:`XT_CODE_W]),
      .s_jresp_valid(jresp_valid[`XT_JUMP_VERIFY]),
      .s_jresp_state(jresp_state),
      .s_jresp_phase(jresp_phase),
      .m_vdone_valid(vdone_valid),
      .m_vdone_confirmed(vdone_confirmed),
      .m_vdone_chips(vdone_chips),
      .m_vdone_frac(vdone_frac),
      .m_vdone_segment(vdone_segment),
      .m_vdone_ns(vdone_ns),
      .m_vdone_bin(vdone_bin),
      .m_vdone_fcw(vdone_fcw),
      .m_vdone_metric(vdone_metric)
  );

  xt_codegen_jump u_jump (
      .clk(clk),
      .rst_n(rst_n),
      .s_jreq_valid(jreq_valid),
      .s_jreq_ready(jreq_ready),
      .s_jreq_cfg(jreq_cfg),
      .s_jreq_phase(jreq_phase),
      .m_jresp_valid(jresp_valid),
      .m_jresp_state(jresp_state),
      .m_jresp_phase(jresp_phase)
  );

endmodule
