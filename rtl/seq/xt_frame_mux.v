// Engine input merge
`include "xt_defs.vh"

module xt_frame_mux (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                2:0] s_fr_valid,
    input  wire [                2:0] s_fr_first,
    input  wire [                2:0] s_fr_last,
    input  wire [3*`XT_FR_DATA_W-1:0] s_fr_data0,
    input  wire [3*`XT_FR_DATA_W-1:0] s_fr_data1,
    input  wire [   3*`XT_DESC_W-1:0] s_fr_desc,
    input  wire [ 3*`XT_FR_EXP_W-1:0] s_fr_exp,
    output wire                       m_fr_valid,
    output wire                       m_fr_first,
    output wire                       m_fr_last,
    output wire [  `XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [  `XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [     `XT_DESC_W-1:0] m_fr_desc,
    output wire [   `XT_FR_EXP_W-1:0] m_fr_exp
);

  reg valid_reg;
  reg first_reg;
  reg last_reg;
  reg [`XT_FR_DATA_W-1:0] data0_reg;
  reg [`XT_FR_DATA_W-1:0] data1_reg;
  reg [`XT_DESC_W-1:0] desc_reg;
  reg [`XT_FR_EXP_W-1:0] exp_reg;

  // Merge the sources, each zero when idle
  wire [`XT_FR_DATA_W-1:0] data0_next = s_fr_data0[0+:`XT_FR_DATA_W] |
      s_fr_data0[`XT_FR_DATA_W+:`XT_FR_DATA_W] | s_fr_data0[2*`XT_FR_DATA_W+:`XT_FR_DATA_W];
  wire [`XT_FR_DATA_W-1:0] data1_next = s_fr_data1[0+:`XT_FR_DATA_W] |
      s_fr_data1[`XT_FR_DATA_W+:`XT_FR_DATA_W] | s_fr_data1[2*`XT_FR_DATA_W+:`XT_FR_DATA_W];
  wire [`XT_DESC_W-1:0] desc_next = s_fr_desc[0+:`XT_DESC_W] |
      s_fr_desc[`XT_DESC_W+:`XT_DESC_W] | s_fr_desc[2*`XT_DESC_W+:`XT_DESC_W];
  wire [`XT_FR_EXP_W-1:0] exp_next = s_fr_exp[0+:`XT_FR_EXP_W] |
      s_fr_exp[`XT_FR_EXP_W+:`XT_FR_EXP_W] | s_fr_exp[2*`XT_FR_EXP_W+:`XT_FR_EXP_W];

  // Register the merged beat
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      first_reg <= 1'b0;
      last_reg  <= 1'b0;
      data0_reg <= {`XT_FR_DATA_W{1'b0}};
      data1_reg <= {`XT_FR_DATA_W{1'b0}};
      desc_reg  <= {`XT_DESC_W{1'b0}};
      exp_reg   <= {`XT_FR_EXP_W{1'b0}};
    end else begin
      valid_reg <= |s_fr_valid;
      first_reg <= |s_fr_first;
      last_reg  <= |s_fr_last;
      data0_reg <= data0_next;
      data1_reg <= data1_next;
      desc_reg  <= desc_next;
      exp_reg   <= exp_next;
    end
  end

  assign m_fr_valid = valid_reg;
  assign m_fr_first = first_reg;
  assign m_fr_last  = last_reg;
  assign m_fr_data0 = data0_reg;
  assign m_fr_data1 = data1_reg;
  assign m_fr_desc  = desc_reg;
  assign m_fr_exp   = exp_reg;

endmodule
