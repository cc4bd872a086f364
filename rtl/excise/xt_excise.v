// Interference excision datapath
`include "xt_defs.vh"

module xt_excise (
    input wire clk,
    input wire rst_n,

    // Pass commands from the sequencer
    input  wire                   s_cmd_valid,
    output wire                   s_cmd_ready,
    input  wire [            1:0] s_cmd_pass,
    input  wire [`XT_LOG2N_W-1:0] s_cmd_log2n,
    input  wire [`XT_LOG2K_W-1:0] s_cmd_log2k,
    input  wire [            7:0] s_cmd_thr,
    input  wire [            1:0] s_cmd_frame,
    input  wire [            1:0] s_cmd_phase,
    input  wire [`XT_LANE_AW-1:0] s_cmd_base0,
    input  wire [`XT_LANE_AW-1:0] s_cmd_base1,
    input  wire [`XT_LANE_AW-1:0] s_cmd_base2,
    input  wire [ `XT_DESC_W-1:0] s_cmd_desc,
    input  wire                   flush,

    // Pass completion
    output wire [3:0] m_done,

    // Wiped excision frames from the capture
    input wire                     s_wipe_valid,
    input wire                     s_wipe_first,
    input wire                     s_wipe_last,
    input wire [`XT_FR_DATA_W-1:0] s_wipe_data0,
    input wire [`XT_FR_DATA_W-1:0] s_wipe_data1,
    input wire [   `XT_DESC_W-1:0] s_wipe_desc,
    input wire [ `XT_FR_EXP_W-1:0] s_wipe_exp,

    // Engine input: windowed and cleaned frames
    output wire                     m_fr_valid,
    output wire                     m_fr_first,
    output wire                     m_fr_last,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [   `XT_DESC_W-1:0] m_fr_desc,
    output wire [ `XT_FR_EXP_W-1:0] m_fr_exp,

    // Engine output tap
    input wire                      s_eng_valid,
    input wire                      s_eng_first,
    input wire                      s_eng_last,
    input wire [ `XT_FR_DATA_W-1:0] s_eng_data0,
    input wire [ `XT_FR_DATA_W-1:0] s_eng_data1,
    input wire [`XT_FR_INDEX_W-1:0] s_eng_index,
    input wire [    `XT_DESC_W-1:0] s_eng_desc,
    input wire [  `XT_FR_EXP_W-1:0] s_eng_exp,

    // Spectrum and time-frame reads on the product port
    output wire [             4:0] m_mem_req,
    output wire [5*`XT_MEM_AW-1:0] m_mem_addr,
    input  wire [5*`XT_WORD_W-1:0] s_mem_rdata,

    // Capture writes on the ingress write channel
    output wire                  m_cap_req,
    output wire                  m_cap_we,
    output wire [`XT_MEM_AW-1:0] m_cap_addr,
    output wire [`XT_WORD_W-1:0] m_cap_wdata,

    // Activation result
    output wire [ 4:0] res_shift,
    output wire [14:0] res_zeroed
);

  // Outputs held idle until the datapath is in
  assign s_cmd_ready = 1'b0;
  assign m_done = 4'd0;
  assign m_fr_valid = 1'b0;
  assign m_fr_first = 1'b0;
  assign m_fr_last = 1'b0;
  assign m_fr_data0 = {`XT_FR_DATA_W{1'b0}};
  assign m_fr_data1 = {`XT_FR_DATA_W{1'b0}};
  assign m_fr_desc = {`XT_DESC_W{1'b0}};
  assign m_fr_exp = {`XT_FR_EXP_W{1'b0}};
  assign m_mem_req = 5'd0;
  assign m_mem_addr = {5 * `XT_MEM_AW{1'b0}};
  assign m_cap_req = 1'b0;
  assign m_cap_we = 1'b0;
  assign m_cap_addr = {`XT_MEM_AW{1'b0}};
  assign m_cap_wdata = {`XT_WORD_W{1'b0}};
  assign res_shift = 5'd0;
  assign res_zeroed = 15'd0;

endmodule
