// Register block miter for the w_strb_reg reset value
`include "xt_defs.vh"

module miter (
    input wire clk,
    input wire rst_n,
    input wire s_axil_awvalid,
    input wire [11:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_bready,
    input wire s_axil_arvalid,
    input wire [11:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    input wire s_axil_rready,
    input wire m_axis_meas_tready,
    input wire job_answer,
    input wire job_accept,
    input wire [`XT_REASON_W-1:0] job_reason,
    input wire [`XT_LINKS*`XT_JSTATE_W-1:0] link_state,
    input wire engine_busy,
    input wire res_valid,
    input wire [`XT_RES_W-1:0] res,
    input wire [`XT_TIME_W-1:0] sample_time,
    input wire sat_event,
    input wire cap_drop,
    input wire [5:0] mem_err_pulse,
    input wire [`XT_LINKS*`XT_TSTATE_W-1:0] trk_state,
    input wire [`XT_LINKS*`XT_TRK_STATUS_W-1:0] trk_status,
    input wire trk_drop,
    input wire trk_overlap,
    input wire trk_lost,
    input wire s_trk_rec_valid,
    input wire [`XT_REC_BEATS*`XT_REC_W-1:0] s_trk_rec_data
);

  wire s_trk_rec_ready[0:1];
  wire [`XT_LINKS*`XT_TRK_CFG_W-1:0] trk_cfg[0:1];
  wire trk_stop_valid[0:1];
  wire [`XT_LINK_W-1:0] trk_stop_link[0:1];
  wire [`XT_LINKS-1:0] trk_tracked[0:1];

  wire s_axil_awready[0:1];
  wire s_axil_wready[0:1];
  wire s_axil_bvalid[0:1];
  wire [1:0] s_axil_bresp[0:1];
  wire s_axil_arready[0:1];
  wire s_axil_rvalid[0:1];
  wire [31:0] s_axil_rdata[0:1];
  wire [1:0] s_axil_rresp[0:1];
  wire m_axis_meas_tvalid[0:1];
  wire [`XT_REC_W-1:0] m_axis_meas_tdata[0:1];
  wire m_axis_meas_tlast[0:1];
  wire irq[0:1];
  wire [`XT_LINKS*`XT_CODE_CFG_W-1:0] code_cfg_all[0:1];
  wire [2:0] requant_shift[0:1];
  wire job_submit[0:1];
  wire [`XT_JOB_W-1:0] job[0:1];
  wire job_abort[0:1];
  wire [`XT_LINK_W-1:0] job_abort_link[0:1];
  wire bank_err_clear[0:1];

  xt_csr gold (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready[0]),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready[0]),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid[0]),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp[0]),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready[0]),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid[0]),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata[0]),
      .s_axil_rresp(s_axil_rresp[0]),
      .m_axis_meas_tvalid(m_axis_meas_tvalid[0]),
      .m_axis_meas_tready(m_axis_meas_tready),
      .m_axis_meas_tdata(m_axis_meas_tdata[0]),
      .m_axis_meas_tlast(m_axis_meas_tlast[0]),
      .irq(irq[0]),
      .code_cfg_all(code_cfg_all[0]),
      .requant_shift(requant_shift[0]),
      .job_submit(job_submit[0]),
      .job(job[0]),
      .job_abort(job_abort[0]),
      .job_abort_link(job_abort_link[0]),
      .bank_err_clear(bank_err_clear[0]),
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
      .s_trk_rec_valid(s_trk_rec_valid),
      .s_trk_rec_ready(s_trk_rec_ready[0]),
      .s_trk_rec_data(s_trk_rec_data),
      .trk_cfg(trk_cfg[0]),
      .trk_stop_valid(trk_stop_valid[0]),
      .trk_stop_link(trk_stop_link[0]),
      .trk_tracked(trk_tracked[0])
  );

  xt_csr_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready[1]),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready[1]),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid[1]),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp[1]),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready[1]),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid[1]),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata[1]),
      .s_axil_rresp(s_axil_rresp[1]),
      .m_axis_meas_tvalid(m_axis_meas_tvalid[1]),
      .m_axis_meas_tready(m_axis_meas_tready),
      .m_axis_meas_tdata(m_axis_meas_tdata[1]),
      .m_axis_meas_tlast(m_axis_meas_tlast[1]),
      .irq(irq[1]),
      .code_cfg_all(code_cfg_all[1]),
      .requant_shift(requant_shift[1]),
      .job_submit(job_submit[1]),
      .job(job[1]),
      .job_abort(job_abort[1]),
      .job_abort_link(job_abort_link[1]),
      .bank_err_clear(bank_err_clear[1]),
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
      .s_trk_rec_valid(s_trk_rec_valid),
      .s_trk_rec_ready(s_trk_rec_ready[1]),
      .s_trk_rec_data(s_trk_rec_data),
      .trk_cfg(trk_cfg[1]),
      .trk_stop_valid(trk_stop_valid[1]),
      .trk_stop_link(trk_stop_link[1]),
      .trk_tracked(trk_tracked[1])
  );

  // Mark the first step
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Record slots, the only registers without reset, and their write in the first step
  wire same_slots =
      (gold.u_rec_fifo.slot_reg[0] == gate.u_rec_fifo.slot_reg[0]) &&
      (gold.u_rec_fifo.slot_reg[1] == gate.u_rec_fifo.slot_reg[1]) &&
      (gold.u_rec_fifo.slot_reg[2] == gate.u_rec_fifo.slot_reg[2]) &&
      (gold.u_rec_fifo.slot_reg[3] == gate.u_rec_fifo.slot_reg[3]) &&
      (gold.u_rec_fifo.slot_reg[4] == gate.u_rec_fifo.slot_reg[4]) &&
      (gold.u_rec_fifo.slot_reg[5] == gate.u_rec_fifo.slot_reg[5]) &&
      (gold.u_rec_fifo.slot_reg[6] == gate.u_rec_fifo.slot_reg[6]) &&
      (gold.u_rec_fifo.slot_reg[7] == gate.u_rec_fifo.slot_reg[7]);
  wire same_push = (gold.u_rec_fifo.push == gate.u_rec_fifo.push) &&
      (gold.u_rec_fifo.wr_ptr_reg == gate.u_rec_fifo.wr_ptr_reg) &&
      (gold.u_rec_fifo.s_rec_data == gate.u_rec_fifo.s_rec_data);

  // Register pairs held equal after reset, all but the strobe
  wire same_state =
      (gold.irq_status_reg == gate.irq_status_reg) &&
      (gold.irq_enable_reg == gate.irq_enable_reg) &&
      (gold.requant_reg == gate.requant_reg) &&
      (gold.sat_count_reg == gate.sat_count_reg) &&
      (gold.rec_drops_reg == gate.rec_drops_reg) &&
      (gold.cap_drops_reg == gate.cap_drops_reg) &&
      (gold.time_hi_reg == gate.time_hi_reg) &&
      (gold.bank_err_reg == gate.bank_err_reg) &&
      (gold.bank_clear_reg == gate.bank_clear_reg) &&
      (gold.wait_reg == gate.wait_reg) &&
      (gold.submit_reg == gate.submit_reg) &&
      (gold.abort_reg == gate.abort_reg) &&
      (gold.abort_link_reg == gate.abort_link_reg) &&
      (gold.job_result_reg == gate.job_result_reg) &&
      (gold.code_taps_reg[0] == gate.code_taps_reg[0]) &&
      (gold.code_taps_reg[1] == gate.code_taps_reg[1]) &&
      (gold.code_taps_reg[2] == gate.code_taps_reg[2]) &&
      (gold.code_taps_reg[3] == gate.code_taps_reg[3]) &&
      (gold.code_taps_reg[4] == gate.code_taps_reg[4]) &&
      (gold.code_taps_reg[5] == gate.code_taps_reg[5]) &&
      (gold.code_taps_reg[6] == gate.code_taps_reg[6]) &&
      (gold.code_taps_reg[7] == gate.code_taps_reg[7]) &&
      (gold.code_degree_reg[0] == gate.code_degree_reg[0]) &&
      (gold.code_degree_reg[1] == gate.code_degree_reg[1]) &&
      (gold.code_degree_reg[2] == gate.code_degree_reg[2]) &&
      (gold.code_degree_reg[3] == gate.code_degree_reg[3]) &&
      (gold.code_degree_reg[4] == gate.code_degree_reg[4]) &&
      (gold.code_degree_reg[5] == gate.code_degree_reg[5]) &&
      (gold.code_degree_reg[6] == gate.code_degree_reg[6]) &&
      (gold.code_degree_reg[7] == gate.code_degree_reg[7]) &&
      (gold.code_init_reg[0] == gate.code_init_reg[0]) &&
      (gold.code_init_reg[1] == gate.code_init_reg[1]) &&
      (gold.code_init_reg[2] == gate.code_init_reg[2]) &&
      (gold.code_init_reg[3] == gate.code_init_reg[3]) &&
      (gold.code_init_reg[4] == gate.code_init_reg[4]) &&
      (gold.code_init_reg[5] == gate.code_init_reg[5]) &&
      (gold.code_init_reg[6] == gate.code_init_reg[6]) &&
      (gold.code_init_reg[7] == gate.code_init_reg[7]) &&
      (gold.code_length_reg[0] == gate.code_length_reg[0]) &&
      (gold.code_length_reg[1] == gate.code_length_reg[1]) &&
      (gold.code_length_reg[2] == gate.code_length_reg[2]) &&
      (gold.code_length_reg[3] == gate.code_length_reg[3]) &&
      (gold.code_length_reg[4] == gate.code_length_reg[4]) &&
      (gold.code_length_reg[5] == gate.code_length_reg[5]) &&
      (gold.code_length_reg[6] == gate.code_length_reg[6]) &&
      (gold.code_length_reg[7] == gate.code_length_reg[7]) &&
      (gold.res_state_reg[0] == gate.res_state_reg[0]) &&
      (gold.res_state_reg[1] == gate.res_state_reg[1]) &&
      (gold.res_state_reg[2] == gate.res_state_reg[2]) &&
      (gold.res_state_reg[3] == gate.res_state_reg[3]) &&
      (gold.res_state_reg[4] == gate.res_state_reg[4]) &&
      (gold.res_state_reg[5] == gate.res_state_reg[5]) &&
      (gold.res_state_reg[6] == gate.res_state_reg[6]) &&
      (gold.res_state_reg[7] == gate.res_state_reg[7]) &&
      (gold.res_ns_reg[0] == gate.res_ns_reg[0]) &&
      (gold.res_ns_reg[1] == gate.res_ns_reg[1]) &&
      (gold.res_ns_reg[2] == gate.res_ns_reg[2]) &&
      (gold.res_ns_reg[3] == gate.res_ns_reg[3]) &&
      (gold.res_ns_reg[4] == gate.res_ns_reg[4]) &&
      (gold.res_ns_reg[5] == gate.res_ns_reg[5]) &&
      (gold.res_ns_reg[6] == gate.res_ns_reg[6]) &&
      (gold.res_ns_reg[7] == gate.res_ns_reg[7]) &&
      (gold.res_segment_reg[0] == gate.res_segment_reg[0]) &&
      (gold.res_segment_reg[1] == gate.res_segment_reg[1]) &&
      (gold.res_segment_reg[2] == gate.res_segment_reg[2]) &&
      (gold.res_segment_reg[3] == gate.res_segment_reg[3]) &&
      (gold.res_segment_reg[4] == gate.res_segment_reg[4]) &&
      (gold.res_segment_reg[5] == gate.res_segment_reg[5]) &&
      (gold.res_segment_reg[6] == gate.res_segment_reg[6]) &&
      (gold.res_segment_reg[7] == gate.res_segment_reg[7]) &&
      (gold.res_chips_reg[0] == gate.res_chips_reg[0]) &&
      (gold.res_chips_reg[1] == gate.res_chips_reg[1]) &&
      (gold.res_chips_reg[2] == gate.res_chips_reg[2]) &&
      (gold.res_chips_reg[3] == gate.res_chips_reg[3]) &&
      (gold.res_chips_reg[4] == gate.res_chips_reg[4]) &&
      (gold.res_chips_reg[5] == gate.res_chips_reg[5]) &&
      (gold.res_chips_reg[6] == gate.res_chips_reg[6]) &&
      (gold.res_chips_reg[7] == gate.res_chips_reg[7]) &&
      (gold.res_frac_reg[0] == gate.res_frac_reg[0]) &&
      (gold.res_frac_reg[1] == gate.res_frac_reg[1]) &&
      (gold.res_frac_reg[2] == gate.res_frac_reg[2]) &&
      (gold.res_frac_reg[3] == gate.res_frac_reg[3]) &&
      (gold.res_frac_reg[4] == gate.res_frac_reg[4]) &&
      (gold.res_frac_reg[5] == gate.res_frac_reg[5]) &&
      (gold.res_frac_reg[6] == gate.res_frac_reg[6]) &&
      (gold.res_frac_reg[7] == gate.res_frac_reg[7]) &&
      (gold.res_fcw_reg[0] == gate.res_fcw_reg[0]) &&
      (gold.res_fcw_reg[1] == gate.res_fcw_reg[1]) &&
      (gold.res_fcw_reg[2] == gate.res_fcw_reg[2]) &&
      (gold.res_fcw_reg[3] == gate.res_fcw_reg[3]) &&
      (gold.res_fcw_reg[4] == gate.res_fcw_reg[4]) &&
      (gold.res_fcw_reg[5] == gate.res_fcw_reg[5]) &&
      (gold.res_fcw_reg[6] == gate.res_fcw_reg[6]) &&
      (gold.res_fcw_reg[7] == gate.res_fcw_reg[7]) &&
      (gold.res_bin_reg[0] == gate.res_bin_reg[0]) &&
      (gold.res_bin_reg[1] == gate.res_bin_reg[1]) &&
      (gold.res_bin_reg[2] == gate.res_bin_reg[2]) &&
      (gold.res_bin_reg[3] == gate.res_bin_reg[3]) &&
      (gold.res_bin_reg[4] == gate.res_bin_reg[4]) &&
      (gold.res_bin_reg[5] == gate.res_bin_reg[5]) &&
      (gold.res_bin_reg[6] == gate.res_bin_reg[6]) &&
      (gold.res_bin_reg[7] == gate.res_bin_reg[7]) &&
      (gold.res_time_reg[0] == gate.res_time_reg[0]) &&
      (gold.res_time_reg[1] == gate.res_time_reg[1]) &&
      (gold.res_time_reg[2] == gate.res_time_reg[2]) &&
      (gold.res_time_reg[3] == gate.res_time_reg[3]) &&
      (gold.res_time_reg[4] == gate.res_time_reg[4]) &&
      (gold.res_time_reg[5] == gate.res_time_reg[5]) &&
      (gold.res_time_reg[6] == gate.res_time_reg[6]) &&
      (gold.res_time_reg[7] == gate.res_time_reg[7]) &&
      (gold.res_cycles_reg[0] == gate.res_cycles_reg[0]) &&
      (gold.res_cycles_reg[1] == gate.res_cycles_reg[1]) &&
      (gold.res_cycles_reg[2] == gate.res_cycles_reg[2]) &&
      (gold.res_cycles_reg[3] == gate.res_cycles_reg[3]) &&
      (gold.res_cycles_reg[4] == gate.res_cycles_reg[4]) &&
      (gold.res_cycles_reg[5] == gate.res_cycles_reg[5]) &&
      (gold.res_cycles_reg[6] == gate.res_cycles_reg[6]) &&
      (gold.res_cycles_reg[7] == gate.res_cycles_reg[7]) &&
      (gold.shadow_reg[0] == gate.shadow_reg[0]) &&
      (gold.shadow_reg[1] == gate.shadow_reg[1]) &&
      (gold.shadow_reg[2] == gate.shadow_reg[2]) &&
      (gold.shadow_reg[3] == gate.shadow_reg[3]) &&
      (gold.shadow_reg[4] == gate.shadow_reg[4]) &&
      (gold.shadow_reg[5] == gate.shadow_reg[5]) &&
      (gold.shadow_reg[6] == gate.shadow_reg[6]) &&
      (gold.shadow_reg[7] == gate.shadow_reg[7]) &&
      (gold.shadow_reg[8] == gate.shadow_reg[8]) &&
      (gold.shadow_reg[9] == gate.shadow_reg[9]) &&
      (gold.shadow_reg[10] == gate.shadow_reg[10]) &&
      (gold.shadow_reg[11] == gate.shadow_reg[11]) &&
      (gold.shadow_reg[12] == gate.shadow_reg[12]) &&
      (gold.shadow_reg[13] == gate.shadow_reg[13]) &&
      (gold.shadow_reg[14] == gate.shadow_reg[14]) &&
      (gold.shadow_reg[15] == gate.shadow_reg[15]) &&
      (gold.res_reason_reg[0] == gate.res_reason_reg[0]) &&
      (gold.res_reason_reg[1] == gate.res_reason_reg[1]) &&
      (gold.res_reason_reg[2] == gate.res_reason_reg[2]) &&
      (gold.res_reason_reg[3] == gate.res_reason_reg[3]) &&
      (gold.res_reason_reg[4] == gate.res_reason_reg[4]) &&
      (gold.res_reason_reg[5] == gate.res_reason_reg[5]) &&
      (gold.res_reason_reg[6] == gate.res_reason_reg[6]) &&
      (gold.res_reason_reg[7] == gate.res_reason_reg[7]) &&
      (gold.u_trk.staged_reg[0] == gate.u_trk.staged_reg[0]) &&
      (gold.u_trk.staged_reg[1] == gate.u_trk.staged_reg[1]) &&
      (gold.u_trk.staged_reg[2] == gate.u_trk.staged_reg[2]) &&
      (gold.u_trk.staged_reg[3] == gate.u_trk.staged_reg[3]) &&
      (gold.u_trk.staged_reg[4] == gate.u_trk.staged_reg[4]) &&
      (gold.u_trk.staged_reg[5] == gate.u_trk.staged_reg[5]) &&
      (gold.u_trk.staged_reg[6] == gate.u_trk.staged_reg[6]) &&
      (gold.u_trk.staged_reg[7] == gate.u_trk.staged_reg[7]) &&
      (gold.u_trk.staged_reg[8] == gate.u_trk.staged_reg[8]) &&
      (gold.u_trk.staged_reg[9] == gate.u_trk.staged_reg[9]) &&
      (gold.u_trk.staged_reg[10] == gate.u_trk.staged_reg[10]) &&
      (gold.u_trk.staged_reg[11] == gate.u_trk.staged_reg[11]) &&
      (gold.u_trk.staged_reg[12] == gate.u_trk.staged_reg[12]) &&
      (gold.u_trk.staged_reg[13] == gate.u_trk.staged_reg[13]) &&
      (gold.u_trk.staged_reg[14] == gate.u_trk.staged_reg[14]) &&
      (gold.u_trk.staged_reg[15] == gate.u_trk.staged_reg[15]) &&
      (gold.u_trk.staged_reg[16] == gate.u_trk.staged_reg[16]) &&
      (gold.u_trk.staged_reg[17] == gate.u_trk.staged_reg[17]) &&
      (gold.u_trk.staged_reg[18] == gate.u_trk.staged_reg[18]) &&
      (gold.u_trk.staged_reg[19] == gate.u_trk.staged_reg[19]) &&
      (gold.u_trk.staged_reg[20] == gate.u_trk.staged_reg[20]) &&
      (gold.u_trk.staged_reg[21] == gate.u_trk.staged_reg[21]) &&
      (gold.u_trk.staged_reg[22] == gate.u_trk.staged_reg[22]) &&
      (gold.u_trk.staged_reg[23] == gate.u_trk.staged_reg[23]) &&
      (gold.u_trk.staged_reg[24] == gate.u_trk.staged_reg[24]) &&
      (gold.u_trk.staged_reg[25] == gate.u_trk.staged_reg[25]) &&
      (gold.u_trk.staged_reg[26] == gate.u_trk.staged_reg[26]) &&
      (gold.u_trk.staged_reg[27] == gate.u_trk.staged_reg[27]) &&
      (gold.u_trk.staged_reg[28] == gate.u_trk.staged_reg[28]) &&
      (gold.u_trk.staged_reg[29] == gate.u_trk.staged_reg[29]) &&
      (gold.u_trk.staged_reg[30] == gate.u_trk.staged_reg[30]) &&
      (gold.u_trk.staged_reg[31] == gate.u_trk.staged_reg[31]) &&
      (gold.u_trk.staged_reg[32] == gate.u_trk.staged_reg[32]) &&
      (gold.u_trk.staged_reg[33] == gate.u_trk.staged_reg[33]) &&
      (gold.u_trk.staged_reg[34] == gate.u_trk.staged_reg[34]) &&
      (gold.u_trk.staged_reg[35] == gate.u_trk.staged_reg[35]) &&
      (gold.u_trk.staged_reg[36] == gate.u_trk.staged_reg[36]) &&
      (gold.u_trk.staged_reg[37] == gate.u_trk.staged_reg[37]) &&
      (gold.u_trk.staged_reg[38] == gate.u_trk.staged_reg[38]) &&
      (gold.u_trk.staged_reg[39] == gate.u_trk.staged_reg[39]) &&
      (gold.u_trk.staged_reg[40] == gate.u_trk.staged_reg[40]) &&
      (gold.u_trk.staged_reg[41] == gate.u_trk.staged_reg[41]) &&
      (gold.u_trk.staged_reg[42] == gate.u_trk.staged_reg[42]) &&
      (gold.u_trk.staged_reg[43] == gate.u_trk.staged_reg[43]) &&
      (gold.u_trk.staged_reg[44] == gate.u_trk.staged_reg[44]) &&
      (gold.u_trk.staged_reg[45] == gate.u_trk.staged_reg[45]) &&
      (gold.u_trk.staged_reg[46] == gate.u_trk.staged_reg[46]) &&
      (gold.u_trk.staged_reg[47] == gate.u_trk.staged_reg[47]) &&
      (gold.u_trk.staged_reg[48] == gate.u_trk.staged_reg[48]) &&
      (gold.u_trk.staged_reg[49] == gate.u_trk.staged_reg[49]) &&
      (gold.u_trk.staged_reg[50] == gate.u_trk.staged_reg[50]) &&
      (gold.u_trk.staged_reg[51] == gate.u_trk.staged_reg[51]) &&
      (gold.u_trk.staged_reg[52] == gate.u_trk.staged_reg[52]) &&
      (gold.u_trk.staged_reg[53] == gate.u_trk.staged_reg[53]) &&
      (gold.u_trk.staged_reg[54] == gate.u_trk.staged_reg[54]) &&
      (gold.u_trk.staged_reg[55] == gate.u_trk.staged_reg[55]) &&
      (gold.u_trk.staged_reg[56] == gate.u_trk.staged_reg[56]) &&
      (gold.u_trk.staged_reg[57] == gate.u_trk.staged_reg[57]) &&
      (gold.u_trk.staged_reg[58] == gate.u_trk.staged_reg[58]) &&
      (gold.u_trk.staged_reg[59] == gate.u_trk.staged_reg[59]) &&
      (gold.u_trk.staged_reg[60] == gate.u_trk.staged_reg[60]) &&
      (gold.u_trk.staged_reg[61] == gate.u_trk.staged_reg[61]) &&
      (gold.u_trk.staged_reg[62] == gate.u_trk.staged_reg[62]) &&
      (gold.u_trk.staged_reg[63] == gate.u_trk.staged_reg[63]) &&
      (gold.u_trk.committed_reg[0] == gate.u_trk.committed_reg[0]) &&
      (gold.u_trk.committed_reg[1] == gate.u_trk.committed_reg[1]) &&
      (gold.u_trk.committed_reg[2] == gate.u_trk.committed_reg[2]) &&
      (gold.u_trk.committed_reg[3] == gate.u_trk.committed_reg[3]) &&
      (gold.u_trk.committed_reg[4] == gate.u_trk.committed_reg[4]) &&
      (gold.u_trk.committed_reg[5] == gate.u_trk.committed_reg[5]) &&
      (gold.u_trk.committed_reg[6] == gate.u_trk.committed_reg[6]) &&
      (gold.u_trk.committed_reg[7] == gate.u_trk.committed_reg[7]) &&
      (gold.u_trk.committed_reg[8] == gate.u_trk.committed_reg[8]) &&
      (gold.u_trk.committed_reg[9] == gate.u_trk.committed_reg[9]) &&
      (gold.u_trk.committed_reg[10] == gate.u_trk.committed_reg[10]) &&
      (gold.u_trk.committed_reg[11] == gate.u_trk.committed_reg[11]) &&
      (gold.u_trk.committed_reg[12] == gate.u_trk.committed_reg[12]) &&
      (gold.u_trk.committed_reg[13] == gate.u_trk.committed_reg[13]) &&
      (gold.u_trk.committed_reg[14] == gate.u_trk.committed_reg[14]) &&
      (gold.u_trk.committed_reg[15] == gate.u_trk.committed_reg[15]) &&
      (gold.u_trk.committed_reg[16] == gate.u_trk.committed_reg[16]) &&
      (gold.u_trk.committed_reg[17] == gate.u_trk.committed_reg[17]) &&
      (gold.u_trk.committed_reg[18] == gate.u_trk.committed_reg[18]) &&
      (gold.u_trk.committed_reg[19] == gate.u_trk.committed_reg[19]) &&
      (gold.u_trk.committed_reg[20] == gate.u_trk.committed_reg[20]) &&
      (gold.u_trk.committed_reg[21] == gate.u_trk.committed_reg[21]) &&
      (gold.u_trk.committed_reg[22] == gate.u_trk.committed_reg[22]) &&
      (gold.u_trk.committed_reg[23] == gate.u_trk.committed_reg[23]) &&
      (gold.u_trk.committed_reg[24] == gate.u_trk.committed_reg[24]) &&
      (gold.u_trk.committed_reg[25] == gate.u_trk.committed_reg[25]) &&
      (gold.u_trk.committed_reg[26] == gate.u_trk.committed_reg[26]) &&
      (gold.u_trk.committed_reg[27] == gate.u_trk.committed_reg[27]) &&
      (gold.u_trk.committed_reg[28] == gate.u_trk.committed_reg[28]) &&
      (gold.u_trk.committed_reg[29] == gate.u_trk.committed_reg[29]) &&
      (gold.u_trk.committed_reg[30] == gate.u_trk.committed_reg[30]) &&
      (gold.u_trk.committed_reg[31] == gate.u_trk.committed_reg[31]) &&
      (gold.u_trk.committed_reg[32] == gate.u_trk.committed_reg[32]) &&
      (gold.u_trk.committed_reg[33] == gate.u_trk.committed_reg[33]) &&
      (gold.u_trk.committed_reg[34] == gate.u_trk.committed_reg[34]) &&
      (gold.u_trk.committed_reg[35] == gate.u_trk.committed_reg[35]) &&
      (gold.u_trk.committed_reg[36] == gate.u_trk.committed_reg[36]) &&
      (gold.u_trk.committed_reg[37] == gate.u_trk.committed_reg[37]) &&
      (gold.u_trk.committed_reg[38] == gate.u_trk.committed_reg[38]) &&
      (gold.u_trk.committed_reg[39] == gate.u_trk.committed_reg[39]) &&
      (gold.u_trk.committed_reg[40] == gate.u_trk.committed_reg[40]) &&
      (gold.u_trk.committed_reg[41] == gate.u_trk.committed_reg[41]) &&
      (gold.u_trk.committed_reg[42] == gate.u_trk.committed_reg[42]) &&
      (gold.u_trk.committed_reg[43] == gate.u_trk.committed_reg[43]) &&
      (gold.u_trk.committed_reg[44] == gate.u_trk.committed_reg[44]) &&
      (gold.u_trk.committed_reg[45] == gate.u_trk.committed_reg[45]) &&
      (gold.u_trk.committed_reg[46] == gate.u_trk.committed_reg[46]) &&
      (gold.u_trk.committed_reg[47] == gate.u_trk.committed_reg[47]) &&
      (gold.u_trk.committed_reg[48] == gate.u_trk.committed_reg[48]) &&
      (gold.u_trk.committed_reg[49] == gate.u_trk.committed_reg[49]) &&
      (gold.u_trk.committed_reg[50] == gate.u_trk.committed_reg[50]) &&
      (gold.u_trk.committed_reg[51] == gate.u_trk.committed_reg[51]) &&
      (gold.u_trk.committed_reg[52] == gate.u_trk.committed_reg[52]) &&
      (gold.u_trk.committed_reg[53] == gate.u_trk.committed_reg[53]) &&
      (gold.u_trk.committed_reg[54] == gate.u_trk.committed_reg[54]) &&
      (gold.u_trk.committed_reg[55] == gate.u_trk.committed_reg[55]) &&
      (gold.u_trk.committed_reg[56] == gate.u_trk.committed_reg[56]) &&
      (gold.u_trk.committed_reg[57] == gate.u_trk.committed_reg[57]) &&
      (gold.u_trk.committed_reg[58] == gate.u_trk.committed_reg[58]) &&
      (gold.u_trk.committed_reg[59] == gate.u_trk.committed_reg[59]) &&
      (gold.u_trk.committed_reg[60] == gate.u_trk.committed_reg[60]) &&
      (gold.u_trk.committed_reg[61] == gate.u_trk.committed_reg[61]) &&
      (gold.u_trk.committed_reg[62] == gate.u_trk.committed_reg[62]) &&
      (gold.u_trk.committed_reg[63] == gate.u_trk.committed_reg[63]) &&
      (gold.u_trk.drops_reg == gate.u_trk.drops_reg) &&
      (gold.u_trk.overlaps_reg == gate.u_trk.overlaps_reg) &&
      (gold.u_trk.stop_valid == gate.u_trk.stop_valid) &&
      (gold.u_trk.stop_link == gate.u_trk.stop_link) &&
      (gold.u_axil.aw_full_reg == gate.u_axil.aw_full_reg) &&
      (gold.u_axil.aw_addr_reg == gate.u_axil.aw_addr_reg) &&
      (gold.u_axil.w_full_reg == gate.u_axil.w_full_reg) &&
      (gold.u_axil.w_data_reg == gate.u_axil.w_data_reg) &&
      (gold.u_axil.ar_full_reg == gate.u_axil.ar_full_reg) &&
      (gold.u_axil.ar_addr_reg == gate.u_axil.ar_addr_reg) &&
      (gold.u_axil.bvalid_reg == gate.u_axil.bvalid_reg) &&
      (gold.u_axil.bresp_reg == gate.u_axil.bresp_reg) &&
      (gold.u_axil.rvalid_reg == gate.u_axil.rvalid_reg) &&
      (gold.u_axil.rresp_reg == gate.u_axil.rresp_reg) &&
      (gold.u_axil.rdata_reg == gate.u_axil.rdata_reg) &&
      (gold.u_rec_fifo.wr_ptr_reg == gate.u_rec_fifo.wr_ptr_reg) &&
      (gold.u_rec_fifo.rd_ptr_reg == gate.u_rec_fifo.rd_ptr_reg) &&
      (gold.u_rec_fifo.beat_reg == gate.u_rec_fifo.beat_reg) &&
      (gold.u_rec_fifo.count_reg == gate.u_rec_fifo.count_reg);

  wire same_outputs =
      (s_axil_awready[0] == s_axil_awready[1]) &&
      (s_axil_wready[0] == s_axil_wready[1]) &&
      (s_axil_bvalid[0] == s_axil_bvalid[1]) &&
      (s_axil_bresp[0] == s_axil_bresp[1]) &&
      (s_axil_arready[0] == s_axil_arready[1]) &&
      (s_axil_rvalid[0] == s_axil_rvalid[1]) &&
      (s_axil_rdata[0] == s_axil_rdata[1]) &&
      (s_axil_rresp[0] == s_axil_rresp[1]) &&
      (m_axis_meas_tvalid[0] == m_axis_meas_tvalid[1]) &&
      (m_axis_meas_tdata[0] == m_axis_meas_tdata[1]) &&
      (m_axis_meas_tlast[0] == m_axis_meas_tlast[1]) &&
      (irq[0] == irq[1]) &&
      (code_cfg_all[0] == code_cfg_all[1]) &&
      (requant_shift[0] == requant_shift[1]) &&
      (job_submit[0] == job_submit[1]) &&
      (job[0] == job[1]) &&
      (job_abort[0] == job_abort[1]) &&
      (job_abort_link[0] == job_abort_link[1]) &&
      (bank_err_clear[0] == bank_err_clear[1]) &&
      (s_trk_rec_ready[0] == s_trk_rec_ready[1]) &&
      (trk_cfg[0] == trk_cfg[1]) &&
      (trk_stop_valid[0] == trk_stop_valid[1]) &&
      (trk_stop_link[0] == trk_stop_link[1]) &&
      (trk_tracked[0] == trk_tracked[1]);

  // Reset both copies from the same power-up state in the first step
  always @* begin
    if (!started) begin
      assume (!rst_n);
      assume (same_slots);
      assume (same_push);
    end
  end

  // Compare the outputs after reset, with the held strobe as a lemma
  always @* begin
    if (started) begin
      assert (same_outputs);
      assert (same_slots);
      assert (same_state);
      assert (!gold.u_axil.w_full_reg || (gold.u_axil.w_strb_reg == gate.u_axil.w_strb_reg));
    end
  end

  // Expect this to fail in the vacuity run, which shows the mutant is reached
`ifdef VACUITY
  always @* begin
    if (started) assert (gold.u_axil.w_strb_reg == gate.u_axil.w_strb_reg);
  end
`endif

endmodule
