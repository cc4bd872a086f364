// Tracker handoff control
`include "xt_defs.vh"

module xt_trk_handoff #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input wire clk,
    input wire rst_n,

    input  wire                           s_ho_valid,
    input  wire [           `XT_HO_W-1:0] s_ho_cmd,
    output wire                           ho_done,
    input  wire [LINKS*`XT_TRK_CFG_W-1:0] trk_cfg,
    input  wire [LINKS*`XT_TRK_GEN_W-1:0] link_gen,
    input  wire [              LINKS-1:0] pending,

    output wire                 ctx_wr_valid,
    output wire                 ctx_wr_first,
    output wire [   LINK_W-1:0] ctx_wr_link,
    output wire [`XT_CTX_W-1:0] ctx_wr_data,

    output wire                  m_prop_valid,
    input  wire                  m_prop_ready,
    output wire [ `XT_CTX_W-1:0] m_prop_ctx,
    output wire [`XT_TIME_W-1:0] m_prop_target,
    input  wire                  prop_resp_valid,
    input  wire [`XT_CODE_W-1:0] prop_resp_chip,
    input  wire [          31:0] prop_resp_frac,
    input  wire [          31:0] prop_resp_cphase,

    output wire                      m_jreq_valid,
    input  wire                      m_jreq_ready,
    output wire [`XT_CODE_CFG_W-1:0] m_jreq_cfg,
    output wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input  wire                      jresp_valid,
    input  wire [    `XT_CODE_W-1:0] jresp_state,

    output wire                      lane_load,
    output wire [        LINK_W-1:0] lane_load_link,
    output wire [    `XT_CODE_W-1:0] lane_load_chip,
    output wire [              31:0] lane_load_frac,
    output wire [`XT_TRK_RATE_W-1:0] lane_load_rate,
    output wire [              31:0] lane_load_cphase,
    output wire [              31:0] lane_load_fcw,
    output wire [    `XT_TIME_W-1:0] lane_load_time,
    output wire [               3:0] lane_load_log2t,
    output wire [`XT_CODE_CFG_W-1:0] lane_load_cfg,
    output wire [   `XT_LOG2K_W-1:0] lane_load_log2k,
    output wire [    `XT_CODE_W-1:0] lane_load_state,
    output wire [ `XT_TRK_GEN_W-1:0] lane_load_gen,
    input  wire                      lane_idle,

    output wire       m_smp_valid,
    input  wire       m_smp_ready,
    output wire [7:0] m_smp_i,
    output wire [7:0] m_smp_q,
    output wire       m_smp_last,

    output wire                  mem_req,
    output wire [`XT_MEM_AW-1:0] mem_addr,
    input  wire [`XT_WORD_W-1:0] mem_rdata
);

  localparam RATE_W = `XT_TRK_RATE_W;
  localparam CFG_W = `XT_TRK_CFG_W;
  localparam GEN_W = `XT_TRK_GEN_W;
  localparam AID_W = 32;
  localparam MUL_W = AID_W + 1;
  localparam M_W = `XT_LOG2NK_MAX;
  localparam LEFT_W = `XT_LOG2NK_MAX + 3;
  localparam LANE_AW = `XT_LANE_AW;
  localparam QS_W = `XT_QSAMPLE_W;
  localparam BUF_DEPTH = 8;
  localparam PTR_W = 3;
  localparam OCC_W = 4;
  localparam BLOCK_W = 3;
  localparam [RATE_W-1:0] RATE_ONE = 34'h1_0000_0000;

  // Pass steps
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_MUL = 3'd1;
  localparam [2:0] H_RATE = 3'd2;
  localparam [2:0] H_WRITE = 3'd3;
  localparam [2:0] H_START = 3'd4;
  localparam [2:0] H_READ = 3'd5;
  localparam [2:0] H_DRAIN = 3'd6;
  localparam [2:0] H_PENDING = 3'd7;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // Command
  reg [`XT_HO_W-1:0] cmd_reg;
  wire [`XT_LINK_W-1:0] link_field = cmd_reg[`XT_HO_LINK];
  wire [LINK_W-1:0] link = link_field[LINK_W-1:0];
  wire [`XT_LOG2N_W-1:0] log2n = cmd_reg[`XT_HO_LOG2N];
  wire [`XT_LOG2K_W-1:0] log2k = cmd_reg[`XT_HO_LOG2K];
  wire [`XT_LOG2P_W-1:0] log2p = cmd_reg[`XT_HO_LOG2P];
  wire [`XT_LINK_W-1:0] new_link_field = s_ho_cmd[`XT_HO_LINK];
  wire [LINK_W-1:0] new_link = new_link_field[LINK_W-1:0];
  wire [CFG_W-1:0] new_cfg = trk_cfg[new_link*CFG_W+:CFG_W];
  wire [AID_W-1:0] new_aid = new_cfg[`XT_TCFG_AID];
  wire unused_cfg = ^new_cfg;
  wire accept = rst_n && s_ho_valid && (state_reg == H_IDLE);

  // Carrier aiding product
  reg [RATE_W-1:0] rate_reg;
  reg rewrite_reg;
  wire mul_done;
  wire [MUL_W-1:0] aid_term;
  wire [RATE_W-1:0] nominal_rate = RATE_ONE >> log2k;
  wire [RATE_W-1:0] new_nominal_rate = RATE_ONE >> s_ho_cmd[`XT_HO_LOG2K];

  // Generation of the pass, and the pass period of NK/4 samples at every P
  reg fresh_reg;
  reg [GEN_W-1:0] gen_reg;
  wire [3:0] pass_log2t = log2n + {2'd0, log2k} - 4'd2;
  reg done_reg;

  // Capture walk
  reg [1:0] phase_index_reg;
  reg [M_W-1:0] position_reg;
  reg [BLOCK_W-1:0] block_reg;
  reg channel_reg;
  reg [LEFT_W-1:0] left_reg;
  reg req_reg;
  reg [`XT_MEM_AW-1:0] addr_reg;
  reg [2:0] flight_valid_reg;
  reg [7:0] flight_byte_reg;
  reg [3:0] flight_last_reg;

  // Sample buffer
  reg [2*QS_W-1:0] buf_data_reg[0:BUF_DEPTH-1];
  reg [BUF_DEPTH-1:0] buf_last_reg;
  reg [PTR_W-1:0] buf_write_reg;
  reg [PTR_W-1:0] buf_read_reg;
  reg [OCC_W-1:0] buf_count_reg;
  reg [OCC_W-1:0] occupancy_reg;

  // Next step
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      H_IDLE: if (s_ho_valid) state_next = H_MUL;
      H_MUL: if (mul_done) state_next = H_RATE;
      H_RATE: state_next = H_WRITE;
      H_WRITE: state_next = H_START;
      H_START: if (lane_load) state_next = H_READ;
      H_READ: if (m_smp_valid && m_smp_ready && m_smp_last) state_next = H_DRAIN;
      H_DRAIN: if (lane_idle) state_next = H_PENDING;
      H_PENDING: if (!pending[link]) state_next = H_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) state_reg <= H_IDLE;
    else state_reg <= state_next;
  end

  // Take the command
  always @(posedge clk) begin
    if (accept) cmd_reg <= s_ho_cmd;
  end

  // Take the generation that the first write gave the link
  always @(posedge clk) begin
    if (!rst_n) fresh_reg <= 1'b0;
    else fresh_reg <= accept;
  end

  always @(posedge clk) begin
    if (fresh_reg) gen_reg <= link_gen[link*GEN_W+:GEN_W];
  end

  // Multiply the carrier word by the aiding ratio
  xt_trk_multiply u_multiply (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .s_signed(s_ho_cmd[`XT_HO_FCW]),
      .s_unsigned(new_aid),
      .done(mul_done),
      .m_high(aid_term)
  );

  // Add the aiding term to the nominal rate
  always @(posedge clk) begin
    if (state_reg == H_RATE) rate_reg <= nominal_rate + {aid_term[MUL_W-1], aid_term};
  end

  // Rewrite the context with the aided rate
  always @(posedge clk) begin
    if (!rst_n) rewrite_reg <= 1'b0;
    else rewrite_reg <= (state_reg == H_RATE);
  end

  // The first write goes out in the cycle of the command so that the link
  // shows state 1 with the result. Its rate lacks the aiding term, which is
  // ready 33 cycles later. The store takes the rewrite only while the link
  // is still in this pass, so a stop in between is not undone.
  wire [`XT_HO_W-1:0] ctx_cmd = accept ? s_ho_cmd : cmd_reg;
  wire [RATE_W-1:0] ctx_rate = accept ? new_nominal_rate : rate_reg;
  wire unused_ctx_cmd = ^{ctx_cmd[`XT_HO_LOG2P], ctx_cmd[`XT_HO_LOG2N], ctx_cmd[`XT_HO_LINK]};
  reg [`XT_CTX_W-1:0] pass_ctx;

  always @(*) begin
    pass_ctx = {`XT_CTX_W{1'b0}};
    pass_ctx[`XT_CTX_CHIP] = ctx_cmd[`XT_HO_CHIPS];
    pass_ctx[`XT_CTX_FRAC] = {ctx_cmd[`XT_HO_FRAC], 24'd0};
    pass_ctx[`XT_CTX_RATE0] = ctx_rate;
    pass_ctx[`XT_CTX_TIME] = ctx_cmd[`XT_HO_TIME];
    pass_ctx[`XT_CTX_PLL_INT] = ctx_cmd[`XT_HO_FCW];
    pass_ctx[`XT_CTX_KLOCK] = 1'b1;
    pass_ctx[`XT_CTX_COARSE] = 1'b1;
    pass_ctx[`XT_CTX_STATE] = `XT_TSTATE_HANDOFF;
    pass_ctx[`XT_CTX_CFG] = ctx_cmd[`XT_HO_CFG];
    pass_ctx[`XT_CTX_LOG2K] = ctx_cmd[`XT_HO_LOG2K];
    pass_ctx[`XT_CTX_GEN] = gen_reg;
  end

  assign ctx_wr_valid = accept || rewrite_reg;
  assign ctx_wr_first = accept;
  assign ctx_wr_link  = accept ? new_link : link;
  assign ctx_wr_data  = pass_ctx;

  // Propagate, jump and load the lane on the pass period
  xt_trk_start #(
      .LINK_W(LINK_W)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_reg == H_WRITE),
      .ctx(pass_ctx),
      .start_time(cmd_reg[`XT_HO_TIME]),
      .link(link),
      .log2t(pass_log2t),
      .m_prop_valid(m_prop_valid),
      .m_prop_ready(m_prop_ready),
      .m_prop_ctx(m_prop_ctx),
      .m_prop_target(m_prop_target),
      .prop_resp_valid(prop_resp_valid),
      .prop_resp_chip(prop_resp_chip),
      .prop_resp_frac(prop_resp_frac),
      .prop_resp_cphase(prop_resp_cphase),
      .m_jreq_valid(m_jreq_valid),
      .m_jreq_ready(m_jreq_ready),
      .m_jreq_cfg(m_jreq_cfg),
      .m_jreq_phase(m_jreq_phase),
      .jresp_valid(jresp_valid),
      .jresp_state(jresp_state),
      .lane_load(lane_load),
      .lane_load_link(lane_load_link),
      .lane_load_chip(lane_load_chip),
      .lane_load_frac(lane_load_frac),
      .lane_load_rate(lane_load_rate),
      .lane_load_cphase(lane_load_cphase),
      .lane_load_fcw(lane_load_fcw),
      .lane_load_time(lane_load_time),
      .lane_load_log2t(lane_load_log2t),
      .lane_load_cfg(lane_load_cfg),
      .lane_load_log2k(lane_load_log2k),
      .lane_load_state(lane_load_state),
      .lane_load_gen(lane_load_gen),
      .lane_idle(lane_idle)
  );

  // Keep at most BUF_DEPTH samples requested or buffered
  wire pop = m_smp_valid && m_smp_ready;
  wire [OCC_W-1:0] occupancy_free = occupancy_reg - {{(OCC_W - 1) {1'b0}}, pop};
  wire issue = (state_reg == H_READ) && (left_reg != {LEFT_W{1'b0}}) &&
      (occupancy_free < BUF_DEPTH[OCC_W-1:0]);
  // The capture holds 2(P+1)NK samples
  wire [4:0] pass_log2 = {1'b0, log2n} + {3'd0, log2k} + 5'd1;
  wire [BLOCK_W-1:0] last_block = {{(BLOCK_W - 1) {1'b0}}, 1'b1} << log2p;
  wire [LEFT_W-1:0] channel_blocks = {{(LEFT_W - BLOCK_W) {1'b0}}, last_block + 1'b1};
  wire [LEFT_W-1:0] pass_length = channel_blocks << pass_log2;

  // Step through the capture in sample order: phase, position in the block, block, channel
  wire [M_W-1:0] position_end = ({{(M_W - 1) {1'b0}}, 1'b1} << log2n) - {{(M_W - 1) {1'b0}}, 1'b1};
  wire [1:0] phase_end = (2'd1 << log2k) - 2'd1;
  wire [3:0] pair_shift = log2n + {2'd0, log2k} - 4'd2;
  wire [LANE_AW-1:0] pair_base = {{(LANE_AW - BLOCK_W + 1) {1'b0}}, block_reg[BLOCK_W-1:1]} <<
      pair_shift;
  wire [LANE_AW-1:0] block_base = ({{(LANE_AW - 1) {1'b0}}, channel_reg} << `XT_BANK_AW) |
      pair_base | ({{(LANE_AW - 2) {1'b0}}, phase_index_reg} << (log2n - 4'd2));
  wire [LANE_AW-1:0] word = block_base | {2'd0, position_reg >> 2};
  wire upper_lane = block_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg <= 1'b0;
      occupancy_reg <= {OCC_W{1'b0}};
      left_reg <= {LEFT_W{1'b0}};
    end else begin
      req_reg <= issue;
      occupancy_reg <= occupancy_free + {{(OCC_W - 1) {1'b0}}, issue};
      if (state_reg == H_START) left_reg <= pass_length;
      else if (issue) left_reg <= left_reg - {{(LEFT_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (state_reg == H_START) begin
      phase_index_reg <= 2'd0;
      position_reg <= {M_W{1'b0}};
      block_reg <= {BLOCK_W{1'b0}};
      channel_reg <= 1'b0;
    end else if (issue) begin
      addr_reg <= {upper_lane, `XT_CAPTURE_BASE | word};
      if (phase_index_reg != phase_end) begin
        phase_index_reg <= phase_index_reg + 2'd1;
      end else begin
        phase_index_reg <= 2'd0;
        if (position_reg != position_end) begin
          position_reg <= position_reg + {{(M_W - 1) {1'b0}}, 1'b1};
        end else if (block_reg != last_block) begin
          position_reg <= {M_W{1'b0}};
          block_reg <= block_reg + {{(BLOCK_W - 1) {1'b0}}, 1'b1};
        end else begin
          position_reg <= {M_W{1'b0}};
          block_reg <= {BLOCK_W{1'b0}};
          channel_reg <= 1'b1;
        end
      end
    end
  end

  assign mem_req  = req_reg;
  assign mem_addr = addr_reg;

  // Track the byte and last mark of each read in flight
  always @(posedge clk) begin
    if (!rst_n) flight_valid_reg <= 3'd0;
    else flight_valid_reg <= {flight_valid_reg[1:0], req_reg};
  end

  always @(posedge clk) begin
    if (issue) begin
      flight_byte_reg[1:0] <= position_reg[1:0];
      flight_last_reg[0]   <= (left_reg == {{(LEFT_W - 1) {1'b0}}, 1'b1});
    end
    flight_byte_reg[7:2] <= flight_byte_reg[5:0];
    flight_last_reg[3:1] <= flight_last_reg[2:0];
  end

  // Pick the sample byte from the returned word
  wire [7:0] read_byte = mem_rdata[8*flight_byte_reg[7:6]+:8];
  wire read_valid = flight_valid_reg[2];

  always @(posedge clk) begin
    if (read_valid) begin
      buf_data_reg[buf_write_reg] <= read_byte;
      buf_last_reg[buf_write_reg] <= flight_last_reg[3];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_write_reg <= {PTR_W{1'b0}};
      buf_read_reg  <= {PTR_W{1'b0}};
      buf_count_reg <= {OCC_W{1'b0}};
    end else begin
      if (read_valid) buf_write_reg <= buf_write_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      if (pop) buf_read_reg <= buf_read_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      buf_count_reg <= buf_count_reg + {{(OCC_W - 1) {1'b0}}, read_valid} -
          {{(OCC_W - 1) {1'b0}}, pop};
    end
  end

  // Hand the sign-extended 4-bit components to the lane
  wire [2*QS_W-1:0] head = buf_data_reg[buf_read_reg];

  assign m_smp_valid = (buf_count_reg != {OCC_W{1'b0}});
  assign m_smp_i = {{(8 - QS_W) {head[QS_W-1]}}, head[QS_W-1:0]};
  assign m_smp_q = {{(8 - QS_W) {head[2*QS_W-1]}}, head[2*QS_W-1:QS_W]};
  assign m_smp_last = buf_last_reg[buf_read_reg];

  // Report the pass once its last dump is written and no dump of the link is left
  always @(posedge clk) begin
    if (!rst_n) done_reg <= 1'b0;
    else done_reg <= (state_reg == H_PENDING) && !pending[link];
  end

  assign ho_done = done_reg;

endmodule
