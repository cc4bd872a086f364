// Sequencer excision stage proof harness
`include "xt_defs.vh"

module seq_excise_formal (
    input logic                   clk,
    input logic                   rst_in,
    input logic                   start,
    input logic                   stop,
    input logic                   cap_complete,
    input logic [`XT_LOG2N_W-1:0] log2n,
    input logic [`XT_LOG2K_W-1:0] log2k,
    input logic [`XT_LOG2P_W-1:0] log2p,
    input logic                   s_prep_ready,
    input logic                   s_prep_done,
    input logic                   s_cmd_ready,
    input logic [            3:0] s_done,
    input logic                   s_fr_valid,
    input logic                   s_fr_last,
    input logic                   s_done_valid,
    input logic [ `XT_DESC_W-1:0] s_done_desc
);

  localparam int FRAMES = 12;

  logic                   rst_n;
  logic                   m_prep_valid;
  logic [ `XT_DESC_W-1:0] m_prep_desc;
  logic                   m_go;
  logic                   m_flush;
  logic                   m_cmd_valid;
  logic [            1:0] m_cmd_pass;
  logic [            3:0] m_cmd_frame;
  logic [            1:0] m_cmd_phase;
  logic [`XT_LANE_AW-1:0] m_cmd_base0;
  logic [ `XT_DESC_W-1:0] m_cmd_desc;
  logic                   capture_ingress;
  logic [     FRAMES-1:0] engine_owner;
  logic                   active;
  logic                   idle;
  logic                   done;

  // Start in reset, then reset at will
  logic                   init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_seq_excise #(
      .FRAMES(FRAMES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .stop           (stop),
      .cap_complete   (cap_complete),
      .log2n          (log2n),
      .log2k          (log2k),
      .log2p          (log2p),
      .m_prep_valid   (m_prep_valid),
      .s_prep_ready   (s_prep_ready),
      .m_prep_desc    (m_prep_desc),
      .s_prep_done    (s_prep_done),
      .m_go           (m_go),
      .m_flush        (m_flush),
      .m_cmd_valid    (m_cmd_valid),
      .s_cmd_ready    (s_cmd_ready),
      .m_cmd_pass     (m_cmd_pass),
      .m_cmd_frame    (m_cmd_frame),
      .m_cmd_phase    (m_cmd_phase),
      .m_cmd_base0    (m_cmd_base0),
      .m_cmd_desc     (m_cmd_desc),
      .s_done         (s_done),
      .s_fr_valid     (s_fr_valid),
      .s_fr_last      (s_fr_last),
      .s_done_valid   (s_done_valid),
      .s_done_desc    (s_done_desc),
      .capture_ingress(capture_ingress),
      .engine_owner   (engine_owner),
      .active         (active),
      .idle           (idle),
      .done           (done)
  );

  // Keep the job size legal. N = 4 is admitted as well because it spaces the forward frames 4
  // cycles apart, so a whole activation fits the cover depth, and the stage uses N for nothing
  // but that spacing and the two-bank buffers of N = 8,192. K*P is at most 4, and a folded job
  // has N of 4,096 or less at P = 2 and 2,048 or less at P = 4 (rejection reasons 17 and 20).
  m_size_legal :
  assume property (@(posedge clk) (log2n == 4'd2 || (log2n >= 4'd10 && log2n <= 4'd13)) &&
                   log2k <= 2'd2 && 3'(log2k) + 3'(log2p) <= 3'd2 &&
                   5'(log2n) + 5'(log2k) + 5'(log2p) <= 5'd14 &&
                   (log2p == 2'd0 || 5'(log2n) + 5'(log2p) <= 5'd13));

  // Reach every pass, the end of the activation and a stop that settles
  logic stopped_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || start) stopped_reg <= 1'b0;
    else if (stop && active) stopped_reg <= 1'b1;
  end

  c_start_pass :
  cover property (@(posedge clk) rst_n && m_cmd_valid && s_cmd_ready && m_cmd_pass == 2'd0);
  c_scan_pass :
  cover property (@(posedge clk) rst_n && m_cmd_valid && s_cmd_ready && m_cmd_pass == 2'd1);
  c_scan_full_size :
  cover property (@(posedge clk) rst_n && m_cmd_valid && s_cmd_ready && m_cmd_pass == 2'd1 &&
                  log2n == 4'd13 && log2k == 2'd1);
  c_inverse_pass :
  cover property (@(posedge clk) rst_n && m_cmd_valid && s_cmd_ready && m_cmd_pass == 2'd2);
  c_inverse_owner :
  cover property (@(posedge clk) rst_n && m_cmd_valid && s_cmd_ready && m_cmd_pass == 2'd2 &&
                  engine_owner != '0);
  c_pack_pass :
  cover property (@(posedge clk) rst_n && m_cmd_valid && s_cmd_ready && m_cmd_pass == 2'd3);
  c_ingress :
  cover property (@(posedge clk) rst_n && capture_ingress);
  c_go_channel1 :
  cover property (@(posedge clk) rst_n && m_go && !cap_complete);
  c_done :
  cover property (@(posedge clk) rst_n && done);
  c_done_two_phases :
  cover property (@(posedge clk) rst_n && done && log2k == 2'd1);
  c_done_fold2 :
  cover property (@(posedge clk) rst_n && done && log2p == 2'd1);
  c_inverse_fold4 :
  cover property (@(posedge clk) rst_n && m_cmd_valid && s_cmd_ready && m_cmd_pass == 2'd2 &&
                  log2p == 2'd2);
  c_go_channel1_folded :
  cover property (@(posedge clk) rst_n && m_go && !cap_complete && log2p != 2'd0 &&
                  dut.forward_frame != 4'd0);
  c_stop_settled :
  cover property (@(posedge clk) rst_n && stopped_reg && idle && engine_owner == '0);

endmodule
