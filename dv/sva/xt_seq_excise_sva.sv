// Excision stage checker
`include "xt_defs.vh"

module xt_seq_excise_sva #(
    parameter int FRAMES = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic                   stop,
    input logic                   cap_complete,
    input logic [`XT_LOG2K_W-1:0] log2k,
    input logic                   m_prep_valid,
    input logic [ `XT_DESC_W-1:0] m_prep_desc,
    input logic                   m_go,
    input logic                   m_flush,
    input logic                   m_cmd_valid,
    input logic                   s_cmd_ready,
    input logic [            1:0] m_cmd_pass,
    input logic [            1:0] m_cmd_frame,
    input logic [            1:0] m_cmd_phase,
    input logic                   s_done_valid,
    input logic [ `XT_DESC_W-1:0] s_done_desc,
    input logic                   capture_ingress,
    input logic [     FRAMES-1:0] engine_owner,
    input logic                   active,
    input logic                   idle,
    input logic                   done,
    input logic [            3:0] fly_reg,
    input logic [            3:0] unwritten_reg,
    input logic [            3:0] forward_reg,
    input logic [            3:0] forward_written_reg,
    input logic [            3:0] scan_done_reg
);

  localparam logic [1:0] PASS_SCAN = 2'd1;
  localparam logic [1:0] PASS_INVERSE = 2'd2;
  localparam logic [1:0] PASS_PACK = 2'd3;

  logic [3:0] frames;
  logic [3:0] cmd_index;
  logic [3:0] pack_first;
  logic cmd_fire;

  assign frames = 4'd3 << log2k;
  assign cmd_index = {m_cmd_phase, 2'b00} - {2'b00, m_cmd_phase} + {2'b00, m_cmd_frame};
  assign pack_first = {m_cmd_phase, 2'b00} - {2'b00, m_cmd_phase};
  assign cmd_fire = m_cmd_valid && s_cmd_ready;

  // A scan or an inverse frame reads a buffer that the writer does not own
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_fire && (m_cmd_pass == PASS_SCAN || m_cmd_pass == PASS_INVERSE) |->
                   !engine_owner[cmd_index]);

  // A pack pass reads three buffers that the writer does not own
  a_pack_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_fire && m_cmd_pass == PASS_PACK |->
                   !engine_owner[pack_first] && !engine_owner[pack_first+4'd1] &&
                   !engine_owner[pack_first+4'd2]);

  // Only buffers of the job's frames change owner
  a_owner_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (16'(engine_owner) >> frames) == '0);

  // The writer owns a buffer only while a frame of it is issued and not yet written
  a_owner_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_owner != '0 |-> unwritten_reg != '0 || m_go);

  // The capture passes to the ingress only after every forward frame has been written
  a_capture_ingress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_ingress |-> forward_written_reg == frames && scan_done_reg == frames);

  // Only the frames 0 before channel 2 is captured, requests and starts alike
  a_prep_channel2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_prep_valid && m_prep_desc[`XT_DESC_STEP] != '0 |-> cap_complete);
  a_go_channel2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_go && !cap_complete |-> forward_reg <= (4'd1 << log2k));

  // Forward frames within the job, and no frame or command while idle
  a_forward_count :
  assert property (@(posedge clk) disable iff (!rst_n) forward_reg <= frames);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !active |-> !m_prep_valid && !m_cmd_valid && !m_go);

  // A waiting command is withdrawn only when the activation stops
  a_command_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_cmd_valid && !s_cmd_ready && !stop |=> m_cmd_valid && $stable(m_cmd_pass));

  // Done only with every frame written and none in the engine input
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> fly_reg == '0 && unwritten_reg == '0);

  // A flush only with no frame half way into the engine
  a_flush_between :
  assert property (@(posedge clk) disable iff (!rst_n) m_flush |-> $past(fly_reg) == '0);

endmodule
