// Tracker checker
`include "xt_defs.vh"

module xt_trk_sva #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_ho_valid,
    input wire [      `XT_HO_W-1:0] s_ho_cmd,
    input wire                      ho_done,
    input wire                      mem_req,
    input wire [    `XT_MEM_AW-1:0] mem_addr,
    input wire                      m_jreq_valid,
    input wire                      m_jreq_ready,
    input wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg,
    input wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input wire                      jresp_valid,
    input wire [         LINKS-1:0] pending,

    input wire                      prop_valid_reg,
    input wire                      prop_s_ready,
    input wire [    `XT_CODE_W-1:0] prop_chip_reg,
    input wire [              31:0] prop_frac_reg,
    input wire [`XT_TRK_RATE_W-1:0] prop_rate_reg,
    input wire [              31:0] prop_cphase_reg,
    input wire [              31:0] prop_fcw_reg,
    input wire [    `XT_TIME_W-1:0] prop_time_reg,
    input wire [    `XT_CODE_W-1:0] prop_length_reg,
    input wire [    `XT_TIME_W-1:0] prop_target_reg,
    input wire [               3:0] prop_tag_reg,
    input wire                      prop_m_valid,
    input wire [               3:0] prop_m_tag,
    input wire                      live_prop_valid,
    input wire                      live_prop_ready,
    input wire                      ho_prop_valid,
    input wire                      ho_prop_ready,
    input wire                      strobe_prop_valid,
    input wire                      strobe_prop_ready,
    input wire                      live_jreq_valid,
    input wire                      live_jreq_ready,
    input wire                      ho_jreq_valid,
    input wire                      ho_jreq_ready,

    input wire [`XT_CTX_W-1:0] live_prop_ctx,
    input wire [`XT_CTX_W-1:0] ho_prop_ctx,

    input wire                  live_ctx_rd_valid,
    input wire [    LINK_W-1:0] live_ctx_rd_link,
    input wire                  strobe_ctx_gnt,

    input wire [                        1:0] lane_load,
    input wire [       2*`XT_TRK_RATE_W-1:0] lane_load_rate,
    input wire [                   2*32-1:0] lane_load_fcw,
    input wire [                        1:0] lane_idle,
    input wire [                        1:0] lane_close,
    input wire [                        1:0] lane_valid,
    input wire [                        1:0] lane_ready,
    input wire [                        1:0] lane_last,
    input wire [                        1:0] lane_upd_valid,
    input wire [                        1:0] dump_valid,
    input wire [                        1:0] dump_ready,
    input wire [           2*`XT_DUMP_W-1:0] dump,
    input wire                               ho_written,
    input wire [        2*`XT_TRK_GEN_W-1:0] lane_load_gen,
    input wire [LINKS*`XT_TRK_GEN_W-1:0] link_gen
);

  localparam HANDOFF = 1;
  localparam GEN_W = `XT_TRK_GEN_W;
  localparam RATE_W = `XT_TRK_RATE_W;
  localparam COUNT_W = `XT_LOG2NK_MAX + 3;
  localparam [3:0] TAG_LIVE = 4'b1000;
  localparam [3:0] TAG_HANDOFF = 4'b1001;

  // Slots open on each lane
  reg [1:0] slot_open_reg;

  always @(posedge clk) begin
    if (!rst_n) slot_open_reg <= 2'b00;
    else begin
      slot_open_reg <= (slot_open_reg | lane_load) &
          ~(lane_close | (lane_valid & lane_ready & lane_last));
    end
  end

  // Handoff pass in progress
  reg pass_open_reg;
  reg [`XT_LINK_W-1:0] pass_link_reg;
  reg [`XT_LOG2N_W-1:0] pass_log2n_reg;
  reg [`XT_LOG2K_W-1:0] pass_log2k_reg;
  reg [`XT_LOG2P_W-1:0] pass_log2p_reg;
  reg [COUNT_W-1:0] read_count_reg;
  reg [COUNT_W-1:0] sample_count_reg;
  reg last_dump_reg;
  reg fresh_reg;
  reg [GEN_W-1:0] pass_gen_reg;
  reg [1:0] ho_outstanding_reg;

  wire [COUNT_W-1:0] pass_length = ((1 << pass_log2p_reg) + 1) << (pass_log2n_reg + pass_log2k_reg + 1);
  wire handoff_take = lane_valid[HANDOFF] && lane_ready[HANDOFF];
  wire [`XT_DUMP_W-1:0] handoff_dump = dump[HANDOFF*`XT_DUMP_W+:`XT_DUMP_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_open_reg <= 1'b0;
      last_dump_reg <= 1'b0;
      read_count_reg <= '0;
      sample_count_reg <= '0;
    end else if (s_ho_valid && !pass_open_reg) begin
      pass_open_reg <= 1'b1;
      last_dump_reg <= 1'b0;
      read_count_reg <= '0;
      sample_count_reg <= '0;
    end else begin
      if (ho_done) pass_open_reg <= 1'b0;
      if (mem_req) read_count_reg <= read_count_reg + 1'b1;
      if (handoff_take) sample_count_reg <= sample_count_reg + 1'b1;
      if (dump_valid[HANDOFF] && handoff_dump[`XT_DUMP_LAST]) last_dump_reg <= 1'b1;
    end
  end

  // Generation that the handoff gave the link, and pass dumps not yet written
  wire handoff_handed = dump_valid[HANDOFF] && dump_ready[HANDOFF];

  always @(posedge clk) begin
    if (!rst_n) fresh_reg <= 1'b0;
    else fresh_reg <= s_ho_valid && !pass_open_reg;
    if (fresh_reg) pass_gen_reg <= link_gen[pass_link_reg*GEN_W+:GEN_W];
  end

  always @(posedge clk) begin
    if (!rst_n) ho_outstanding_reg <= 2'd0;
    else ho_outstanding_reg <= ho_outstanding_reg + handoff_handed - ho_written;
  end

  always @(posedge clk) begin
    if (s_ho_valid && !pass_open_reg) begin
      pass_link_reg  <= s_ho_cmd[`XT_HO_LINK];
      pass_log2n_reg <= s_ho_cmd[`XT_HO_LOG2N];
      pass_log2k_reg <= s_ho_cmd[`XT_HO_LOG2K];
      pass_log2p_reg <= s_ho_cmd[`XT_HO_LOG2P];
    end
  end

  // Address of capture sample s, straight from the capture layout
  function automatic [`XT_MEM_AW-1:0] capture_address(
      input [COUNT_W-1:0] s, input [`XT_LOG2N_W-1:0] log2n, input [`XT_LOG2K_W-1:0] log2k,
      input [`XT_LOG2P_W-1:0] log2p);
    integer n, k, p, c, i, m, b;
    begin
      n = 1 << log2n;
      k = 1 << log2k;
      p = 1 << log2p;
      c = s / ((p + 1) * n * k);
      i = s % k;
      m = (s % ((p + 1) * n * k)) / k;
      b = m / n;
      capture_address = {
        b[0], 16'(`XT_CAPTURE_BASE + c * 'h1000 + (b / 2) * (n * k / 4) + i * (n / 4) + (m % n) / 4)
      };
    end
  endfunction

  // Jump requests hold and stay one at a time
  a_jreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_jreq_valid && !m_jreq_ready |=> m_jreq_valid && $stable(
      m_jreq_cfg
  ) && $stable(
      m_jreq_phase
  ));

  a_jump_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_jreq_valid && m_jreq_ready |=> !m_jreq_valid until_with jresp_valid);

  a_live_jreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_jreq_valid && !live_jreq_ready |=> live_jreq_valid);

  a_ho_jreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_jreq_valid && !ho_jreq_ready |=> ho_jreq_valid);

  // Propagator requests hold and each gets one answer
  a_prop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_valid_reg && !prop_s_ready |=> prop_valid_reg && $stable(
      {
        prop_chip_reg,
        prop_frac_reg,
        prop_rate_reg,
        prop_cphase_reg,
        prop_fcw_reg,
        prop_time_reg,
        prop_length_reg,
        prop_target_reg,
        prop_tag_reg
      }
  ));

  a_live_prop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_prop_valid && !live_prop_ready |=> live_prop_valid);

  a_ho_prop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_prop_valid && !ho_prop_ready |=> ho_prop_valid);

  a_strobe_prop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      strobe_prop_valid && !strobe_prop_ready |=> strobe_prop_valid);

  a_prop_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {live_prop_ready, ho_prop_ready, strobe_prop_ready}
  ));

  // Propagate the live and handoff contexts with their steady rates
  a_prop_steady_live :
  assert property (@(posedge clk) disable iff (!rst_n) live_prop_ready |=> prop_rate_reg == $past(
      live_prop_ctx[`XT_CTX_RATE0]
  ) && prop_fcw_reg == $past(
      live_prop_ctx[`XT_CTX_PLL_INT]
  ));

  a_prop_steady_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) ho_prop_ready |=> prop_rate_reg == $past(
      ho_prop_ctx[`XT_CTX_RATE0]
  ) && prop_fcw_reg == $past(
      ho_prop_ctx[`XT_CTX_PLL_INT]
  ));

  // Start each lane on the steady rates
  a_load_steady_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_load[0] |-> lane_load_rate[0+:RATE_W] == live_prop_ctx[`XT_CTX_RATE0] &&
      lane_load_fcw[0+:32] == live_prop_ctx[`XT_CTX_PLL_INT]);

  a_load_steady_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_load[HANDOFF] |-> lane_load_rate[HANDOFF*RATE_W+:RATE_W] == ho_prop_ctx[`XT_CTX_RATE0] &&
      lane_load_fcw[HANDOFF*32+:32] == ho_prop_ctx[`XT_CTX_PLL_INT]);

  // Count requests and answers of each owner
  reg [3:0] live_open_reg;
  reg [3:0] ho_open_reg;
  reg [3:0] strobe_open_reg;
  wire prop_taken = prop_valid_reg && prop_s_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_open_reg   <= 4'd0;
      ho_open_reg     <= 4'd0;
      strobe_open_reg <= 4'd0;
    end else begin
      live_open_reg <= live_open_reg + (prop_taken && prop_tag_reg == TAG_LIVE) -
          (prop_m_valid && prop_m_tag == TAG_LIVE);
      ho_open_reg <= ho_open_reg + (prop_taken && prop_tag_reg == TAG_HANDOFF) -
          (prop_m_valid && prop_m_tag == TAG_HANDOFF);
      strobe_open_reg <= strobe_open_reg + (prop_taken && !prop_tag_reg[3]) -
          (prop_m_valid && !prop_m_tag[3]);
    end
  end

  a_prop_answer_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_m_valid && prop_m_tag == TAG_LIVE |-> live_open_reg != 0);

  a_prop_answer_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_m_valid && prop_m_tag == TAG_HANDOFF |-> ho_open_reg != 0);

  a_prop_answer_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_m_valid && !prop_m_tag[3] |-> strobe_open_reg != 0);

  a_prop_answer_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_m_valid |-> !prop_m_tag[3] || prop_m_tag == TAG_LIVE || prop_m_tag == TAG_HANDOFF);

  // Context port b serves one reader, and the live read finds no dump queued
  a_ctx_port_b :
  assert property (@(posedge clk) disable iff (!rst_n) !(live_ctx_rd_valid && strobe_ctx_gnt));

  a_live_read_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_ctx_rd_valid |-> !pending[live_ctx_rd_link]);

  // At most one slot per lane
  a_load_idle_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_load[0] |-> lane_idle[0] && !slot_open_reg[0]);

  a_load_idle_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_load[1] |-> lane_idle[1] && !slot_open_reg[1]);

  a_sample_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_valid & ~slot_open_reg) == 2'b00);

  a_close_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_close & ~slot_open_reg) == 2'b00);

  a_update_running :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_upd_valid & lane_idle) == 2'b00);

  // Handoff pass reads exactly 4NK samples in order
  a_ho_command_free :
  assert property (@(posedge clk) disable iff (!rst_n) s_ho_valid |-> !pass_open_reg || ho_done);

  a_mem_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) mem_req |-> pass_open_reg);

  a_mem_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req |-> read_count_reg < pass_length &&
      mem_addr == capture_address(
      read_count_reg, pass_log2n_reg, pass_log2k_reg, pass_log2p_reg
  ));

  a_pass_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_take |-> lane_last[HANDOFF] == (sample_count_reg == pass_length - 1));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ho_done |-> pass_open_reg && read_count_reg == pass_length &&
      sample_count_reg == pass_length && last_dump_reg && !pending[pass_link_reg]);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ho_done |=> !ho_done);

  // Pass on NK/4 samples a period, with the generation of its own handoff
  a_pass_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid[HANDOFF] |-> handoff_dump[`XT_DUMP_LOG2T] == pass_log2n_reg + pass_log2k_reg - 2);

  a_pass_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_load[HANDOFF] |-> lane_load_gen[HANDOFF*GEN_W+:GEN_W] == pass_gen_reg);

  // Keep one pass dump in the loop at a time, and finish the pass with none
  a_pass_one_dump :
  assert property (@(posedge clk) disable iff (!rst_n) ho_outstanding_reg <= 2'd1);

  a_written_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ho_written |-> ho_outstanding_reg == 2'd1);

  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_take |-> ho_outstanding_reg == 2'd0);

  a_done_written :
  assert property (@(posedge clk) disable iff (!rst_n) ho_done |-> ho_outstanding_reg == 2'd0);

  // Hold each dump until the loop takes it
  a_live_dump_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid[0] && !dump_ready[0] |=> dump_valid[0] && $stable(
      dump[0+:`XT_DUMP_W]
  ));

  a_handoff_dump_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid[HANDOFF] && !dump_ready[HANDOFF] |=> dump_valid[HANDOFF] && $stable(
      handoff_dump
  ));

endmodule
