// Sample ingress proof harness
`include "xt_defs.vh"

module ingress_formal (
    input logic                          clk,
    input logic                          rst_in,
    input logic                          s_axis_sample_tvalid,
    input logic [`XT_SAMPLE_TDATA_W-1:0] s_axis_sample_tdata,
    input logic [`XT_SAMPLE_TUSER_W-1:0] s_axis_sample_tuser,
    input logic                          s_axis_sample_tlast,
    input logic [                   2:0] requant_shift,
    input logic                          cap_arm,
    input logic [        `XT_LINK_W-1:0] cap_link,
    input logic [       `XT_LOG2N_W-1:0] cap_log2n,
    input logic [       `XT_LOG2K_W-1:0] cap_log2k,
    input logic [       `XT_LOG2P_W-1:0] cap_log2p,
    input logic                          cap_abort,
    input logic [        `XT_MEM_AW-1:0] track_addr
);

  logic                  rst_n;
  logic                  s_axis_sample_tready;
  logic                  cap_start;
  logic [`XT_TIME_W-1:0] cap_time;
  logic                  cap_half;
  logic                  cap_done;
  logic                  cap_drop;
  logic                  slot_start;
  logic [`XT_LINK_W-1:0] slot_link;
  logic [`XT_TIME_W-1:0] sample_time;
  logic                  sat_event;
  logic                  m_trk_valid;
  logic [          15:0] m_trk_sample;
  logic [`XT_LINK_W-1:0] m_trk_link;
  logic                  m_trk_active;
  logic                  m_trk_first;
  logic                  m_trk_last;
  logic [`XT_TIME_W-1:0] m_trk_time;
  logic                  m_mem_req;
  logic                  m_mem_we;
  logic [`XT_MEM_AW-1:0] m_mem_addr;
  logic [`XT_WORD_W-1:0] m_mem_wdata;

  // Start in reset, then reset at will
  logic                  init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_ingress dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .s_axis_sample_tlast (s_axis_sample_tlast),
      .requant_shift       (requant_shift),
      .cap_arm             (cap_arm),
      .cap_link            (cap_link),
      .cap_log2n           (cap_log2n),
      .cap_log2k           (cap_log2k),
      .cap_log2p           (cap_log2p),
      .cap_abort           (cap_abort),
      .cap_start           (cap_start),
      .cap_time            (cap_time),
      .cap_half            (cap_half),
      .cap_done            (cap_done),
      .cap_drop            (cap_drop),
      .slot_start          (slot_start),
      .slot_link           (slot_link),
      .sample_time         (sample_time),
      .sat_event           (sat_event),
      .m_trk_valid         (m_trk_valid),
      .m_trk_sample        (m_trk_sample),
      .m_trk_link          (m_trk_link),
      .m_trk_active        (m_trk_active),
      .m_trk_first         (m_trk_first),
      .m_trk_last          (m_trk_last),
      .m_trk_time          (m_trk_time),
      .m_mem_req           (m_mem_req),
      .m_mem_we            (m_mem_we),
      .m_mem_addr          (m_mem_addr),
      .m_mem_wdata         (m_mem_wdata)
  );

`ifdef SMALL_CAPTURE
  localparam bit CHECK_WORDS = 1'b1;
  localparam [3:0] LOG2N_LOW = 4'd2;
  localparam [3:0] LOG2N_HIGH = 4'd2;
`else
  localparam bit CHECK_WORDS = 1'b0;
  localparam [3:0] LOG2N_LOW = 4'd10;
  localparam [3:0] LOG2N_HIGH = 4'd13;
`endif

  xt_ingress_formal_sva #(
      .CHECK_WORDS(CHECK_WORDS)
  ) u_check (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .cap_log2n           (cap_log2n),
      .cap_log2k           (cap_log2k),
      .cap_log2p           (cap_log2p),
      .cap_abort           (cap_abort),
      .cap_start           (cap_start),
      .cap_half            (cap_half),
      .cap_done            (cap_done),
      .cap_drop            (cap_drop),
      .m_mem_req           (m_mem_req),
      .m_mem_we            (m_mem_we),
      .m_mem_addr          (m_mem_addr),
      .track_free          (track_addr)
  );

  // Keep the followed word and the capture size legal
  logic [`XT_MEM_AW-1:0] track_reg;
  always_ff @(posedge clk) track_reg <= track_addr;

  m_track_fixed :
  assume property (@(posedge clk) init_reg || track_addr == track_reg);
  m_log2n :
  assume property (@(posedge clk) cap_log2n >= LOG2N_LOW && cap_log2n <= LOG2N_HIGH);
  m_log2k :
  assume property (@(posedge clk) cap_log2k <= 2'd2 && 5'(cap_log2n) + 5'(cap_log2k) <= 5'd14);
  m_log2p :
  assume property (@(posedge clk) cap_log2p <= 2'd2 && 3'(cap_log2k) + 3'(cap_log2p) <= 3'd2 &&
                   5'(cap_log2n) + 5'(cap_log2k) + 5'(cap_log2p) <= 5'd14);

endmodule
